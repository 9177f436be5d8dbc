// =============================================================================
// bat_recip_reset_tb.sv: bat_recip netlist gives known results after reset
// =============================================================================

`timescale 1ns / 1ps

module bat_recip_reset_tb;
  import bat_pkg::*;

  localparam int LATENCY = 15;

  logic        clk;
  logic        rst_n;
  logic [29:0] out_recip;

  // The unit has no flag outputs and its data flops are not reset, so a known
  // input is sent from reset release and the result is checked once it has
  // passed the whole pipeline.
  bat_recip u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rst_n),
      .in_wm    (24'hc00000),
      .out_recip(out_recip)
  );

  bat_gate_reset_check #(
      .WIDTH      (30),
      .UNIT       ("bat_recip"),
      .SKIP_CYCLES(LATENCY + 1)
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flags(out_recip)
  );

endmodule
