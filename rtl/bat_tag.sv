// =============================================================================
// bat_tag.sv: fetch-ahead tag unit
// =============================================================================

module bat_tag
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter int CACHE_LINES = 8192,
    parameter int REQ_DEPTH   = 1024
) (
    input  logic           clk,
    input  logic           rst_n,
    input  bat_eye_buf_t   regs_tag_buf,
    input  logic           regs_tag_buf_changed,
    input  logic           walk_tag_valid,
    output logic           tag_walk_ready,
    input  bat_pair_t      walk_tag_pair,
    output logic           tag_axi_miss_valid,
    input  logic           axi_tag_miss_ready,
    output bat_miss_t      tag_axi_miss,
    input  logic           axi_tag_fill_done_valid,
    input  bat_fill_done_t axi_tag_fill_done,
    output logic           tag_filter_req_valid,
    input  logic           filter_tag_req_ready,
    output bat_request_t   tag_filter_req,
    output logic           tag_regs_step_stall,
    output logic           tag_regs_tag_stall
);

  localparam int SLOTS = CACHE_LINES / TAG_BANKS;
  localparam int LOCAL_W = $clog2(SLOTS);
  localparam int WINDOW = (CACHE_LINES < 1024) ? CACHE_LINES : 1024;
  localparam int WINDOW_W = $clog2(WINDOW);
  localparam int PENDING_DEPTH = 16;
  localparam int ALLOC_W = $clog2(TAG_BANKS + 1);

  if (SLOTS * TAG_BANKS != CACHE_LINES || (1 << LOCAL_W) != SLOTS) begin : g_bad_lines
    $fatal(1, "bat_tag: CACHE_LINES must be a power of two");
  end

  // Held request, waiting for its successor to close its runs
  typedef struct packed {
    bat_tag_head_t             head;
    logic [NUM_LANES-1:0]      lane_use;
    bat_tile_t [NUM_LANES-1:0] lane_tile;
    logic [NUM_LANES-1:0]      new_run;
    logic [TAG_BANKS-1:0]      job_mask;
  } held_t;

  // ===========================================================================
  // Buffer descriptor
  // ===========================================================================
  bat_eye_buf_t buf_q;
  logic change_pending_q;
  logic drained;
  logic frame_hold;
  logic frame_accept;
  logic map_busy;
  logic miss_busy;
  logic [TAG_BANKS-1:0] bank_idle;
  logic map_pair_ready;
  logic clear_valid;

  // A frame-start pair waits until every lookup and address of the old frame
  // has left the banks, so the descriptor and the valid flags change between
  // the two frames in every bank.
  assign drained = !map_busy && !miss_busy && (bank_idle == '1);
  assign frame_hold = walk_tag_pair.frame_start && !drained;
  assign tag_walk_ready = map_pair_ready && !frame_hold;
  assign frame_accept = walk_tag_valid && tag_walk_ready && walk_tag_pair.frame_start;
  assign clear_valid = frame_accept && (change_pending_q || regs_tag_buf_changed);

  // The change pulse comes with the new descriptor and waits for the next
  // frame-start pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_pending_q <= 1'b0;
    end else if (regs_tag_buf_changed || frame_accept) begin
      change_pending_q <= !frame_accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_q <= '0;
    end else if (frame_accept) begin
      buf_q <= regs_tag_buf;
    end
  end

  // ===========================================================================
  // Footprint mapper
  // ===========================================================================
  logic mapped_valid;
  logic mapped_ready;
  bat_tag_mapped_t mapped;

  bat_tag_map u_map (
      .clk         (clk),
      .rst_n       (rst_n),
      .buf_width   (buf_q.valid ? buf_q.width : '0),
      .buf_height  (buf_q.valid ? buf_q.height : '0),
      .pair_valid  (walk_tag_valid && !frame_hold),
      .pair_ready  (map_pair_ready),
      .pair        (walk_tag_pair),
      .mapped_valid(mapped_valid),
      .mapped_ready(mapped_ready),
      .mapped      (mapped),
      .step_stall  (tag_regs_step_stall),
      .busy        (map_busy)
  );

  assign tag_regs_tag_stall = walk_tag_valid && !tag_walk_ready;

  // ===========================================================================
  // Lane runs
  // ===========================================================================
  logic held_valid_q;
  held_t held_q;
  logic [NUM_LANES-1:0] run_open;
  logic [NUM_LANES-1:0] run_same;
  logic [NUM_LANES-1:0] new_run;
  logic [TAG_BANKS-1:0] job_mask;
  bat_tag_job_t [TAG_BANKS-1:0] jobs;
  logic [TAG_BANKS-1:0] job_ready;
  logic jobs_ready;
  logic pending_ready;
  logic push_held;
  logic accept_mapped;
  bat_tag_pending_t pending_push;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      run_open[lane] = held_valid_q && !held_q.head.last_of_band && held_q.lane_use[lane]
          && !mapped.head.frame_start;
      run_same[lane] = run_open[lane] && mapped.lane_use[lane]
          && (mapped.lane_tile[lane] == held_q.lane_tile[lane]);
      new_run[lane] = mapped.lane_use[lane] && !run_same[lane];
    end
  end

  // Band sequence for line stamps. It runs on across frames and counts the
  // marker of an abandoned band like any band end.
  logic [STAMP_W-1:0] band_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_seq_q <= '0;
    end else if (accept_mapped && mapped.head.last_of_band) begin
      band_seq_q <= band_seq_q + STAMP_W'(1);
    end
  end

  // One lookup per distinct tile of the bank's new runs
  always_comb begin
    for (int bank = 0; bank < TAG_BANKS; bank++) begin
      logic new_red;
      logic new_green;
      logic new_blue;
      logic [CHAN_PAIRS-1:0] equal;

      new_red = new_run[bank];
      new_green = new_run[TAG_BANKS+bank];
      new_blue = new_run[2*TAG_BANKS+bank];
      equal = mapped.chan_equal[bank];

      jobs[bank] = '0;
      jobs[bank].stamp = band_seq_q;
      jobs[bank].lookup[0].valid = new_red;
      jobs[bank].lookup[0].tile = mapped.lane_tile[bank];
      jobs[bank].lookup[0].ref_mask = LANE_REFS'({
        new_blue && equal[1], new_green && equal[0], new_red
      });
      jobs[bank].lookup[1].valid = new_green && !(new_red && equal[0]);
      jobs[bank].lookup[1].tile = mapped.lane_tile[TAG_BANKS+bank];
      jobs[bank].lookup[1].ref_mask = LANE_REFS'({
        new_blue && equal[2] && !(new_red && equal[1]), 2'b10
      });
      jobs[bank].lookup[2].valid = new_blue && !(new_red && equal[1]) && !(new_green && equal[2]);
      jobs[bank].lookup[2].tile = mapped.lane_tile[2*TAG_BANKS+bank];
      jobs[bank].lookup[2].ref_mask = LANE_REFS'(3'b100);
      job_mask[bank] = new_red || new_green || new_blue;
    end
  end

  // Every bank must have room, which keeps the tile compares off the ready path
  assign jobs_ready = (job_ready == '1);
  assign push_held = held_valid_q && pending_ready
      && (held_q.head.last_of_band || (mapped_valid && jobs_ready));
  assign accept_mapped = mapped_valid && jobs_ready && (!held_valid_q || push_held);
  assign mapped_ready = accept_mapped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else if (accept_mapped || push_held) begin
      held_valid_q <= accept_mapped;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_mapped) begin
      held_q.head <= mapped.head;
      held_q.lane_use <= mapped.lane_use;
      held_q.lane_tile <= mapped.lane_tile;
      held_q.new_run <= new_run;
      held_q.job_mask <= job_mask;
    end
  end

  assign pending_push.head = held_q.head;
  assign pending_push.lane_use = held_q.lane_use;
  assign pending_push.new_run = held_q.new_run;
  assign pending_push.release_lane = held_q.lane_use & ~(run_same &{NUM_LANES{mapped_valid}});
  assign pending_push.job_mask = held_q.job_mask;

  // ===========================================================================
  // Tag banks
  // ===========================================================================
  logic [TAG_BANKS-1:0] result_valid;
  logic [TAG_BANKS-1:0] result_ready;
  bat_tag_result_t [TAG_BANKS-1:0] results;
  logic [TAG_BANKS-1:0] bank_miss_valid;
  logic [TAG_BANKS-1:0] bank_miss_ready;
  bat_tag_bank_miss_t [TAG_BANKS-1:0] bank_miss;
  logic [TAG_BANKS-1:0] alloc;
  logic [TAG_BANKS-1:0][MISS_W-1:0] alloc_seq;
  logic [ALLOC_W-1:0] alloc_count;
  logic window_open;
  logic [MISS_W-1:0] newest;
  logic [MISS_W-1:0] frontier;
  bat_tag_release_t [TAG_BANKS-1:0] release_lanes;
  logic fill_valid_q;
  bat_fill_done_t fill_q;

  // Misses are numbered in bank order within a cycle. The candidate numbers
  // are added ahead, so an allocation only selects one.
  logic [TAG_BANKS-1:0][MISS_W-1:0] newest_ahead;

  always_comb begin
    for (int rank = 0; rank < TAG_BANKS; rank++) begin
      newest_ahead[rank] = newest + MISS_W'(rank + 1);
    end
  end

  always_comb begin
    logic [ALLOC_W-1:0] earlier;
    earlier = '0;
    for (int bank = 0; bank < TAG_BANKS; bank++) begin
      alloc_seq[bank] = newest_ahead[earlier[1:0]];
      earlier = earlier + ALLOC_W'(alloc[bank]);
    end
    alloc_count = earlier;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= axi_tag_fill_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (axi_tag_fill_done_valid) begin
      fill_q <= axi_tag_fill_done;
    end
  end

  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_bank
    bat_tag_bank #(
        .BANK (bank),
        .SLOTS(SLOTS)
    ) u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .job_valid    (accept_mapped && job_mask[bank]),
        .job_ready    (job_ready[bank]),
        .job          (jobs[bank]),
        .result_valid (result_valid[bank]),
        .result_ready (result_ready[bank]),
        .result       (results[bank]),
        .miss_valid   (bank_miss_valid[bank]),
        .miss_ready   (bank_miss_ready[bank]),
        .miss         (bank_miss[bank]),
        .alloc        (alloc[bank]),
        .alloc_seq    (alloc_seq[bank]),
        .window_open  (window_open),
        .release_lanes(release_lanes[bank]),
        .fill_valid   (fill_valid_q && (fill_q.slot[LOCAL_W+:2] == 2'(bank))),
        .fill_slot    (fill_q.slot[LOCAL_W-1:0]),
        .fill_error   (fill_q.error),
        .clear_valid  (clear_valid),
        .idle         (bank_idle[bank])
    );
  end

  bat_tag_frontier #(
      .WINDOW(WINDOW)
  ) u_frontier (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_count(alloc_count),
      .fill_valid (fill_valid_q),
      .fill_index (fill_q.miss_seq[WINDOW_W-1:0]),
      .newest     (newest),
      .frontier   (frontier),
      .window_open(window_open)
  );

  // ===========================================================================
  // Miss addresses
  // ===========================================================================
  bat_tag_miss u_miss (
      .clk       (clk),
      .rst_n     (rst_n),
      .bank_valid(bank_miss_valid),
      .bank_ready(bank_miss_ready),
      .bank_miss (bank_miss),
      .buf_base  (buf_q.base),
      .buf_pitch (buf_q.pitch),
      .buf_format(buf_q.format),
      .miss_valid(tag_axi_miss_valid),
      .miss_ready(axi_tag_miss_ready),
      .miss      (tag_axi_miss),
      .busy      (miss_busy)
  );

  // ===========================================================================
  // Request assembly
  // ===========================================================================
  logic pending_valid;
  bat_tag_pending_t pending_head;
  logic assemble;
  logic queue_ready;
  bat_request_t request_push;
  logic [NUM_LANES-1:0][SLOT_W-1:0] lane_slot_q;
  logic [NUM_LANES-1:0][SLOT_W-1:0] lane_slot;
  logic [$clog2(PENDING_DEPTH+1)-1:0] pending_count;

  bat_fifo #(
      .WIDTH($bits(bat_tag_pending_t)),
      .DEPTH(PENDING_DEPTH)
  ) u_pending_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_held),
      .push_ready(pending_ready),
      .push_data (pending_push),
      .pop_valid (pending_valid),
      .pop_ready (assemble),
      .pop_data  (pending_head),
      .count     (pending_count)
  );

  assign assemble = pending_valid && queue_ready && ((result_valid | ~pending_head.job_mask) == '1);
  assign result_ready = assemble ? pending_head.job_mask : '0;

  always_comb begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      for (int bank = 0; bank < TAG_BANKS; bank++) begin
        int lane;
        lane = chan * TAG_BANKS + bank;
        lane_slot[lane] = pending_head.new_run[lane] ? results[bank].slot[chan] : lane_slot_q[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (assemble && pending_head.new_run[lane]) begin
        lane_slot_q[lane] <= lane_slot[lane];
      end
    end
  end

  always_comb begin
    request_push.epoch = pending_head.head.epoch;
    request_push.last_of_band = pending_head.head.last_of_band;
    request_push.empty = pending_head.head.empty;
    request_push.pix_valid = pending_head.head.pix_valid;
    request_push.band = pending_head.head.band;
    request_push.line = pending_head.head.line;
    request_push.xpair = pending_head.head.xpair;
    request_push.miss_seq = newest;
    request_push.release_lane = pending_head.release_lane;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      request_push.lane[lane].valid = pending_head.lane_use[lane];
      request_push.lane[lane].slot  = lane_slot[lane];
    end
    request_push.samp = pending_head.head.samp;
  end

  // ===========================================================================
  // Request queue
  // ===========================================================================
  logic queue_empty;

  bat_tag_queue #(
      .REQ_DEPTH(REQ_DEPTH)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (assemble),
      .push_ready   (queue_ready),
      .push_request (request_push),
      .frontier     (frontier),
      .req_valid    (tag_filter_req_valid),
      .req_ready    (filter_tag_req_ready),
      .request      (tag_filter_req),
      .release_lanes(release_lanes),
      .empty        (queue_empty)
  );

  // ===========================================================================
  // Idle, read by the bound checker
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  logic unit_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unit_idle = drained && !held_valid_q && (pending_count == '0) && queue_empty
      && !fill_valid_q;

endmodule
