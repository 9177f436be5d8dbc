// =============================================================================
// bat_ram_1r1w.sv: one-read one-write RAM with write mask
// =============================================================================

module bat_ram_1r1w #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    parameter  int MASK_W = 1,
    localparam int AW     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [    AW-1:0] wr_addr,
    input  logic [MASK_W-1:0] wr_mask,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [    AW-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int SEG_W = WIDTH / MASK_W;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if (DEPTH < 1 || WIDTH < 1 || MASK_W < 1) begin : g_bad_size
    $fatal(1, "bat_ram_1r1w: DEPTH, WIDTH and MASK_W must be positive");
  end
  if (SEG_W * MASK_W != WIDTH) begin : g_bad_mask
    $fatal(1, "bat_ram_1r1w: WIDTH must be a multiple of MASK_W");
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    for (int seg = 0; seg < MASK_W; seg++) begin
      if (wr_en && wr_mask[seg]) begin
        mem[wr_addr][seg*SEG_W+:SEG_W] <= wr_data[seg*SEG_W+:SEG_W];
      end
    end
  end

  // Registered read, old data on a same-address write
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule
