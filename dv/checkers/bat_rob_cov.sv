// =============================================================================
// bat_rob_cov.sv: reorder buffer cover points
// =============================================================================

module bat_rob_cov
  import bat_pkg::*;
#(
    parameter  int PIX_PER_CLK = 2,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK),
    localparam int BUFFERS     = band_buffers(PIX_PER_CLK)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        ram_wr_en,
    input bat_rob_write_t [PAIR_LANES-1:0]             filter_rob_write,
    input bat_frame_cfg_t                              regs_rob_frame_cfg,
    input logic                                        seq_rob_frame_start,
    input logic                                        seq_rob_early_vsync,
    input logic                                        pending_valid_q,
    input logic                                        pending_old_q,
    input logic                                        gen_active_q,
    input logic                                        line_busy,
    input logic                                        seq_rob_line_start,
    input logic                                        gen_black_q,
    input logic           [    LINE_W-1:0]             gen_line_q,
    input logic                                        gen_old_q,
    input logic                                        out_take,
    input logic                                        vid_tlast,
    input logic                                        claim_accept,
    input logic           [    BAND_W-1:0]             walk_rob_band,
    input logic                                        rob_walk_abandon,
    input logic           [    BAND_W-1:0]             rob_walk_abandon_band,
    input logic           [   BUFFERS-1:0][       1:0] buf_state_q,
    input logic           [   BUFFERS-1:0][BAND_W-1:0] buf_band_q,
    input logic           [   BUFFERS-1:0]             buf_epoch_q,
    input logic           [   BUFFERS-1:0]             buf_old_q,
    input logic                                        epoch_q,
    input logic                                        ignored_abandon,
    input logic           [   BUFFERS-1:0]             buf_ended_q,
    input logic           [   BUFFERS-1:0]             buf_free_now
);

  localparam logic [1:0] LAST_LINE = 2'(BAND_LINES - 1);
  localparam logic [1:0] BUF_FREE = 2'd0;

  // ===========================================================================
  // Early vsync inside a band
  // ===========================================================================
  c_early_vsync_mid_band :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_rob_early_vsync && regs_rob_frame_cfg.enable && (gen_line_q[1:0] != LAST_LINE));

  c_early_vsync_mid_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_rob_early_vsync && gen_active_q && !gen_black_q);

  c_early_vsync_line_pending :
  cover property (@(posedge clk) disable iff (!rst_n) seq_rob_early_vsync && pending_valid_q);

  c_early_vsync_at_take :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_rob_early_vsync && pending_valid_q && !line_busy);

  // ===========================================================================
  // Beats of the previous line left in the output stage
  // ===========================================================================
  c_early_vsync_beats_left :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_rob_early_vsync && pending_valid_q && !gen_active_q && line_busy);

  c_start_ignored_beats_left :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_rob_line_start && regs_rob_frame_cfg.enable && pending_valid_q && !gen_active_q
      && line_busy);

  // ===========================================================================
  // First beats of old lines
  // ===========================================================================
  // Old line's first beat after a frame start
  logic line_open_q;
  logic start_early_q;
  logic first_take;
  logic old_first_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open_q <= 1'b0;
    end else if (out_take) begin
      line_open_q <= !vid_tlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_early_q <= 1'b0;
    end else if (seq_rob_frame_start) begin
      start_early_q <= seq_rob_early_vsync;
    end
  end

  assign first_take     = out_take && !line_open_q;
  assign old_first_take = first_take && gen_old_q && !seq_rob_frame_start;

  c_old_first_beat_after_vsync :
  cover property (@(posedge clk) disable iff (!rst_n) old_first_take && !start_early_q);

  c_old_first_beat_after_early_vsync :
  cover property (@(posedge clk) disable iff (!rst_n) old_first_take && start_early_q);

  c_first_beat_at_frame_start :
  cover property (@(posedge clk) disable iff (!rst_n) first_take && seq_rob_frame_start);

  // ===========================================================================
  // Lines and buffers held across two frame starts
  // ===========================================================================
  // A frame start that meets a line or buffer already old is its second
  logic [BUFFERS-1:0] kept_again;
  logic [BUFFERS-1:0] kept_same_band;

  for (genvar index = 0; index < BUFFERS; index++) begin : g_kept
    assign kept_again[index] = buf_old_q[index] && (buf_state_q[index] != BUF_FREE)
        && !buf_free_now[index];
    assign kept_same_band[index] = buf_old_q[index] && (buf_state_q[index] != BUF_FREE)
        && (buf_band_q[index] == walk_rob_band) && (buf_epoch_q[index] == epoch_q);
  end

  c_waiting_line_two_starts :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_rob_frame_start && pending_valid_q && pending_old_q);

  c_sent_line_two_starts :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_rob_frame_start && line_busy && gen_old_q);

  c_buffer_kept_two_starts :
  cover property (@(posedge clk) disable iff (!rst_n) seq_rob_frame_start && (kept_again != '0));

  // Claim of a band whose number and parity a kept buffer still holds
  c_claim_band_of_kept_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) claim_accept && (kept_same_band != '0));

  // ===========================================================================
  // Ended bands
  // ===========================================================================
  c_ignored_last_abandon :
  cover property (@(posedge clk) disable iff (!rst_n) ignored_abandon);

  c_ended_buffer_freed :
  cover property (@(posedge clk) disable iff (!rst_n) (buf_ended_q & buf_free_now) != '0);

  // ===========================================================================
  // Third band buffer
  // ===========================================================================
  if (BUFFERS > 2) begin : g_third
    localparam logic [1:0] BUF_CLAIMED = 2'd1;

    logic [BUFFERS-1:0] two_back_claimed;
    logic [BUFFERS-1:0] third_held;

    for (genvar index = 0; index < BUFFERS; index++) begin : g_buffer
      assign two_back_claimed[index] = (buf_state_q[index] == BUF_CLAIMED)
          && (buf_band_q[index] == walk_rob_band - BAND_W'(2));
      assign third_held[index] = (buf_state_q[index] != BUF_FREE)
          && (buf_epoch_q[index] == epoch_q)
          && (buf_band_q[index] == rob_walk_abandon_band + BAND_W'(2));
    end

    c_claim_two_ahead :
    cover property (@(posedge clk) disable iff (!rst_n) claim_accept && (two_back_claimed != '0));

    c_abandon_third_held :
    cover property (@(posedge clk) disable iff (!rst_n) rob_walk_abandon && (third_held != '0));
  end

  // ===========================================================================
  // Written groups
  // ===========================================================================
  if (PIX_PER_CLK == 1) begin : g_one_pixel
    c_write_odd_pixel :
    cover property (@(posedge clk) disable iff (!rst_n)
      ram_wr_en && filter_rob_write[0].pix_valid == 2'b10);
  end

  if (PAIR_LANES > 1) begin : g_two_lanes
    c_write_second_lane_alone :
    cover property (@(posedge clk) disable iff (!rst_n)
      ram_wr_en && filter_rob_write[0].pix_valid == '0);

    c_write_split_lanes :
    cover property (@(posedge clk) disable iff (!rst_n)
      ram_wr_en && filter_rob_write[0].pix_valid == 2'b01 && filter_rob_write[1].pix_valid == 2'b01);
  end

endmodule

bind bat_rob bat_rob_cov #(.PIX_PER_CLK(PIX_PER_CLK)) u_bat_rob_cov (.*);
