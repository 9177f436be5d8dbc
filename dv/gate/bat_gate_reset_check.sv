// =============================================================================
// bat_gate_reset_check.sv: clock, reset and known-flag check for netlists
// =============================================================================

`timescale 1ns / 1ps

module bat_gate_reset_check #(
    parameter int    WIDTH        = 1,
    parameter string UNIT         = "",
    parameter int    RESET_CYCLES = 4,
    parameter int    SKIP_CYCLES  = 0,
    parameter int    CHECK_CYCLES = 32
) (
    output logic             clk,
    output logic             rst_n,
    input  logic [WIDTH-1:0] flags
);

  int errors = 0;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;
    repeat (SKIP_CYCLES) @(negedge clk);
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown(flags)) begin
        errors++;
        $display("FAIL %0t: unknown output bits %b", $time, flags);
      end
    end
    if (errors == 0) $display("PASS %s outputs known for %0d cycles", UNIT, CHECK_CYCLES);
    $finish;
  end

endmodule
