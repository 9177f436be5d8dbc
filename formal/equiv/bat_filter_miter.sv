// =============================================================================
// bat_filter_miter.sv: product against border-reset mutant
// =============================================================================

module bat_filter_miter
  import bat_pkg::*;
#(
    parameter  int PIX_PER_CLK = 2,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK)
) (
    input logic clk,
    input logic rst_n,
    input bat_frame_cfg_t frame_cfg,
    input logic tag_filter_req_valid,
    input bat_request_t [PAIR_LANES-1:0] tag_filter_req,
    input logic texstore_filter_rd_stall,
    input logic           [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][LIN_W-1:0]
        texstore_filter_rd_data
);

  typedef struct packed {
    logic                                                                    req_ready;
    logic                                                                    rd_en;
    logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0]             rd_lane;
    logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][SLOT_W-1:0] rd_slot;
    logic                                                                    write_valid;
    bat_rob_write_t [PAIR_LANES-1:0]                                         write;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  // The initial value selects the reset step of the proof only.
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (!first_q || !rst_n);
  end

  // ===========================================================================
  // Both copies on the same inputs
  // ===========================================================================
  bat_filter_gold #(
      .EYE        (0),
      .PIX_PER_CLK(PIX_PER_CLK)
  ) u_gold (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_filter_frame_cfg   (frame_cfg),
      .tag_filter_req_valid    (tag_filter_req_valid),
      .filter_tag_req_ready    (gold.req_ready),
      .tag_filter_req          (tag_filter_req),
      .filter_texstore_rd_en   (gold.rd_en),
      .filter_texstore_rd_lane (gold.rd_lane),
      .filter_texstore_rd_slot (gold.rd_slot),
      .texstore_filter_rd_stall(texstore_filter_rd_stall),
      .texstore_filter_rd_data (texstore_filter_rd_data),
      .filter_rob_write_valid  (gold.write_valid),
      .filter_rob_write        (gold.write)
  );

  bat_filter_gate #(
      .EYE        (0),
      .PIX_PER_CLK(PIX_PER_CLK)
  ) u_gate (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_filter_frame_cfg   (frame_cfg),
      .tag_filter_req_valid    (tag_filter_req_valid),
      .filter_tag_req_ready    (gate.req_ready),
      .tag_filter_req          (tag_filter_req),
      .filter_texstore_rd_en   (gate.rd_en),
      .filter_texstore_rd_lane (gate.rd_lane),
      .filter_texstore_rd_slot (gate.rd_slot),
      .texstore_filter_rd_stall(texstore_filter_rd_stall),
      .texstore_filter_rd_data (texstore_filter_rd_data),
      .filter_rob_write_valid  (gate.write_valid),
      .filter_rob_write        (gate.write)
  );

  // ===========================================================================
  // Invariant relating the two copies
  // ===========================================================================
  // The border registers differ only in the cycle after reset, while the
  // request ready flag is still low, so no pixel reaches stage 7 in that
  // cycle.
  always_comb begin
    if (!first_q) begin
      l_ready : assert (u_gate.ready_q == u_gold.ready_q);
      l_valid : assert (u_gate.valid_q == u_gold.valid_q);
      l_idle : assert (u_gold.ready_q || u_gold.valid_q == '0);
      l_border_lin : assert (u_gate.border_lin_q == u_gold.border_lin_q);
      l_border_out : assert (!u_gold.ready_q || u_gate.border_out_q == u_gold.border_out_q);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    a_outputs : assert (gold == gate);
  end

endmodule
