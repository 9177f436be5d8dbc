// =============================================================================
// bat_rob_chk.sv: band ownership and video stream checks
// =============================================================================

module bat_rob_chk
  import bat_pkg::*;
#(
    parameter  int PIX_PER_CLK = 2,
    parameter  int MAX_WIDTH   = 2880,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK),
    localparam int BUFFERS     = band_buffers(PIX_PER_CLK)
) (
    input logic clk,
    input logic rst_n,

    input logic [XPOS_W-1:0] active_width,
    input logic              enable,

    input logic              seq_rob_frame_start,
    input logic              seq_rob_line_start,
    input logic [LINE_W-1:0] seq_rob_line,

    input logic                            filter_rob_write_valid,
    input bat_rob_write_t [PAIR_LANES-1:0] filter_rob_write,

    input logic              walk_rob_band_start,
    input logic [BAND_W-1:0] walk_rob_band,
    input logic              rob_walk_buf_free,
    input logic              rob_walk_abandon,
    input logic [BAND_W-1:0] rob_walk_abandon_band,
    input logic              rob_walk_abandon_keep,
    input logic              seq_rob_early_vsync,
    input logic              rob_regs_band_abandoned,

    input logic [PIXEL_W*PIX_PER_CLK-1:0] vid_tdata,
    input logic                           vid_tvalid,
    input logic                           vid_tready,
    input logic                           vid_tuser,
    input logic                           vid_tlast,

    input logic              rob_seq_first_beat,
    input logic [LINE_W-1:0] rob_seq_first_beat_line,

    // Internal state
    input logic                               out_push_ready,
    input logic                               s1_valid_q,
    input logic                               gen_active_q,
    input logic                               gen_black_q,
    input logic [    BUFFERS-1:0]             gen_buf_q,
    input logic [     LINE_W-1:0]             gen_line_q,
    input logic                               gen_old_q,
    input logic [     LINE_W-1:0]             s1_line_q,
    input logic [     LINE_W-1:0]             out_beat_line,
    input logic [    BUFFERS-1:0][       1:0] buf_state_q,
    input logic [    BUFFERS-1:0][BAND_W-1:0] buf_band_q,
    input logic [    BUFFERS-1:0]             buf_free_deferred_q,
    input logic                               pending_valid_q,
    input logic [     LINE_W-1:0]             pending_line_q,
    input logic                               pending_take,
    input logic                               gen_read,
    input logic                               write_owned,
    input logic                               ram_wr_en,
    input logic [    BUFFERS-1:0]             write_target,
    input logic [     XPOS_W-1:0]             write_word,
    input logic [PIX_PER_CLK-1:0]             ram_wr_mask,
    input logic [    BUFFERS-1:0]             buf_claim,
    input logic [    BUFFERS-1:0]             buf_complete,
    input logic [    BUFFERS-1:0]             buf_complete_q,
    input logic [    BUFFERS-1:0]             store_wr_valid_q
);

  localparam logic [1:0] BUF_FREE = 2'd0;
  localparam logic [1:0] BUF_CLAIMED = 2'd1;
  localparam logic [1:0] BUF_COMPLETE = 2'd2;

  // ===========================================================================
  // Video stream
  // ===========================================================================
  a_tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !vid_tvalid);

  a_tvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) vid_tvalid && !vid_tready |=> vid_tvalid);

  a_payload_hold :
  assert property (@(posedge clk) disable iff (!rst_n) vid_tvalid && !vid_tready |=> $stable(
      vid_tdata
  ) && $stable(
      vid_tuser
  ) && $stable(
      vid_tlast
  ));

  // tuser only on a line's first beat
  logic line_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open_q <= 1'b0;
    end else if (vid_tvalid && vid_tready) begin
      line_open_q <= !vid_tlast;
    end
  end

  a_tuser_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) vid_tvalid && vid_tuser |-> !line_open_q);

  // ===========================================================================
  // Filter write groups
  // ===========================================================================
  // A walker stop sends an empty group only for a band that no longer owns a
  // buffer, so an owned empty group would complete a band not fully written
  a_no_owned_empty_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_rob_write_valid && filter_rob_write[0].empty |-> !write_owned);

  a_empty_has_no_pixel :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_rob_write_valid && filter_rob_write[0].empty |-> filter_rob_write[0].pix_valid == '0);

  if (PIX_PER_CLK == 1) begin : g_one_pixel
    a_one_pixel_per_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      filter_rob_write_valid |-> filter_rob_write[0].pix_valid != 2'b11);
  end

  for (genvar lane = 1; lane < PAIR_LANES; lane++) begin : g_lane
    bat_rob_write_t head;
    bat_rob_write_t record;

    assign head   = filter_rob_write[0];
    assign record = filter_rob_write[lane];

    a_group_fields_match :
    assert property (@(posedge clk) disable iff (!rst_n)
      filter_rob_write_valid |-> record.band == head.band && record.line == head.line
        && record.epoch == head.epoch && record.empty == head.empty
        && record.last_of_band == head.last_of_band);

    a_empty_lane_has_no_pixel :
    assert property (@(posedge clk) disable iff (!rst_n)
      filter_rob_write_valid && record.empty |-> record.pix_valid == '0);

    // Lane g of group m holds pair 2m + g
    a_lane_position :
    assert property (@(posedge clk) disable iff (!rst_n)
      filter_rob_write_valid && record.pix_valid != '0 |-> record.xpair[0] == 1'(lane));

    a_head_position :
    assert property (@(posedge clk) disable iff (!rst_n)
      filter_rob_write_valid && head.pix_valid != '0 |-> head.xpair[0] == 1'b0);

    a_lanes_share_word :
    assert property (@(posedge clk) disable iff (!rst_n)
      filter_rob_write_valid && head.pix_valid != '0 && record.pix_valid != '0
        |-> head.xpair[XPAIR_W-1:1] == record.xpair[XPAIR_W-1:1]);
  end

  // ===========================================================================
  // Output queue credit
  // ===========================================================================
  a_out_push_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q |-> out_push_ready);

  // ===========================================================================
  // Band ownership
  // ===========================================================================
  // Frame count and the latest line start of the frame, taken or ignored
  localparam int FRAME_W = 32;

  logic [FRAME_W-1:0] frame_q;
  logic               line_seen_q;
  logic [ LINE_W-1:0] line_latest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q       <= '0;
      line_seen_q   <= 1'b0;
      line_latest_q <= '0;
    end else if (seq_rob_frame_start) begin
      frame_q     <= frame_q + 1'b1;
      line_seen_q <= 1'b0;
    end else if (seq_rob_line_start && enable) begin
      line_seen_q   <= 1'b1;
      line_latest_q <= seq_rob_line;
    end
  end

  // Frame of each line and buffer
  // A line takes the count at its start and a buffer the count at its
  // claim, so a start or claim in the frame start cycle belongs to the old
  // frame. The count never aliases, however many frame starts a line or a
  // buffer is held across.
  logic [FRAME_W-1:0]              pending_frame_q;
  logic [FRAME_W-1:0]              sending_frame_q;
  logic [BUFFERS-1:0][FRAME_W-1:0] buf_frame_q;
  logic                            line_accept;

  assign line_accept = seq_rob_line_start && enable && (!pending_valid_q || pending_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_frame_q <= '0;
    end else if (line_accept) begin
      pending_frame_q <= frame_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending_frame_q <= '0;
    end else if (pending_take) begin
      sending_frame_q <= pending_frame_q;
    end
  end

  for (genvar index = 0; index < BUFFERS; index++) begin : g_buf_frame
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_frame_q[index] <= '0;
      end else if (buf_claim[index]) begin
        buf_frame_q[index] <= frame_q;
      end
    end
  end

  a_claim_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) walk_rob_band_start |-> rob_walk_buf_free);

  // The walker sees a free buffer whenever any buffer is free
  logic [BUFFERS-1:0] free_now;

  for (genvar index = 0; index < BUFFERS; index++) begin : g_free_now
    assign free_now[index] = (buf_state_q[index] == BUF_FREE);
  end

  a_free_flag_any :
  assert property (@(posedge clk) disable iff (!rst_n) rob_walk_buf_free == (free_now != '0));

  a_read_one_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) gen_active_q && !gen_black_q |-> $onehot(
      gen_buf_q
  ));

  for (genvar index = 0; index < BUFFERS; index++) begin : g_owner
    logic [BAND_W-1:0] write_band;

    assign write_band = filter_rob_write[0].band;

    a_claim_takes_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      buf_claim[index] |-> buf_state_q[index] == BUF_FREE);

    // A claim takes the lowest free buffer
    if (index > 0) begin : g_lower
      a_claim_lowest_free :
      assert property (@(posedge clk) disable iff (!rst_n)
        buf_claim[index] |-> free_now[index-1:0] == '0);
    end

    // A write lands only in the buffer its own band has claimed in the
    // current frame
    a_write_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      ram_wr_en && write_target[index]
      |-> buf_state_q[index] == BUF_CLAIMED && buf_band_q[index] == write_band
        && buf_frame_q[index] == frame_q);

    // The generator reads only the complete buffer of its line's band
    a_read_complete_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
      gen_active_q && !gen_black_q && gen_buf_q[index]
      |-> buf_state_q[index] == BUF_COMPLETE && buf_band_q[index] == gen_line_q[BAND_W+1:2]);

    // Buffer claimed in the frame of the line's start
    a_read_buffer_of_line_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
      gen_active_q && !gen_black_q && gen_buf_q[index] |-> buf_frame_q[index] == sending_frame_q);

    a_deferred_while_reading :
    assert property (@(posedge clk) disable iff (!rst_n)
      buf_free_deferred_q[index] |-> gen_active_q && !gen_black_q && gen_buf_q[index]);

    // Abandonment of b and b+1 frees their buffers and keeps that of b+2
    a_abandon_frees :
    assert property (@(posedge clk) disable iff (!rst_n)
      rob_walk_abandon && buf_state_q[index] != BUF_FREE && buf_frame_q[index] == frame_q
        && (buf_band_q[index] == rob_walk_abandon_band
            || buf_band_q[index] == rob_walk_abandon_band + BAND_W'(1))
      |=> buf_state_q[index] == BUF_FREE || buf_free_deferred_q[index]);

    if (BUFFERS > 2) begin : g_keep
      a_abandon_keeps_third :
      assert property (@(posedge clk) disable iff (!rst_n)
        rob_walk_abandon && !seq_rob_early_vsync && buf_state_q[index] != BUF_FREE
          && buf_band_q[index] == rob_walk_abandon_band + BAND_W'(2)
        |=> buf_state_q[index] != BUF_FREE);
    end

    // No two buffers hold one band of a frame
    for (genvar other = index + 1; other < BUFFERS; other++) begin : g_pair
      a_band_single_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
        buf_state_q[index] != BUF_FREE && buf_state_q[other] != BUF_FREE
          && buf_frame_q[index] == buf_frame_q[other]
        |-> buf_band_q[index] != buf_band_q[other]);
    end
  end

  // The keep flag of an abandonment names exactly a held buffer of band b+2
  if (BUFFERS > 2) begin : g_keep_flag
    logic [BUFFERS-1:0] third_held;

    for (genvar index = 0; index < BUFFERS; index++) begin : g_held
      assign third_held[index] = (buf_state_q[index] != BUF_FREE)
          && (buf_frame_q[index] == frame_q)
          && (buf_band_q[index] == rob_walk_abandon_band + BAND_W'(2));
    end

    a_keep_flag_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
      rob_walk_abandon |-> rob_walk_abandon_keep == (third_held != '0));
  end else begin : g_no_keep_flag
    a_keep_flag_low :
    assert property (@(posedge clk) disable iff (!rst_n) !rob_walk_abandon_keep);
  end

  // ===========================================================================
  // Ended bands
  // ===========================================================================
  // A band has ended once the start of its last line has arrived, taken or
  // ignored, or its frame is over. A buffer of an ended band that no waiting
  // or current line reads must be free within three cycles.
  localparam int ENDED_WAIT = 3;

  for (genvar index = 0; index < BUFFERS; index++) begin : g_ended
    logic [LINE_W-1:0] last_line;
    logic              ended;
    logic              needed;
    logic [       2:0] unneeded_cycles_q;

    assign last_line = LINE_W'({buf_band_q[index], 2'(BAND_LINES - 1)});
    assign ended = (buf_frame_q[index] != frame_q) || (line_seen_q && (line_latest_q >= last_line));
    assign needed = (gen_active_q && !gen_black_q && gen_buf_q[index])
        || (pending_valid_q && (pending_line_q[BAND_W+1:2] == buf_band_q[index])
            && (pending_frame_q == buf_frame_q[index]));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unneeded_cycles_q <= '0;
      end else if ((buf_state_q[index] != BUF_FREE) && ended && !needed) begin
        unneeded_cycles_q <= unneeded_cycles_q + 3'(unneeded_cycles_q != 3'(ENDED_WAIT + 1));
      end else begin
        unneeded_cycles_q <= '0;
      end
    end

    a_ended_buffer_freed :
    assert property (@(posedge clk) disable iff (!rst_n) unneeded_cycles_q <= 3'(ENDED_WAIT));
  end

  // ===========================================================================
  // Line take
  // ===========================================================================
  // A line is in the formatter from its take until its last beat is taken on
  // the stream. The waiting line is due once no line is in the formatter.
  logic line_sending_q;
  logic take_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_sending_q <= 1'b0;
    end else if (pending_take) begin
      line_sending_q <= 1'b1;
    end else if (vid_tvalid && vid_tready && vid_tlast) begin
      line_sending_q <= 1'b0;
    end
  end

  assign take_due = pending_valid_q && !line_sending_q;

  a_take_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) pending_take |-> !line_sending_q);

  a_take_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_due && !seq_rob_early_vsync |-> pending_take);

  a_generator_starts_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) pending_take |=> gen_active_q);

  a_generator_idle_between_lines :
  assert property (@(posedge clk) disable iff (!rst_n) !line_sending_q |-> !gen_active_q);

  // ===========================================================================
  // Line in flight
  // ===========================================================================
  // Every beat in stage 1 and the output queue belongs to the line taken
  // last, so one old flag in the generator serves all its beats
  logic [LINE_W-1:0] sending_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending_line_q <= '0;
    end else if (pending_take) begin
      sending_line_q <= pending_line_q;
    end
  end

  a_stage_beat_of_line :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q |-> s1_line_q == sending_line_q);

  a_queue_beat_of_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    vid_tvalid |-> out_beat_line == sending_line_q);

  a_line_old :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_sending_q |-> gen_old_q == (sending_frame_q != frame_q));

  // ===========================================================================
  // First beat report
  // ===========================================================================
  // The sequencer sees the first beat of a line only when the line's start
  // arrived in the current frame. A frame start in the cycle of the start,
  // of the take or of the beat still ends the line's frame.
  logic              first_taken;
  logic              report_due;
  logic              report_due_q;
  logic [LINE_W-1:0] report_line_q;

  assign first_taken = vid_tvalid && vid_tready && !line_open_q;
  assign report_due  = first_taken && (sending_frame_q == frame_q) && !seq_rob_frame_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_due_q  <= 1'b0;
      report_line_q <= '0;
    end else begin
      report_due_q  <= report_due;
      report_line_q <= sending_line_q;
    end
  end

  a_first_beat_report :
  assert property (@(posedge clk) disable iff (!rst_n) rob_seq_first_beat == report_due_q);

  a_first_beat_report_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    report_due_q |-> rob_seq_first_beat_line == report_line_q);

  // ===========================================================================
  // Lines across a frame start
  // ===========================================================================
  // A line of an earlier frame, taken after a frame start, abandons no band
  a_old_line_no_abandon :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_take && pending_frame_q != frame_q |=> !rob_walk_abandon);

  // An early vsync drops the waiting line, also in the cycle it is due
  a_no_take_at_early_vsync :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rob_early_vsync && !line_sending_q |=> !gen_active_q);

  a_early_vsync_drops_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rob_early_vsync && !(seq_rob_line_start && enable) |=> !pending_valid_q);

  // Early vsyncs in the cycle a waiting line is due, counted for the test
  // that needs them
  longint unsigned vsync_take_count = 0;

  always @(posedge clk) begin
    if (rst_n && seq_rob_early_vsync && take_due) begin
      vsync_take_count <= vsync_take_count + 1;
    end
  end

  final begin
    if ($test$plusargs("need_vsync_take") && vsync_take_count == 0) begin
      $error("bat_rob_chk: no early vsync came in the cycle a waiting line was due");
    end else if ($test$plusargs("need_vsync_take")) begin
      $display("bat_rob_chk: %0d early vsyncs in the cycle a waiting line was due",
               vsync_take_count);
    end
  end

  // ===========================================================================
  // Band store ports
  // ===========================================================================
  // A filter write and a formatter read never use one buffer in a cycle
  a_band_store_no_meet :
  assert property (@(posedge clk) disable iff (!rst_n)
    gen_read && ram_wr_en |-> (write_target & gen_buf_q) == '0);

  // The registered write of a buffer never meets its read, and a complete
  // buffer has no write left in its register
  for (genvar index = 0; index < BUFFERS; index++) begin : g_store_write
    a_store_write_no_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      store_wr_valid_q[index] |-> !(gen_read && gen_buf_q[index]));

    // Stronger form that the address select at four pixels per clock relies on
    a_store_write_no_line :
    assert property (@(posedge clk) disable iff (!rst_n)
      store_wr_valid_q[index] |-> !(gen_active_q && !gen_black_q && gen_buf_q[index]));

    a_complete_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      buf_state_q[index] == BUF_COMPLETE |-> !store_wr_valid_q[index]);

    a_complete_follows_last_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      buf_complete[index] && !buf_claim[index] |=> buf_complete_q[index]
        || buf_state_q[index] == BUF_FREE);
  end

  // Cycles with a write and a read on the two buffers, counted for the test
  longint unsigned overlap_count = 0;

  always @(posedge clk) begin
    if (rst_n && gen_read && ram_wr_en) begin
      overlap_count <= overlap_count + 1;
    end
  end

  final begin
    if ($test$plusargs("need_band_overlap") && overlap_count == 0) begin
      $error("bat_rob_chk: no cycle wrote one band buffer while reading the other");
    end else if ($test$plusargs("need_band_overlap")) begin
      $display("bat_rob_chk: %0d cycles wrote one band buffer while reading the other",
               overlap_count);
    end
  end

  // ===========================================================================
  // Band contents
  // ===========================================================================
  // Every pixel of a band is written exactly once between the claim of its
  // buffer and its completion. Tracking starts with the first claim after
  // reset. The width is the one at the claim, since a late last write of an
  // old frame can meet the new frame's width in the frame-start cycle.
  logic [BUFFERS-1:0] tracked_q;
  bit                 written    [BUFFERS] [BAND_LINES][MAX_WIDTH];
  int                 claim_width[BUFFERS];
  int                 write_buf;
  int                 write_line;
  int                 pixel_x;
  int                 missing;

  assign write_line = int'(filter_rob_write[0].line);

  always @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= '0;
    end else begin
      for (int index = 0; index < BUFFERS; index++) begin
        if (buf_claim[index]) begin
          tracked_q[index] <= 1'b1;
          claim_width[index] = int'(active_width);
          for (int line = 0; line < BAND_LINES; line++) begin
            for (int x = 0; x < MAX_WIDTH; x++) begin
              written[index][line][x] = 1'b0;
            end
          end
        end
      end

      write_buf = 0;
      for (int index = 0; index < BUFFERS; index++) begin
        if (write_target[index]) begin
          write_buf = index;
        end
      end

      if (ram_wr_en && tracked_q[write_buf]) begin
        for (int column = 0; column < PIX_PER_CLK; column++) begin
          if (ram_wr_mask[column]) begin
            pixel_x = int'(write_word) * PIX_PER_CLK + column;
            a_pixel_written_once :
            assert (!written[write_buf][write_line][pixel_x])
            else
              $error(
                  "bat_rob_chk: line %0d pixel %0d of buffer %0d written twice",
                  write_line,
                  pixel_x,
                  write_buf
              );
            written[write_buf][write_line][pixel_x] = 1'b1;
          end
        end
      end

      // Output is undefined at a width outside its range, so such a band is
      // not checked for missing pixels.
      for (int index = 0; index < BUFFERS; index++) begin
        if (buf_complete[index] && tracked_q[index] && (claim_width[index] & 15) == 0) begin
          missing = 0;
          for (int line = 0; line < BAND_LINES; line++) begin
            for (int x = 0; x < MAX_WIDTH; x++) begin
              if (x < claim_width[index] && !written[index][line][x]) begin
                missing = missing + 1;
              end
            end
          end
          a_band_complete_full :
          assert (missing == 0)
          else
            $error(
                "bat_rob_chk: band of buffer %0d completed with %0d pixels unwritten",
                index,
                missing
            );
        end
      end
    end
  end

  a_abandon_counts_two :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_walk_abandon |-> rob_regs_band_abandoned ##1 rob_regs_band_abandoned);

