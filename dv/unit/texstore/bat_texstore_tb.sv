// =============================================================================
// bat_texstore_tb.sv: texel store unit test top
// =============================================================================

module bat_texstore_tb
  import bat_pkg::*;
#(
    parameter  int CACHE_LINES = 4096,
    parameter  int PIX_PER_CLK = 2,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK),
    localparam int LANES       = PAIR_LANES * NUM_CHANNELS * TEXSTORE_BANKS
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      fill_valid,
    input  logic [                        SLOT_W-1:0] fill_slot,
    input  logic [                   TILE_TEXELS-1:0] fill_mask,
    input  logic [TILE_TEXELS*NUM_CHANNELS*LIN_W-1:0] fill_data,
    input  logic                                      done_valid,
    input  logic [                        MISS_W-1:0] done_miss_seq,
    input  logic                                      done_error,
    output logic                                      done_out_valid,
    output logic [                        SLOT_W-1:0] done_out_slot,
    output logic [                        MISS_W-1:0] done_out_miss_seq,
    output logic                                      done_out_error,
    input  logic                                      rd_en,
    input  logic [                         LANES-1:0] rd_lane,
    input  logic [                  LANES*SLOT_W-1:0] rd_slot,
    output logic                                      rd_stall,
    output logic [                   LANES*LIN_W-1:0] rd_data
);

  bat_fill_t fill;
  bat_fill_done_t fill_done;
  bat_fill_done_t fill_done_out;
  logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0] read_lane;
  logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][SLOT_W-1:0] read_slot;
  logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][LIN_W-1:0] read_data;

  // Texel t channel c sits at bits (3t + c) * 16, channel 0 red
  always_comb begin
    fill.slot = fill_slot;
    fill.texel_mask = fill_mask;
    for (int texel = 0; texel < TILE_TEXELS; texel++) begin
      fill.texel[texel].red   = fill_data[(3*texel+0)*LIN_W+:LIN_W];
      fill.texel[texel].green = fill_data[(3*texel+1)*LIN_W+:LIN_W];
      fill.texel[texel].blue  = fill_data[(3*texel+2)*LIN_W+:LIN_W];
    end
  end

  // The fill-done names the slot of the beat it comes with
  always_comb begin
    fill_done.slot     = fill_slot;
    fill_done.miss_seq = done_miss_seq;
    fill_done.error    = done_error;
  end

  assign done_out_slot     = fill_done_out.slot;
  assign done_out_miss_seq = fill_done_out.miss_seq;
  assign done_out_error    = fill_done_out.error;

  // Lane l is group l / 48, channel (l / 16) % 3, bank l % 16
  assign read_lane         = rd_lane;
  assign read_slot         = rd_slot;
  assign rd_data           = read_data;

  bat_texstore #(
      .CACHE_LINES(CACHE_LINES),
      .PIX_PER_CLK(PIX_PER_CLK)
  ) u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .axi_texstore_fill_valid     (fill_valid),
      .axi_texstore_fill           (fill),
      .axi_texstore_fill_done_valid(done_valid),
      .axi_texstore_fill_done      (fill_done),
      .texstore_tag_fill_done_valid(done_out_valid),
      .texstore_tag_fill_done      (fill_done_out),
      .filter_texstore_rd_en       (rd_en),
      .filter_texstore_rd_lane     (read_lane),
      .filter_texstore_rd_slot     (read_slot),
      .texstore_filter_rd_stall    (rd_stall),
      .texstore_filter_rd_data     (read_data)
  );

endmodule
