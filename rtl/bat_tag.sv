// =============================================================================
// bat_tag.sv: fetch-ahead tag unit
// =============================================================================

module bat_tag
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter  int CACHE_LINES = 8192,
    parameter  int REQ_DEPTH   = 1024,
    parameter  int PIX_PER_CLK = 2,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  bat_eye_buf_t                    regs_tag_buf,
    input  logic                            regs_tag_buf_changed,
    input  logic                            walk_tag_valid,
    output logic                            tag_walk_ready,
    input  bat_pair_t      [PAIR_LANES-1:0] walk_tag_pair,
    output logic                            tag_axi_miss_valid,
    input  logic                            axi_tag_miss_ready,
    output bat_miss_t                       tag_axi_miss,
    input  logic                            axi_tag_fill_done_valid,
    input  bat_fill_done_t                  axi_tag_fill_done,
    output logic                            tag_filter_req_valid,
    input  logic                            filter_tag_req_ready,
    output bat_request_t   [PAIR_LANES-1:0] tag_filter_req,
    output logic                            tag_regs_step_stall,
    output logic                            tag_regs_tag_stall
);

  localparam int SLOTS = CACHE_LINES / TAG_BANKS;
  localparam int LOCAL_W = $clog2(SLOTS);
  localparam int WINDOW = (CACHE_LINES < 1024) ? CACHE_LINES : 1024;
  localparam int WINDOW_W = $clog2(WINDOW);
  localparam int PENDING_DEPTH = 16;
  localparam int LANE_PIXELS = lane_pixels(PIX_PER_CLK);
  localparam int REFS = NUM_CHANNELS * PAIR_LANES;

  if (SLOTS * TAG_BANKS != CACHE_LINES || (1 << LOCAL_W) != SLOTS) begin : g_bad_lines
    $fatal(1, "bat_tag: CACHE_LINES must be a power of two");
  end

  if (PIX_PER_CLK != 1 && PIX_PER_CLK != 2 && PIX_PER_CLK != 4) begin : g_bad_pix
    $fatal(1, "bat_tag: PIX_PER_CLK must be 1, 2 or 4");
  end

  typedef bat_samp_t [LANE_PIXELS-1:0][NUM_CHANNELS-1:0] lane_samp_t;
  typedef logic [PAIR_LANES-1:0][NUM_LANES-1:0] group_lanes_t;

  // Held request, waiting for its successor to close its runs
  typedef struct packed {
    bat_tag_flags_t [PAIR_LANES-1:0] flags;
    group_lanes_t                    lane_use;
    group_lanes_t                    new_run;
    logic [TAG_BANKS-1:0]            job_mask;
  } held_t;

  // Request waiting for its bank results
  typedef struct packed {
    bat_tag_flags_t [PAIR_LANES-1:0] flags;
    group_lanes_t                    lane_use;
    group_lanes_t                    new_run;
    group_lanes_t                    release_lane;
    logic [TAG_BANKS-1:0]            job_mask;
  } pending_t;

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
  assign frame_hold = walk_tag_pair[0].frame_start && !drained;
  assign tag_walk_ready = map_pair_ready && !frame_hold;
  assign frame_accept = walk_tag_valid && tag_walk_ready && walk_tag_pair[0].frame_start;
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
  bat_tag_flags_t [PAIR_LANES-1:0] mapped_flags;
  lane_samp_t [PAIR_LANES-1:0] mapped_samp;
  group_lanes_t mapped_lane_use;
  bat_tile_t [PAIR_LANES-1:0][NUM_LANES-1:0] mapped_lane_tile;
  group_lanes_t mapped_lane_same;
  logic [TAG_BANKS-1:0][REFS-1:0][REFS-1:0] mapped_ref_equal;

  bat_tag_map #(
      .PIX_PER_CLK(PIX_PER_CLK)
  ) u_map (
      .clk             (clk),
      .rst_n           (rst_n),
      .buf_width       (buf_q.valid ? buf_q.width : '0),
      .buf_height      (buf_q.valid ? buf_q.height : '0),
      .pair_valid      (walk_tag_valid && !frame_hold),
      .pair_ready      (map_pair_ready),
      .pair            (walk_tag_pair),
      .mapped_valid    (mapped_valid),
      .mapped_ready    (mapped_ready),
      .mapped_flags    (mapped_flags),
      .mapped_samp     (mapped_samp),
      .mapped_lane_use (mapped_lane_use),
      .mapped_lane_tile(mapped_lane_tile),
      .mapped_lane_same(mapped_lane_same),
      .mapped_ref_equal(mapped_ref_equal),
      .step_stall      (tag_regs_step_stall),
      .busy            (map_busy)
  );

  assign tag_regs_tag_stall = walk_tag_valid && !tag_walk_ready;

  // ===========================================================================
  // Lane runs
  // ===========================================================================
  logic held_valid_q;
  held_t held_q;
  group_lanes_t run_open;
  group_lanes_t run_same;
  group_lanes_t new_run;
  logic [TAG_BANKS-1:0] job_mask;
  bat_tag_job_t [TAG_BANKS-1:0] jobs;
  logic [TAG_BANKS-1:0] job_ready;
  logic jobs_ready;
  logic pending_ready;
  logic samp_ready;
  logic push_held;
  logic accept_mapped;
  pending_t pending_push;

  always_comb begin
    for (int pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        run_open[pair_lane][lane] = held_valid_q && !held_q.flags[pair_lane].last_of_band
            && held_q.lane_use[pair_lane][lane] && !mapped_flags[pair_lane].frame_start;
        run_same[pair_lane][lane] = run_open[pair_lane][lane]
            && mapped_lane_use[pair_lane][lane] && mapped_lane_same[pair_lane][lane];
        new_run[pair_lane][lane] = mapped_lane_use[pair_lane][lane] && !run_same[pair_lane][lane];
      end
    end
  end

  // Band sequence for line stamps. It runs on across frames and counts the
  // marker of an abandoned band like any band end.
  logic [STAMP_W-1:0] band_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_seq_q <= '0;
    end else if (accept_mapped && mapped_flags[0].last_of_band) begin
      band_seq_q <= band_seq_q + STAMP_W'(1);
    end
  end

  // One lookup per distinct tile of the bank's new runs. A reference goes to
  // the first reference of the job with its tile, and that one looks it up.
  always_comb begin
    for (int bank = 0; bank < TAG_BANKS; bank++) begin
      logic [REFS-1:0] new_ref;
      logic [REFS-1:0][REFS-1:0] owner;

      for (int ref_index = 0; ref_index < REFS; ref_index++) begin
        new_ref[ref_index] = new_run[ref_index/NUM_CHANNELS]
            [(ref_index%NUM_CHANNELS)*TAG_BANKS+bank];
      end

      owner = '0;
      for (int ref_index = 0; ref_index < REFS; ref_index++) begin
        logic claimed;
        claimed = 1'b0;
        for (int first = 0; first <= ref_index; first++) begin
          logic same;
          same = (first == ref_index) || mapped_ref_equal[bank][first][ref_index];
          owner[ref_index][first] = new_ref[ref_index] && new_ref[first] && same && !claimed;
          claimed = claimed || (new_ref[first] && same);
        end
      end

      jobs[bank] = '0;
      jobs[bank].stamp = band_seq_q;
      for (int first = 0; first < REFS; first++) begin
        jobs[bank].lookup[first].valid = owner[first][first];
        jobs[bank].lookup[first].tile = mapped_lane_tile[first/NUM_CHANNELS]
            [(first%NUM_CHANNELS)*TAG_BANKS+bank];
        for (int ref_index = first; ref_index < REFS; ref_index++) begin
          jobs[bank].lookup[first].ref_mask[ref_index] = owner[ref_index][first];
        end
      end
      job_mask[bank] = (new_ref != '0);
    end
  end

  // Every bank must have room, which keeps the tile compares off the ready path
  assign jobs_ready = (job_ready == '1);
  // The samples go to the request queue as the request is taken, so it
  // needs room there too
  assign push_held = held_valid_q && pending_ready
      && (held_q.flags[0].last_of_band || (mapped_valid && jobs_ready && samp_ready));
  assign accept_mapped = mapped_valid && jobs_ready && samp_ready && (!held_valid_q || push_held);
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
      held_q.flags <= mapped_flags;
      held_q.lane_use <= mapped_lane_use;
      held_q.new_run <= new_run;
      held_q.job_mask <= job_mask;
    end
  end

  assign pending_push.flags = held_q.flags;
  assign pending_push.lane_use = held_q.lane_use;
  assign pending_push.new_run = held_q.new_run;
  assign pending_push.release_lane = held_q.lane_use & ~(run_same &{$bits(
      group_lanes_t
  ) {mapped_valid}});
  assign pending_push.job_mask = held_q.job_mask;

  // ===========================================================================
  // Tag banks
  // ===========================================================================
  logic [TAG_BANKS-1:0] result_valid;
  logic [TAG_BANKS-1:0] result_ready;
  logic [TAG_BANKS-1:0][REFS-1:0][LOCAL_W-1:0] result_slot;
  logic [TAG_BANKS-1:0] bank_miss_valid;
  logic [TAG_BANKS-1:0] bank_miss_ready;
  bat_tag_bank_miss_t [TAG_BANKS-1:0] bank_miss;
  bat_tile_t [TAG_BANKS-1:0] bank_miss_tile;
  logic [TAG_BANKS-1:0][LOCAL_W-1:0] bank_miss_slot;
  logic [TAG_BANKS-1:0][MISS_W-1:0] bank_miss_seq;
  logic [TAG_BANKS-1:0] alloc;
  logic [TAG_BANKS-1:0][MISS_W-1:0] alloc_seq;
  logic window_open;
  logic [MISS_W-1:0] newest;
  logic [MISS_W-1:0] frontier;
  bat_tag_release_t [TAG_BANKS-1:0] release_lanes;
  logic [TAG_BANKS-1:0] release_ready;
  logic fill_valid_q;
  bat_fill_done_t fill_q;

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
        .SLOTS     (SLOTS),
        .PAIR_LANES(PAIR_LANES)
    ) u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .job_valid    (accept_mapped && job_mask[bank]),
        .job_ready    (job_ready[bank]),
        .job          (jobs[bank]),
        .result_valid (result_valid[bank]),
        .result_ready (result_ready[bank]),
        .result_slot  (result_slot[bank]),
        .miss_valid   (bank_miss_valid[bank]),
        .miss_ready   (bank_miss_ready[bank]),
        .miss_tile    (bank_miss_tile[bank]),
        .miss_slot    (bank_miss_slot[bank]),
        .miss_seq     (bank_miss_seq[bank]),
        .alloc        (alloc[bank]),
        .alloc_seq    (alloc_seq[bank]),
        .window_open  (window_open),
        .release_lanes(release_lanes[bank]),
        .release_ready(release_ready[bank]),
        .fill_valid   (fill_valid_q && (fill_q.slot[LOCAL_W+:2] == 2'(bank))),
        .fill_slot    (fill_q.slot[LOCAL_W-1:0]),
        .fill_error   (fill_q.error),
        .clear_valid  (clear_valid),
        .idle         (bank_idle[bank])
    );

    // Banks number their lines locally, and the bank goes on top here
    assign bank_miss[bank].tile     = bank_miss_tile[bank];
    assign bank_miss[bank].slot     = SLOT_W'({2'(bank), bank_miss_slot[bank]});
    assign bank_miss[bank].miss_seq = bank_miss_seq[bank];
  end

  bat_tag_frontier #(
      .WINDOW(WINDOW)
  ) u_frontier (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (alloc),
      .alloc_seq  (alloc_seq),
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
  pending_t pending_head;
  logic assemble;
  logic queue_ready;
  bat_request_t [PAIR_LANES-1:0] request_push;
  logic [PAIR_LANES-1:0][NUM_LANES-1:0][LOCAL_W-1:0] lane_slot_q;
  logic [PAIR_LANES-1:0][NUM_LANES-1:0][LOCAL_W-1:0] lane_slot;
  logic [$clog2(PENDING_DEPTH+1)-1:0] pending_count;

  bat_fifo #(
      .WIDTH($bits(pending_t)),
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
    for (int pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        for (int bank = 0; bank < TAG_BANKS; bank++) begin
          int lane;
          lane = chan * TAG_BANKS + bank;
          lane_slot[pair_lane][lane] = pending_head.new_run[pair_lane][lane] ?
              result_slot[bank][pair_lane*NUM_CHANNELS+chan]
              : lane_slot_q[pair_lane][lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (assemble && pending_head.new_run[pair_lane][lane]) begin
          lane_slot_q[pair_lane][lane] <= lane_slot[pair_lane][lane];
        end
      end
    end
  end

  always_comb begin
    for (int pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin
      request_push[pair_lane].epoch = pending_head.flags[pair_lane].epoch;
      request_push[pair_lane].last_of_band = pending_head.flags[pair_lane].last_of_band;
      request_push[pair_lane].empty = pending_head.flags[pair_lane].empty;
      request_push[pair_lane].pix_valid = pending_head.flags[pair_lane].pix_valid;
      request_push[pair_lane].band = pending_head.flags[pair_lane].band;
      request_push[pair_lane].line = pending_head.flags[pair_lane].line;
      request_push[pair_lane].xpair = pending_head.flags[pair_lane].xpair;
      request_push[pair_lane].miss_seq = newest;
      request_push[pair_lane].release_lane = pending_head.release_lane[pair_lane];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        request_push[pair_lane].lane[lane].valid = pending_head.lane_use[pair_lane][lane];
        request_push[pair_lane].lane[lane].slot  = SLOT_W'(lane_slot[pair_lane][lane]);
      end
      request_push[pair_lane].samp = '0;
    end
  end

  // ===========================================================================
  // Request queue
  // ===========================================================================
  logic queue_empty;

  bat_tag_queue #(
      .REQ_DEPTH  (REQ_DEPTH),
      .PIX_PER_CLK(PIX_PER_CLK),
      .SLOTS      (SLOTS)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .samp_valid   (accept_mapped),
      .samp_ready   (samp_ready),
      .samp         (mapped_samp),
      .push_valid   (assemble),
      .push_ready   (queue_ready),
      .push_request (request_push),
      .frontier     (frontier),
      .release_ready(release_ready),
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
