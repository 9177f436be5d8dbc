// =============================================================================
// bat_macro_sp_model.sv: behaviour of an ASAP7 one-port RAM macro
// =============================================================================

module bat_macro_sp_model #(
    parameter  int DEPTH = 256,
    parameter  int WIDTH = 32,
    localparam int AW    = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [   AW-1:0] addr_in,
    input  logic [WIDTH-1:0] wd_in,
    output logic [WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Read-first, and the output is lost in a cycle without ce_in, as in the
  // macro's Verilog view, so a user that relies on a held output fails here
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem[addr_in];
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
