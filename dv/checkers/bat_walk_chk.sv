// =============================================================================
// bat_walk_chk.sv: walker handshake, credit and slice checks
// =============================================================================

module bat_walk_chk
  import bat_pkg::*;
#(
    parameter  int PIX_PER_CLK      = 2,
    parameter  int REQ_FIFO_DEPTH   = 16,
    parameter  int COLUMN_DEPTH     = 4,
    parameter  int ITEMS_W          = 5,
    parameter  int INFLIGHT_W       = 5,
    localparam int PAIR_LANES       = pair_lanes(PIX_PER_CLK),
    localparam int BAND_END_COUNT_W = BAND_W + 2
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                             walk_vxform_corner_req_valid,
    input logic                             vxform_walk_corner_req_ready,
    input bat_corner_req_t                  walk_vxform_corner_req,
    input logic                             vxform_walk_corner_valid,
    input logic                             walk_tag_valid,
    input logic                             tag_walk_ready,
    input bat_pair_t       [PAIR_LANES-1:0] walk_tag_pair,
    input logic                             walk_rob_band_start,
    input logic            [    BAND_W-1:0] walk_rob_band,
    input logic                             rob_walk_buf_free,
    input logic                             rob_walk_abandon,
    input logic            [    BAND_W-1:0] rob_walk_abandon_band,
    input logic                             rob_walk_abandon_keep,
    input logic                             seq_walk_frame_start,
    input logic                             seq_walk_early_vsync,
    input bat_hbuf_t       [           1:0] homography_walk_hbuf,
    input logic            [   SLICE_W-1:0] walk_homography_slice,
    input logic                             walk_homography_slice_valid,

    // Internal state
    input logic                  flushing,
    input logic                  item_issue,
    input logic                  corner_path_empty,
    input logic [   ITEMS_W-1:0] items_q,
    input logic [INFLIGHT_W-1:0] inflight_q,
    input logic                  dir_valid,
    input logic                  req_fifo_ready,
    input logic                  column_push,
    input logic                  column_fifo_ready,
    input logic                  tag_fifo_push,
    input logic                  tag_fifo_ready,
    input logic                  abandon_hit,
    input logic                  running,
    input logic                  walking,
    input logic                  frame_run,
    input logic                  frame_pending_q,
    input logic [    BAND_W+1:0] front_band_q,
    input logic                  band_sent,
    input logic [    BAND_W+1:0] oldest_open_q,
    input logic [    BAND_W+1:0] claim_next_q,
    input logic [  MESH_ROW_W:0] row_top_q,
    input logic [           2:0] band_shift,

    // Band ends in flight, per parity
    input logic                             frame_begin,
    input logic                             epoch_q,
    input logic [1:0]                       band_end_made,
    input logic [1:0]                       band_end_written,
    input logic [1:0]                       band_end_zero_q,
    input logic [1:0][BAND_END_COUNT_W-1:0] band_end_count_q
);

  // ===========================================================================
  // Corner requests
  // ===========================================================================
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_vxform_corner_req_valid && !vxform_walk_corner_req_ready
    |=> walk_vxform_corner_req_valid && $stable(
      walk_vxform_corner_req
  ));

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    vxform_walk_corner_valid |-> inflight_q != '0);

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    inflight_q <= INFLIGHT_W'(COLUMN_DEPTH * 2 * NUM_CHANNELS));

  a_items_bound :
  assert property (@(posedge clk) disable iff (!rst_n) items_q <= ITEMS_W'(REQ_FIFO_DEPTH));

  a_req_queue_space :
  assert property (@(posedge clk) disable iff (!rst_n) dir_valid && !flushing |-> req_fifo_ready);

  a_no_issue_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flushing |-> !item_issue);

  // The buffer a request names holds the slice in use
  a_req_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_vxform_corner_req_valid && walk_homography_slice_valid
    |-> homography_walk_hbuf[walk_vxform_corner_req.hsel].valid
        && (homography_walk_hbuf[walk_vxform_corner_req.hsel].slice == walk_homography_slice));

  a_slice_switch_drained :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      walk_homography_slice_valid
  ) || (walk_homography_slice_valid && $changed(
      walk_homography_slice
  )) |-> $past(
      corner_path_empty
  ));

  // ===========================================================================
  // Column queues
  // ===========================================================================
  a_column_space :
  assert property (@(posedge clk) disable iff (!rst_n) column_push |-> column_fifo_ready);

  a_column_tag_space :
  assert property (@(posedge clk) disable iff (!rst_n) tag_fifo_push |-> tag_fifo_ready);

  // ===========================================================================
  // Band claim
  // ===========================================================================
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rob_band_start |-> rob_walk_buf_free);

  // Abandon timing
  // The restart test is restated here on the pulse cycle's own values, and
  // the walker must act on exactly that result one clock later. A pulse in
  // the cycle a rendered frame begins is tested against band 0, where the
  // front of the new frame starts.
  logic              pulse_taken;
  logic              pulse_restarts;
  logic [BAND_W+1:0] pulse_front;

  assign pulse_front = frame_run ? '0 : front_band_q;
  assign pulse_taken = rob_walk_abandon && (walking || frame_run) && !seq_walk_frame_start
                    && !seq_walk_early_vsync;

  if (band_buffers(PIX_PER_CLK) > 2) begin : g_restart_three
    assign pulse_restarts = pulse_taken && !rob_walk_abandon_keep
        && ((pulse_front < (BAND_W + 2)'(2))
            || (pulse_front - (BAND_W + 2)'(2) <= (BAND_W + 2)'(rob_walk_abandon_band)));
  end else begin : g_restart_two
    assign pulse_restarts = pulse_taken
        && ((pulse_front < (BAND_W + 2)'(2))
            || (pulse_front - (BAND_W + 2)'(2) <= (BAND_W + 2)'(rob_walk_abandon_band)));
  end

  a_abandon_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_walk_abandon |-> !walk_rob_band_start && !item_issue);

  a_abandon_front_held :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_taken |=> front_band_q == $past(
      pulse_front
  ));

  a_abandon_restarts :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_restarts |=> abandon_hit);

  a_abandon_tested :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_hit |-> $past(pulse_restarts));

  // The reorder buffer keeps band b+2 exactly when the walker has claimed it,
  // running at b+2 or already past it
  if (band_buffers(PIX_PER_CLK) > 2) begin : g_third
    logic [BAND_W+1:0] third_band;
    logic              third_claimed;

    assign third_band = (BAND_W + 2)'(rob_walk_abandon_band) + (BAND_W + 2)'(2);
    assign third_claimed = (running && (pulse_front == third_band)) || (pulse_front > third_band);

    a_keep_matches_walker :
    assert property (@(posedge clk) disable iff (!rst_n)
      rob_walk_abandon && (walking || frame_run) |-> rob_walk_abandon_keep == third_claimed);

    a_keep_runs_on :
    assert property (@(posedge clk) disable iff (!rst_n)
      rob_walk_abandon && rob_walk_abandon_keep |=> !abandon_hit);

    c_abandon_third_running :
    cover property (@(posedge clk) disable iff (!rst_n)
      rob_walk_abandon && rob_walk_abandon_keep && running);
  end

  // Abandoned bands
  // An abandonment taken after a frame start, while the walker still waits
  // to begin the frame, as it begins or while it walks, closes bands b and
  // b + 1 for the rest of the frame. A pulse in the cycle after the frame
  // start is of the old frame.
  logic            frame_start_q;
  logic            wait_abandon;
  logic            abandoned_q;
  logic [BAND_W:0] abandoned_through_q;
  logic [BAND_W:0] abandon_through;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start_q <= 1'b0;
    end else begin
      frame_start_q <= seq_walk_frame_start;
    end
  end

  assign wait_abandon = rob_walk_abandon && flushing && frame_pending_q && !frame_start_q
                     && !seq_walk_frame_start && !seq_walk_early_vsync;
  assign abandon_through = (BAND_W + 1)'(rob_walk_abandon_band) + (BAND_W + 1)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandoned_q         <= 1'b0;
      abandoned_through_q <= '0;
    end else if (seq_walk_frame_start || seq_walk_early_vsync) begin
      abandoned_q         <= 1'b0;
      abandoned_through_q <= '0;
    end else if (wait_abandon || pulse_taken) begin
      abandoned_q <= 1'b1;
      if (!abandoned_q || (abandon_through > abandoned_through_q)) begin
        abandoned_through_q <= abandon_through;
      end
    end
  end

  a_no_claim_of_abandoned :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_rob_band_start && abandoned_q
    |-> (BAND_W + 1)'(walk_rob_band) > abandoned_through_q);

  c_abandon_while_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) wait_abandon);

  c_abandon_as_frame_begins :
  cover property (@(posedge clk) disable iff (!rst_n) rob_walk_abandon && frame_run);

  // Mesh ring base
  // The fetch may overwrite rows below the base, so the base never passes the
  // row of the walker's front band
  a_mesh_base_behind_front :
  assert property (@(posedge clk) disable iff (!rst_n)
    walking |-> row_top_q <= (MESH_ROW_W + 1)'(front_band_q >> band_shift));

  // Open bands of WALK_IDLE
  // Claims, band ends and stops keep the oldest open band at or below the
  // next band to claim
  a_open_bands_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) oldest_open_q <= claim_next_q);

  a_claim_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_rob_band_start |-> walk_homography_slice_valid);

  // ===========================================================================
  // Band ends in flight
  // ===========================================================================
  for (genvar parity = 0; parity < 2; parity++) begin : g_band_end_parity
    a_band_end_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      band_end_written[parity] && !band_end_made[parity] |-> band_end_count_q[parity] != '0);

    a_band_end_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      band_end_made[parity] && !band_end_written[parity] |-> band_end_count_q[parity] != '1);

    a_band_end_zero_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
      band_end_zero_q[parity] == (band_end_count_q[parity] == '0));
  end

  // No group of the frame's parity is left from an earlier frame
  a_frame_begins_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_begin |-> band_end_count_q[epoch_q] == '0);

  // ===========================================================================
  // Pixel groups
  // ===========================================================================
  a_pair_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_tag_valid && !tag_walk_ready |=> walk_tag_valid && $stable(
      walk_tag_pair
  ));

  for (genvar lane = 0; lane < PAIR_LANES; lane++) begin : g_lane
    a_marker_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_tag_valid && walk_tag_pair[lane].empty
      |-> walk_tag_pair[lane].last_of_band && (walk_tag_pair[lane].pix_valid == 2'b00)
          && !walk_tag_pair[lane].frame_start);

    // Lanes of one group share the band, line and flags
    a_lane_agree :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_tag_valid
      |-> (walk_tag_pair[lane].epoch == walk_tag_pair[0].epoch)
          && (walk_tag_pair[lane].frame_start == walk_tag_pair[0].frame_start)
          && (walk_tag_pair[lane].last_of_band == walk_tag_pair[0].last_of_band)
          && (walk_tag_pair[lane].empty == walk_tag_pair[0].empty)
          && (walk_tag_pair[lane].pix_valid == walk_tag_pair[0].pix_valid)
          && (walk_tag_pair[lane].band == walk_tag_pair[0].band)
          && (walk_tag_pair[lane].line == walk_tag_pair[0].line));

    a_lane_xpair :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_tag_valid && !walk_tag_pair[0].empty
      |-> walk_tag_pair[lane].xpair == walk_tag_pair[0].xpair + XPAIR_W'(lane));
  end

  if (PIX_PER_CLK == 1) begin : g_one_pixel
    a_pair_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_tag_valid && !walk_tag_pair[0].empty
      |-> ((walk_tag_pair[0].pix_valid == 2'b01) || (walk_tag_pair[0].pix_valid == 2'b10))
          && (walk_tag_pair[0].pix[1] == '0));

    a_last_pair_position :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_tag_valid && walk_tag_pair[0].last_of_band && !walk_tag_pair[0].empty
      |-> (walk_tag_pair[0].line == 2'd3) && (walk_tag_pair[0].xpair[2:0] == 3'd7)
          && (walk_tag_pair[0].pix_valid == 2'b10));
  end else begin : g_pairs
    a_pair_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_tag_valid && !walk_tag_pair[0].empty |-> walk_tag_pair[0].pix_valid == 2'b11);

    a_last_pair_position :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_tag_valid && walk_tag_pair[0].last_of_band && !walk_tag_pair[0].empty
      |-> (walk_tag_pair[0].line == 2'd3)
          && (walk_tag_pair[PAIR_LANES-1].xpair[2:0] == 3'd7));
  end

endmodule

module bat_walk_interp_chk
  import bat_pkg::*;
#(
    parameter int PAIR_FIFO_DEPTH = 16,
    parameter int CREDIT_W        = 5
) (
    input logic                clk,
    input logic                rst_n,
    input logic                column_valid,
    input logic                column_first,
    input logic                left_valid_q,
    input logic                fifo_push,
    input logic [CREDIT_W-1:0] fifo_count,
    input logic [CREDIT_W-1:0] credit_q,
    input logic                bank_valid_q,
    input logic                setup_done,
    input logic                marker_pending_q,
    input logic                issue
);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_q <= CREDIT_W'(PAIR_FIFO_DEPTH));

  // Entries written or waiting in the pair queue hold a credit each
  a_pair_fifo_space :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_push |-> fifo_count < CREDIT_W'(PAIR_FIFO_DEPTH));

  a_pair_fifo_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    {1'b0, fifo_count} + {1'b0, credit_q} <= (CREDIT_W + 1)'(PAIR_FIFO_DEPTH));

  // A band's later columns only follow its first one
  a_column_has_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    column_valid && !column_first |-> left_valid_q);

  a_bank_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) setup_done |-> !bank_valid_q);

  a_marker_alone :
  assert property (@(posedge clk) disable iff (!rst_n) marker_pending_q |-> !issue);

