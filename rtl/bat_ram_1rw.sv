// =============================================================================
// bat_ram_1rw.sv: single-port read-first RAM
// =============================================================================

module bat_ram_1rw #(
    parameter  int DEPTH = 256,
    parameter  int WIDTH = 32,
    localparam int AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             wr_en,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);

  if (DEPTH < 1 || WIDTH < 1) begin : g_bad_size
    $fatal(1, "bat_ram_1rw: DEPTH and WIDTH must be positive");
  end

  logic [WIDTH-1:0] mem[DEPTH];

  // A write cycle also returns the old word
  always_ff @(posedge clk) begin
    if (en) begin
      rd_data <= mem[addr];
      if (wr_en) begin
        mem[addr] <= wr_data;
      end
    end
  end

endmodule