endmodule

bind bat_rob bat_rob_chk #(
    .PIX_PER_CLK(PIX_PER_CLK),
    .MAX_WIDTH  (MAX_WIDTH)
) u_bat_rob_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .active_width           (regs_rob_frame_cfg.active_width),
    .enable                 (regs_rob_frame_cfg.enable),
    .seq_rob_frame_start    (seq_rob_frame_start),
    .seq_rob_line_start     (seq_rob_line_start),
    .seq_rob_line           (seq_rob_line),
    .filter_rob_write_valid (filter_rob_write_valid),
    .filter_rob_write       (filter_rob_write),
    .walk_rob_band_start    (walk_rob_band_start),
    .walk_rob_band          (walk_rob_band),
    .rob_walk_buf_free      (rob_walk_buf_free),
    .rob_walk_abandon       (rob_walk_abandon),
    .rob_walk_abandon_band  (rob_walk_abandon_band),
    .rob_walk_abandon_keep  (rob_walk_abandon_keep),
    .seq_rob_early_vsync    (seq_rob_early_vsync),
    .rob_regs_band_abandoned(rob_regs_band_abandoned),
    .vid_tdata              (vid_tdata),
    .vid_tvalid             (vid_tvalid),
    .vid_tready             (vid_tready),
    .vid_tuser              (vid_tuser),
    .vid_tlast              (vid_tlast),
    .rob_seq_first_beat     (rob_seq_first_beat),
    .rob_seq_first_beat_line(rob_seq_first_beat_line),
    .out_push_ready         (out_push_ready),
    .s1_valid_q             (s1_valid_q),
    .gen_active_q           (gen_active_q),
    .gen_black_q            (gen_black_q),
    .gen_buf_q              (gen_buf_q),
    .gen_line_q             (gen_line_q),
    .gen_old_q              (gen_old_q),
    .s1_line_q              (s1_line_q),
    .out_beat_line          (out_beat.line),
    .buf_state_q            (buf_state_q),
    .buf_band_q             (buf_band_q),
    .buf_free_deferred_q    (buf_free_deferred_q),
    .pending_valid_q        (pending_valid_q),
    .pending_line_q         (pending_line_q),
    .pending_take           (pending_take),
    .gen_read               (gen_read),
    .write_owned            (write_owned),
    .ram_wr_en              (ram_wr_en),
    .write_target           (write_target),
    .write_word             (write_word),
    .ram_wr_mask            (ram_wr_mask),
    .buf_claim              (buf_claim),
    .buf_complete           (buf_complete),
    .buf_complete_q         (buf_complete_q),
    .store_wr_valid_q       (store_wr_valid_q)
);