endmodule

bind bat_walk bat_walk_chk #(
    .PIX_PER_CLK   (PIX_PER_CLK),
    .REQ_FIFO_DEPTH(REQ_FIFO_DEPTH),
    .COLUMN_DEPTH  (COLUMN_DEPTH),
    .ITEMS_W       (ITEMS_W),
    .INFLIGHT_W    (INFLIGHT_W)
) u_bat_walk_chk (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .walk_vxform_corner_req_valid(walk_vxform_corner_req_valid),
    .vxform_walk_corner_req_ready(vxform_walk_corner_req_ready),
    .walk_vxform_corner_req      (walk_vxform_corner_req),
    .vxform_walk_corner_valid    (vxform_walk_corner_valid),
    .walk_tag_valid              (walk_tag_valid),
    .tag_walk_ready              (tag_walk_ready),
    .walk_tag_pair               (walk_tag_pair),
    .walk_rob_band_start         (walk_rob_band_start),
    .walk_rob_band               (walk_rob_band),
    .rob_walk_buf_free           (rob_walk_buf_free),
    .homography_walk_hbuf        (homography_walk_hbuf),
    .walk_homography_slice       (walk_homography_slice),
    .walk_homography_slice_valid (walk_homography_slice_valid),
    .flushing                    (flushing),
    .item_issue                  (item_issue),
    .corner_path_empty           (corner_path_empty),
    .items_q                     (items_q),
    .inflight_q                  (inflight_q),
    .dir_valid                   (dir_valid),
    .req_fifo_ready              (req_fifo_ready),
    .column_push                 (column_push),
    .column_fifo_ready           (column_fifo_count != COLUMN_CREDIT_W'(COLUMN_DEPTH)),
    .tag_fifo_push               (item_issue && column_begin),
    .rob_walk_abandon            (rob_walk_abandon),
    .rob_walk_abandon_band       (rob_walk_abandon_band),
    .rob_walk_abandon_keep       (rob_walk_abandon_keep),
    .seq_walk_frame_start        (seq_walk_frame_start),
    .seq_walk_early_vsync        (seq_walk_early_vsync),
    .abandon_hit                 (abandon_hit),
    .running                     (state_q == WALK_RUN),
    .walking                     (band_active || (state_q == WALK_DONE)),
    .frame_run                   (walk_mesh_frame_run),
    .frame_pending_q             (frame_pending_q),
    .front_band_q                (front_band_q),
    .band_sent                   (band_sent),
    .oldest_open_q               (oldest_open_q),
    .claim_next_q                (claim_next_q),
    .row_top_q                   (row_top_q),
    .band_shift                  (band_shift),
    .tag_fifo_ready              (column_fifo_reserved != COLUMN_CREDIT_W'(COLUMN_DEPTH)),
    .frame_begin                 (frame_begin),
    .epoch_q                     (epoch_q),
    .band_end_made               (u_band_ends.made),
    .band_end_written            (u_band_ends.written),
    .band_end_zero_q             (u_band_ends.zero_q),
    .band_end_count_q            (u_band_ends.count_q)
);

bind bat_walk_interp bat_walk_interp_chk #(
    .PAIR_FIFO_DEPTH(PAIR_FIFO_DEPTH),
    .CREDIT_W       (CREDIT_W)
) u_bat_walk_interp_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .column_valid    (column_valid),
    .column_first    (column.first),
    .left_valid_q    (left_valid_q),
    .fifo_push       (out_valid_q[OUT_STAGES]),
    .fifo_count      (fifo_count),
    .credit_q        (credit_q),
    .bank_valid_q    (bank_valid_q),
    .setup_done      (setup_valid_q[SETUP_STAGES]),
    .marker_pending_q(marker_pending_q),
    .issue           (issue)
);
