// =============================================================================
// bat_rob.sv: band store and line formatter
// =============================================================================

module bat_rob
  import bat_pkg::*;
#(
    parameter  int PIX_PER_CLK = 2,
    parameter  int MAX_WIDTH   = 2880,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK)
) (
    input logic clk,
    input logic rst_n,

    // Frame configuration and buffer in use, of which the enable, the active
    // width and the buffer valid flag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input bat_frame_cfg_t regs_rob_frame_cfg,
    input bat_eye_buf_t   regs_rob_eye_buf,
    /* verilator lint_on UNUSEDSIGNAL */

    // Display timing
    input logic              seq_rob_frame_start,
    input logic              seq_rob_early_vsync,
    input logic              seq_rob_line_start,
    input logic [LINE_W-1:0] seq_rob_line,

    // Filter writes, one record per pair lane
    input logic                            filter_rob_write_valid,
    input bat_rob_write_t [PAIR_LANES-1:0] filter_rob_write,

    // Band ownership
    input  logic              walk_rob_band_start,
    input  logic [BAND_W-1:0] walk_rob_band,
    output logic              rob_walk_buf_free,
    output logic              rob_walk_abandon,
    output logic [BAND_W-1:0] rob_walk_abandon_band,
    output logic              rob_walk_abandon_keep,

    // Video stream
    output logic [PIXEL_W*PIX_PER_CLK-1:0] vid_tdata,
    output logic                           vid_tvalid,
    input  logic                           vid_tready,
    output logic                           vid_tuser,
    output logic                           vid_tlast,

    // Events
    output logic              rob_seq_first_beat,
    output logic [LINE_W-1:0] rob_seq_first_beat_line,
    output logic              rob_regs_timing_error,
    output logic              rob_regs_underflow_line,
    output logic              rob_regs_band_abandoned,
    output logic              rob_regs_line_sent
);

  // ===========================================================================
  // Band store geometry
  // ===========================================================================
  // A word holds one beat, PIX_PER_CLK pixels, so the writes of a group touch
  // one word and every beat reads exactly one word.
  localparam int BAND_BUFFERS = band_buffers(PIX_PER_CLK);
  localparam int LANE_PIX = lane_pixels(PIX_PER_CLK);
  localparam int WORD_PIX = PIX_PER_CLK;
  localparam int WORD_W = WORD_PIX * PIXEL_W;
  localparam int BEAT_W = PIX_PER_CLK * PIXEL_W;
  localparam int WORDS_PER_LINE = MAX_WIDTH / WORD_PIX;
  localparam int BUFFER_DEPTH = BAND_LINES * WORDS_PER_LINE;
  localparam int ADDR_W = $clog2(BUFFER_DEPTH);
  localparam int WORD_IDX_W = XPOS_W;
  localparam int PIX_SHIFT = $clog2(PIX_PER_CLK);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int LAST_LINE_OF_BAND = BAND_LINES - 1;

  if (PIX_PER_CLK != 1 && PIX_PER_CLK != 2 && PIX_PER_CLK != 4) begin : g_bad_pix
    $fatal(1, "bat_rob: PIX_PER_CLK must be 1, 2 or 4");
  end
  if (WORDS_PER_LINE * WORD_PIX != MAX_WIDTH) begin : g_bad_width
    $fatal(1, "bat_rob: MAX_WIDTH must be a multiple of the word size");
  end

  typedef logic [BAND_LINES-1:0][ADDR_W-1:0] base_table_t;

  function automatic base_table_t line_bases();
    base_table_t table_value;
    for (int line = 0; line < BAND_LINES; line++) begin
      table_value[line] = ADDR_W'(line * WORDS_PER_LINE);
    end
    return table_value;
  endfunction

  localparam base_table_t LINE_BASE = line_bases();

  // ===========================================================================
  // Buffer ownership
  // ===========================================================================
  typedef enum logic [1:0] {
    BUF_FREE     = 2'd0,
    BUF_CLAIMED  = 2'd1,
    BUF_COMPLETE = 2'd2
  } buf_state_e;

  buf_state_e     [BAND_BUFFERS-1:0]             buf_state_q;
  logic           [BAND_BUFFERS-1:0][BAND_W-1:0] buf_band_q;
  logic           [BAND_BUFFERS-1:0]             buf_epoch_q;
  logic           [BAND_BUFFERS-1:0]             buf_old_q;
  logic           [BAND_BUFFERS-1:0]             buf_free_deferred_q;
  logic           [BAND_BUFFERS-1:0]             buf_ended_q;
  logic           [BAND_BUFFERS-1:0]             buf_free;
  logic           [BAND_BUFFERS-1:0]             claim_target;
  logic           [BAND_BUFFERS-1:0]             buf_free_now;
  logic           [BAND_BUFFERS-1:0]             buf_claim;
  logic           [BAND_BUFFERS-1:0]             buf_complete;
  logic           [BAND_BUFFERS-1:0]             buf_complete_q;
  logic                                          claim_accept;
  logic                                          abandon_valid_q;
  logic           [      BAND_W-1:0]             abandon_through_q;

  // ===========================================================================
  // Filter write
  // ===========================================================================
  // The lanes of a group share band, line and flags, which are read from
  // lane 0, and each lane brings its own pixel mask.
  /* verilator lint_off UNUSEDSIGNAL */
  bat_rob_write_t                                write_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [BAND_BUFFERS-1:0]             write_match;
  logic           [BAND_BUFFERS-1:0]             write_target;
  logic                                          write_owned;
  logic                                          write_in_line;
  logic                                          write_any_pixel;
  logic                                          ram_wr_en;
  logic           [      ADDR_W-1:0]             ram_wr_addr;
  logic           [    WORD_PIX-1:0]             ram_wr_mask;
  logic           [      WORD_W-1:0]             ram_wr_data;
  logic           [  WORD_IDX_W-1:0]             write_word;

  // Frame epoch
  // A write from a frame cut short by an early vsync carries the old parity
  // and is dropped, even when its band number owns a buffer again.
  logic                                          epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
    end else if (seq_rob_frame_start) begin
      epoch_q <= !epoch_q;
    end
  end

  assign write_head = filter_rob_write[0];

  // Owner of the write's band
  // A kept buffer of an earlier frame takes no write
  for (genvar index = 0; index < BAND_BUFFERS; index++) begin : g_write_match
    assign write_match[index] = (buf_state_q[index] == BUF_CLAIMED) && !buf_complete_q[index]
        && !buf_old_q[index] && (buf_band_q[index] == write_head.band)
        && (buf_epoch_q[index] == write_head.epoch);
  end

  assign write_target = write_match & ~(write_match - BAND_BUFFERS'(1));
  assign write_owned  = (write_match != '0) && (write_head.epoch == epoch_q);

  // Word of the group
  if (PIX_PER_CLK == 1) begin : g_word_pixel
    assign write_word = {write_head.xpair, write_head.pix_valid[1]};
  end else if (PAIR_LANES == 1) begin : g_word_pair
    assign write_word = WORD_IDX_W'(write_head.xpair);
  end else begin : g_word_group
    // A lane without pixels may carry any xpair, so the word is taken from
    // a lane that writes
    logic [XPAIR_W-1:0] lead_xpair;

    assign lead_xpair = (write_head.pix_valid != '0) ? write_head.xpair : filter_rob_write[1].xpair;
    assign write_word = WORD_IDX_W'(lead_xpair >> 1);
  end

  assign write_in_line = (write_word < WORD_IDX_W'(WORDS_PER_LINE));
  assign ram_wr_addr   = LINE_BASE[write_head.line] + ADDR_W'(write_word);

  // Column data and mask, column c from lane c / LANE_PIX
  for (genvar column = 0; column < WORD_PIX; column++) begin : g_write_column
    localparam int LANE = column / LANE_PIX;
    localparam int SLOT = column % LANE_PIX;

    assign ram_wr_data[column*PIXEL_W+:PIXEL_W] = filter_rob_write[LANE].pixel[SLOT];
    if (PIX_PER_CLK == 1) begin : g_one
      assign ram_wr_mask[column] = (filter_rob_write[LANE].pix_valid != '0);
    end else begin : g_slot
      assign ram_wr_mask[column] = filter_rob_write[LANE].pix_valid[SLOT];
    end
  end

  assign write_any_pixel = (ram_wr_mask != '0);
  assign ram_wr_en = filter_rob_write_valid && write_owned && write_in_line
      && !write_head.empty && write_any_pixel;

  // Claim of the lowest free buffer
  // An ended band frees its buffer ahead of band order, so the claim takes
  // whichever buffer is free instead of a fixed turn.
  assign claim_accept = walk_rob_band_start
      && !(abandon_valid_q && (walk_rob_band <= abandon_through_q));
  assign claim_target = buf_free & ~(buf_free - BAND_BUFFERS'(1));

  for (genvar index = 0; index < BAND_BUFFERS; index++) begin : g_complete
    assign buf_free[index] = (buf_state_q[index] == BUF_FREE);
    assign buf_complete[index] = filter_rob_write_valid && write_owned && write_target[index]
        && write_head.last_of_band;
    assign buf_claim[index] = claim_accept && claim_target[index];
  end

  // Completion one cycle late
  // The last write of a band reaches its RAM one cycle after the filter
  // sends it, so the buffer turns complete with that write and the generator
  // cannot read a word still in the write register. A buffer freed or claimed
  // again in the meantime is not completed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_complete_q <= '0;
    end else begin
      buf_complete_q <= buf_complete & ~buf_free_now & ~buf_claim;
    end
  end

  // ===========================================================================
  // Line start queue
  // ===========================================================================
  logic              enabled;
  logic              pending_valid_q;
  logic [LINE_W-1:0] pending_line_q;
  logic              pending_epoch_q;
  logic              pending_old_q;
  logic              pending_take;
  logic              line_busy;
  logic              line_start;
  logic              line_accept;
  logic              timing_error;

  assign enabled = regs_rob_frame_cfg.enable;
  assign line_start = seq_rob_line_start && enabled;
  assign line_accept = line_start && (!pending_valid_q || pending_take);
  assign timing_error = line_start && (line_busy || pending_valid_q);

  // Ended bands
  // A band whose last line start is ignored is never read to its end. The
  // latest such band of the frame is kept, and every band up to it has ended.
  logic              ignored_last;
  logic              ended_valid_q;
  logic [BAND_W-1:0] ended_through_q;

  assign ignored_last = line_start && !line_accept && (seq_rob_line[1:0] == 2'(LAST_LINE_OF_BAND));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_valid_q   <= 1'b0;
      ended_through_q <= '0;
    end else if (seq_rob_frame_start) begin
      ended_valid_q   <= 1'b0;
      ended_through_q <= '0;
    end else if (ignored_last) begin
      ended_valid_q   <= 1'b1;
      ended_through_q <= seq_rob_line[BAND_W+1:2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else if (line_accept) begin
      pending_valid_q <= 1'b1;
    end else if (pending_take || (seq_rob_early_vsync && pending_valid_q)) begin
      pending_valid_q <= 1'b0;
    end
  end

  // A line keeps the width and buffer of its own frame, even when a frame
  // start comes while it waits
  logic [XPOS_W-1:0] line_beats;
  logic [XPOS_W-1:0] pending_last_beat_q;
  logic              pending_buffered_q;

  assign line_beats = regs_rob_frame_cfg.active_width >> PIX_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_line_q      <= '0;
      pending_epoch_q     <= 1'b0;
      pending_last_beat_q <= '0;
      pending_buffered_q  <= 1'b0;
    end else if (line_accept) begin
      pending_line_q      <= seq_rob_line;
      pending_epoch_q     <= epoch_q;
      pending_last_beat_q <= (line_beats == '0) ? '0 : line_beats - 1'b1;
      pending_buffered_q  <= regs_rob_eye_buf.valid;
    end
  end

  // Old line flag
  // Set by every frame start the line meets, including one in the cycle of
  // its start. The parity alone would call a line current again after two
  // frame starts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_old_q <= 1'b0;
    end else if (line_accept) begin
      pending_old_q <= seq_rob_frame_start;
    end else if (seq_rob_frame_start) begin
      pending_old_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Line decision
  // ===========================================================================
  logic                    gen_active_q;
  logic                    gen_black_q;
  logic [BAND_BUFFERS-1:0] gen_buf_q;
  logic [      LINE_W-1:0] gen_line_q;
  logic                    gen_old_q;
  logic                    gen_done;
  logic                    gen_issue;

  logic [      BAND_W-1:0] start_band;
  logic [BAND_BUFFERS-1:0] start_match;
  logic [BAND_BUFFERS-1:0] start_buf;
  logic                    start_complete;
  logic                    start_underflow;
  logic                    start_abandon;
  logic                    start_last_line;
  logic                    abandoned_band;

  // The waiting line is taken once the line before it has been sent, that is
  // once its last beat has left the output queue, so that until then a
  // further line start is ignored and an early vsync drops the waiting line.
  // An early vsync drops it even in the cycle it would be taken.
  assign pending_take = pending_valid_q && !line_busy && !seq_rob_early_vsync;
  assign start_band = pending_line_q[BAND_W+1:2];
  assign start_last_line = (pending_line_q[1:0] == 2'(LAST_LINE_OF_BAND));

  // Buffer of the line's band
  // The old flags of the line and the buffer must agree, so that a buffer
  // left complete by a dropped last line start is never sent as the same
  // band of a later frame. The parity then tells apart the kept buffers of
  // two old frames.
  logic [BAND_BUFFERS-1:0] line_frame_match;

  for (genvar index = 0; index < BAND_BUFFERS; index++) begin : g_start_match
    assign line_frame_match[index] = (buf_band_q[index] == start_band)
        && (buf_epoch_q[index] == pending_epoch_q) && (buf_old_q[index] == pending_old_q);
    assign start_match[index] = (buf_state_q[index] == BUF_COMPLETE) && line_frame_match[index];
  end

  // A line of an abandoned band is black even when a late write completed
  // its buffer after the abandonment
  assign start_buf = start_match & ~(start_match - BAND_BUFFERS'(1));
  // A line of the old frame taken after a frame start abandons no band, and
  // the abandonment registers of the new frame do not apply to it
  logic start_current;

  assign start_current = !pending_old_q;
  assign abandoned_band = abandon_valid_q && start_current && (start_band <= abandon_through_q);
  assign start_complete = pending_buffered_q && (start_match != '0) && !abandoned_band;
  assign start_underflow = pending_buffered_q && !start_complete;
  assign start_abandon = pending_take && start_underflow && start_last_line && !abandoned_band
      && start_current;

  // Ignored last line start of a late band
  // The start is tested in its own cycle. It never meets a taken line, since
  // a start is ignored only while the waiting slot is full and not taken.
  logic [      BAND_W-1:0] ignored_band;
  logic [BAND_BUFFERS-1:0] ignored_match;
  logic                    ignored_abandon;
  logic                    abandon_now;
  logic [      BAND_W-1:0] abandon_band;

  assign ignored_band = seq_rob_line[BAND_W+1:2];
  for (genvar index = 0; index < BAND_BUFFERS; index++) begin : g_ignored_match
    assign ignored_match[index] = (buf_state_q[index] == BUF_COMPLETE)
        && !buf_old_q[index] && (buf_band_q[index] == ignored_band);
  end

  assign ignored_abandon = ignored_last && regs_rob_eye_buf.valid && (ignored_match == '0)
      && !(abandon_valid_q && (ignored_band <= abandon_through_q));
  assign abandon_now = start_abandon || ignored_abandon;
  assign abandon_band = start_abandon ? start_band : ignored_band;

  // Band b+2 keeps its buffer
  // The walker runs on exactly when band b+2 holds a buffer or claims one in
  // the decision cycle, so the flag goes with the abandon pulse and the
  // walker needs no band compare of its own on that path.
  logic start_keep;

  if (BAND_BUFFERS > 2) begin : g_start_keep
    logic [      BAND_W-1:0] keep_band;
    logic [BAND_BUFFERS-1:0] keep_match;

    assign keep_band = abandon_band + BAND_W'(2);
    for (genvar index = 0; index < BAND_BUFFERS; index++) begin : g_keep_match
      assign keep_match[index] = (buf_state_q[index] != BUF_FREE)
          && !buf_old_q[index] && (buf_band_q[index] == keep_band);
    end
    assign start_keep = (keep_match != '0) || (claim_accept && (walk_rob_band == keep_band));
  end else begin : g_no_start_keep
    assign start_keep = 1'b0;
  end

  // Bands b and b+1 stay abandoned until the next frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandon_valid_q   <= 1'b0;
      abandon_through_q <= '0;
    end else if (seq_rob_frame_start) begin
      abandon_valid_q   <= 1'b0;
      abandon_through_q <= '0;
    end else if (abandon_now) begin
      abandon_valid_q   <= 1'b1;
      abandon_through_q <= abandon_band + 1'b1;
    end
  end

  // ===========================================================================
  // Beat generator
  // ===========================================================================
  logic [     XPOS_W-1:0] gen_beat_q;
  logic [     XPOS_W-1:0] gen_last_beat_q;
  logic [     ADDR_W-1:0] gen_addr_q;
  logic                   gen_last;
  logic                   gen_read;
  logic                   out_credit;
  logic [OUT_COUNT_W-1:0] out_count;
  logic                   s1_valid_q;

  assign out_credit = (OUT_COUNT_W'(s1_valid_q) + out_count) < OUT_COUNT_W'(OUT_DEPTH - 1);
  assign gen_issue  = gen_active_q && out_credit;
  assign gen_last   = (gen_beat_q == gen_last_beat_q);
  assign gen_done   = gen_issue && gen_last;
  assign gen_read   = gen_issue && !gen_black_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_active_q <= 1'b0;
    end else if (pending_take) begin
      gen_active_q <= 1'b1;
    end else if (gen_done) begin
      gen_active_q <= 1'b0;
    end
  end

  // A zero width still sends one beat per line so framing never stalls.
  // A line is taken only once the line before it has left the output queue,
  // and every beat in flight therefore belongs to the line held here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_black_q     <= 1'b1;
      gen_buf_q       <= '0;
      gen_line_q      <= '0;
      gen_last_beat_q <= '0;
    end else if (pending_take) begin
      gen_black_q     <= !start_complete;
      gen_buf_q       <= start_buf;
      gen_line_q      <= pending_line_q;
      gen_last_beat_q <= pending_last_beat_q;
    end
  end

  // The old flag goes on with the line and is set by every frame start
  // until the next take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_old_q <= 1'b0;
    end else if (pending_take || seq_rob_frame_start) begin
      gen_old_q <= (pending_take && pending_old_q) || seq_rob_frame_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_beat_q <= '0;
      gen_addr_q <= '0;
    end else if (pending_take) begin
      gen_beat_q <= '0;
      gen_addr_q <= LINE_BASE[pending_line_q[1:0]];
    end else if (gen_issue) begin
      gen_beat_q <= gen_beat_q + 1'b1;
      if (gen_read) begin
        gen_addr_q <= gen_addr_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Buffer state
  // ===========================================================================
  // A buffer that the generator is reading is freed only once its line has
  // been read, so a new band cannot overwrite a line still being sent. An
  // abandonment frees the buffers one cycle after the walker sees the abandon
  // pulse, and a claim of an abandoned band is ignored, so the walker cannot
  // claim band b+1 again in the cycle the buffers come free.
  //
  // An abandonment frees the buffers of bands b and b+1, which no line reads
  // at that point. An ended band frees its buffer once no line of it waits
  // or is read. A frame start ends every band of the old frame, and an
  // ignored last line start ends its band and every band before it. The
  // band compare of the ignored start ends at the ended flag, off the path to
  // the free flag.
  logic line_done_free;

  assign line_done_free = gen_done && !gen_black_q && (gen_line_q[1:0] == 2'(LAST_LINE_OF_BAND));

  for (genvar index = 0; index < BAND_BUFFERS; index++) begin : g_buf
    logic reading;
    logic abandoned;
    logic pending_band;
    logic needed;
    logic held;
    logic ended_now;
    logic release_req;

    assign held = (buf_state_q[index] != BUF_FREE);
    assign reading = gen_active_q && !gen_black_q && gen_buf_q[index] && !gen_done;
    assign pending_band = pending_valid_q && line_frame_match[index];
    assign needed = reading || pending_band;
    assign ended_now = buf_ended_q[index] || (seq_rob_frame_start && held);
    assign abandoned = rob_walk_abandon && held && !buf_old_q[index]
        && ((buf_band_q[index] == rob_walk_abandon_band)
            || (buf_band_q[index] == rob_walk_abandon_band + BAND_W'(1)));
    assign release_req = seq_rob_early_vsync || abandoned;
    assign buf_free_now[index] = (release_req && !reading)
        || (ended_now && !needed)
        || (gen_done && gen_buf_q[index]
            && (buf_free_deferred_q[index] || (line_done_free
                && buf_band_q[index] == gen_line_q[BAND_W+1:2])));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_free_deferred_q[index] <= 1'b0;
      end else if (buf_free_now[index]) begin
        buf_free_deferred_q[index] <= 1'b0;
      end else if (release_req && reading) begin
        buf_free_deferred_q[index] <= 1'b1;
      end
    end

    // Ended flag
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_ended_q[index] <= 1'b0;
      end else if (buf_free_now[index]) begin
        buf_ended_q[index] <= 1'b0;
      end else if (held) begin
        buf_ended_q[index] <= ended_now || (ended_valid_q && !buf_old_q[index]
            && (buf_band_q[index] <= ended_through_q));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_state_q[index] <= BUF_FREE;
      end else if (buf_free_now[index]) begin
        buf_state_q[index] <= BUF_FREE;
      end else if (buf_claim[index]) begin
        buf_state_q[index] <= BUF_CLAIMED;
      end else if (buf_complete_q[index]) begin
        buf_state_q[index] <= BUF_COMPLETE;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_band_q[index]  <= '0;
        buf_epoch_q[index] <= 1'b0;
      end else if (buf_claim[index]) begin
        buf_band_q[index]  <= walk_rob_band;
        buf_epoch_q[index] <= epoch_q;
      end
    end

    // Old buffer flag
    // Set on every buffer that a frame start leaves held. Tests for a buffer
    // of the current frame use it instead of the parity, which matches again
    // two frame starts later.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_old_q[index] <= 1'b0;
      end else if (buf_free_now[index]) begin
        buf_old_q[index] <= 1'b0;
      end else if (buf_claim[index]) begin
        buf_old_q[index] <= seq_rob_frame_start;
      end else if (seq_rob_frame_start && held) begin
        buf_old_q[index] <= 1'b1;
      end
    end
  end

  assign rob_walk_buf_free = (buf_free != '0);

  // ===========================================================================
  // Band store
  // ===========================================================================
  // Each band buffer has its own one-port RAMs. The filter writes only a
  // claimed buffer and the formatter reads only a complete one, so they never
  // meet on one buffer. Should a claim of a busy buffer make them meet, the
  // read keeps the port and the write is dropped.
  //
  // Each buffer registers its own write in front of its RAMs. The band match
  // and the address sum then end at a register instead of fanning out to the
  // address pins of every column RAM of every buffer.
  //
  // At four pixels per clock one address gate of a buffer drives the pins of
  // its 48 macros, and synthesis leaves that net unbuffered. There a buffer's
  // RAMs are read in every cycle of a line that reads it, from a register of
  // their own, so the address and enable no longer wait for the output
  // credit. A read without credit fetches the word the next beat reads again.
  localparam bit READ_WHOLE_LINE = (PIX_PER_CLK == 4);

  typedef struct packed {
    logic [ADDR_W-1:0]   addr;
    logic [WORD_PIX-1:0] mask;
    logic [WORD_W-1:0]   data;
  } store_write_t;

  logic         [BAND_BUFFERS-1:0][WORD_W-1:0] buf_rd_data;
  logic         [BAND_BUFFERS-1:0]             read_buf_q;
  logic         [      WORD_W-1:0]             ram_rd_data;
  logic         [BAND_BUFFERS-1:0]             store_wr_valid_q;
  store_write_t [BAND_BUFFERS-1:0]             store_wr_q;

  for (genvar buffer = 0; buffer < BAND_BUFFERS; buffer++) begin : g_buffer
    logic buffer_read;
    logic buffer_write;

    if (READ_WHOLE_LINE) begin : g_line_read
      logic line_read_q;

      // Set with the line's buffer, cleared after its last beat
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          line_read_q <= 1'b0;
        end else if (pending_take) begin
          line_read_q <= start_complete && start_buf[buffer];
        end else if (gen_done) begin
          line_read_q <= 1'b0;
        end
      end

      assign buffer_read = line_read_q;
    end else begin : g_beat_read
      assign buffer_read = gen_read && gen_buf_q[buffer];
    end

    assign buffer_write = ram_wr_en && write_target[buffer];

    // Write register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        store_wr_valid_q[buffer] <= 1'b0;
      end else begin
        store_wr_valid_q[buffer] <= buffer_write;
      end
    end

    // Loaded only by this buffer's writes. A shared enable lets synthesis
    // merge the copies into one register that drives every buffer.
    always_ff @(posedge clk) begin
      if (buffer_write) begin
        store_wr_q[buffer].addr <= ram_wr_addr;
        store_wr_q[buffer].mask <= ram_wr_mask;
        store_wr_q[buffer].data <= ram_wr_data;
      end
    end

    // One RAM per pixel column, so a single-pixel write needs no write mask
    for (genvar column = 0; column < WORD_PIX; column++) begin : g_column
      logic column_write;

      assign column_write = store_wr_valid_q[buffer] && store_wr_q[buffer].mask[column]
          && !buffer_read;

      bat_ram_1rw #(
          .DEPTH    (BUFFER_DEPTH),
          .WIDTH    (PIXEL_W),
          .READ_HOLD(1'b0)
      ) u_band_store (
          .clk    (clk),
          .en     (buffer_read || column_write),
          .wr_en  (column_write),
          .addr   (buffer_read ? gen_addr_q : store_wr_q[buffer].addr),
          .wr_data(store_wr_q[buffer].data[column*PIXEL_W+:PIXEL_W]),
          .rd_data(buf_rd_data[buffer][column*PIXEL_W+:PIXEL_W])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (gen_read) begin
      read_buf_q <= gen_buf_q;
    end
  end

  always_comb begin
    ram_rd_data = '0;
    for (int buffer = 0; buffer < BAND_BUFFERS; buffer++) begin
      ram_rd_data = ram_rd_data | (buf_rd_data[buffer] & {WORD_W{read_buf_q[buffer]}});
    end
  end

  // ===========================================================================
  // Stage 1: beat assembly
  // ===========================================================================
  typedef struct packed {
    logic              tuser;
    logic              tlast;
    logic              first;
    logic [LINE_W-1:0] line;
    logic [BEAT_W-1:0] data;
  } out_beat_t;

  logic                   s1_black_q;
  logic                   s1_tuser_q;
  logic                   s1_tlast_q;
  logic                   s1_first_q;
  logic      [LINE_W-1:0] s1_line_q;
  out_beat_t              s1_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= gen_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_issue) begin
      s1_black_q <= gen_black_q;
      s1_tuser_q <= (gen_line_q == '0) && (gen_beat_q == '0);
      s1_tlast_q <= gen_last;
      s1_first_q <= (gen_beat_q == '0);
      s1_line_q  <= gen_line_q;
    end
  end

  always_comb begin
    s1_beat.tuser = s1_tuser_q;
    s1_beat.tlast = s1_tlast_q;
    s1_beat.first = s1_first_q;
    s1_beat.line  = s1_line_q;
    s1_beat.data  = s1_black_q ? '0 : ram_rd_data;
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================
  logic      out_valid;
  // The credit check keeps room for every beat, so the push is never refused
  /* verilator lint_off UNUSEDSIGNAL */
  logic      out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      out_take;
  out_beat_t out_beat;

  bat_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s1_valid_q),
      .push_ready(out_push_ready),
      .push_data (s1_beat),
      .pop_valid (out_valid),
      .pop_ready (vid_tready),
      .pop_data  (out_beat),
      .count     (out_count)
  );

  // The queue entries are not reset, so the flags are held low without a
  // beat to keep them known after reset
  assign vid_tvalid = out_valid;
  assign vid_tdata  = out_beat.data;
  assign vid_tuser  = out_valid && out_beat.tuser;
  assign vid_tlast  = out_valid && out_beat.tlast;
  assign out_take   = out_valid && vid_tready;
  assign line_busy  = gen_active_q || s1_valid_q || (out_count != '0);

  // ===========================================================================
  // Events
  // ===========================================================================
  // Only a first beat of a line of the current frame is reported, because
  // the sequencer compares its line number with slices of that frame. A beat
  // taken in the frame start cycle still belongs to the old frame.
  logic abandon_second_q;
  logic line_current;

  assign line_current = !gen_old_q && !seq_rob_frame_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_seq_first_beat      <= 1'b0;
      rob_seq_first_beat_line <= '0;
      rob_regs_timing_error   <= 1'b0;
      rob_regs_underflow_line <= 1'b0;
      rob_regs_band_abandoned <= 1'b0;
      rob_regs_line_sent      <= 1'b0;
      rob_walk_abandon        <= 1'b0;
      rob_walk_abandon_band   <= '0;
      rob_walk_abandon_keep   <= 1'b0;
      abandon_second_q        <= 1'b0;
    end else begin
      rob_seq_first_beat      <= out_take && out_beat.first && line_current;
      rob_seq_first_beat_line <= out_beat.line;
      rob_regs_timing_error   <= timing_error;
      rob_regs_underflow_line <= pending_take && start_underflow;
      rob_regs_band_abandoned <= abandon_now || abandon_second_q;
      rob_regs_line_sent      <= out_take && out_beat.tlast;
      rob_walk_abandon        <= abandon_now;
      rob_walk_abandon_keep   <= abandon_now && start_keep;
      abandon_second_q        <= abandon_now;
      if (abandon_now) begin
        rob_walk_abandon_band <= abandon_band;
      end
    end
  end

endmodule
