// =============================================================================
// bat_macro_rf_model.sv: behaviour of an ASAP7 register-file macro
// =============================================================================

module bat_macro_rf_model #(
    parameter  int DEPTH = 64,
    parameter  int WIDTH = 64,
    localparam int AW    = $clog2(DEPTH)
) (
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [   AW-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [   AW-1:0] waddr_in,
    input  logic [WIDTH-1:0] wdata_in,
    input  logic [WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // A read of a word written on the same edge returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
