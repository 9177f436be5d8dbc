// =============================================================================
// bat_tag_bank.sv: one tag bank with line state
// =============================================================================

module bat_tag_bank
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter  int PAIR_LANES    = 1,
    parameter  int SLOTS         = 2048,
    parameter  int JOB_DEPTH     = 8,
    parameter  int RESULT_DEPTH  = 8,
    parameter  int MISS_DEPTH    = 4,
    parameter  int RELEASE_DEPTH = 1 << $clog2(NUM_CHANNELS * PAIR_LANES + 1),
    localparam int LOCAL_W       = $clog2(SLOTS),
    localparam int REFS          = NUM_CHANNELS * PAIR_LANES
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        job_valid,
    output logic                                        job_ready,
    input  bat_tag_job_t                                job,
    output logic                                        result_valid,
    input  logic                                        result_ready,
    output logic             [   REFS-1:0][LOCAL_W-1:0] result_slot,
    output logic                                        miss_valid,
    input  logic                                        miss_ready,
    output bat_tile_t                                   miss_tile,
    output logic             [LOCAL_W-1:0]              miss_slot,
    output logic             [ MISS_W-1:0]              miss_seq,
    output logic                                        alloc,
    input  logic             [ MISS_W-1:0]              alloc_seq,
    input  logic                                        window_open,
    input  bat_tag_release_t                            release_lanes,
    output logic                                        release_ready,
    input  logic                                        fill_valid,
    input  logic             [LOCAL_W-1:0]              fill_slot,
    input  logic                                        fill_error,
    input  logic                                        clear_valid,
    output logic                                        idle
);

  localparam int WAYS = TAG_WAYS;
  localparam int WAY_W = $clog2(WAYS);
  localparam int SETS = SLOTS / WAYS;
  localparam int SET_W = $clog2(SETS);
  localparam int REFS_W = $clog2(LANE_REFS + 1);
  localparam int RESULT_W = REFS * LOCAL_W;
  localparam int TAG_ROW_W = WAYS * $bits(bat_tile_t);
  localparam int USE_ROW_W = WAYS * $bits(bat_tag_use_t);
  localparam int MISS_COUNT_W = $clog2(MISS_DEPTH + 1);

  if (SETS < 2 || SETS * WAYS != SLOTS || SET_W > TILE_W - 2) begin : g_bad_size
    $fatal(1, "bat_tag_bank: SLOTS must be whole sets of 16 to 4096 lines");
  end
  if (PAIR_LANES < 1 || PAIR_LANES > MAX_PAIR_LANES) begin : g_bad_lanes
    $fatal(1, "bat_tag_bank: PAIR_LANES must be 1 to %0d", MAX_PAIR_LANES);
  end

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [STAMP_W-1:0] stamp_t;

  // ===========================================================================
  // Line flags
  // ===========================================================================
  logic [SLOTS-1:0] line_valid_q;
  logic [SLOTS-1:0] line_pending_q;

  // ===========================================================================
  // State RAM clearing after reset
  // ===========================================================================
  logic init_active_q;
  logic [SET_W-1:0] init_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_set_q    <= '0;
    end else if (init_active_q) begin
      init_active_q <= (init_set_q != SET_W'(SETS - 1));
      init_set_q    <= init_set_q + SET_W'(1);
    end
  end

  // ===========================================================================
  // Job queue
  // ===========================================================================
  // A job has room for the lookups of every build, and the queue keeps only
  // those of this bank's pair lanes
  typedef struct packed {
    logic            valid;
    bat_tile_t       tile;
    logic [REFS-1:0] ref_mask;
  } job_lookup_t;

  typedef struct packed {
    logic [STAMP_W-1:0]     stamp;
    job_lookup_t [REFS-1:0] lookup;
  } job_entry_t;

  logic job_head_valid;
  logic job_head_pop;
  logic job_push_ready;
  job_entry_t job_push;
  job_entry_t job_head;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;

  always_comb begin
    job_push.stamp = job.stamp;
    for (int index = 0; index < REFS; index++) begin
      job_push.lookup[index].valid    = job.lookup[index].valid;
      job_push.lookup[index].tile     = job.lookup[index].tile;
      job_push.lookup[index].ref_mask = job.lookup[index].ref_mask[REFS-1:0];
    end
  end

  bat_fifo #(
      .WIDTH($bits(job_entry_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_valid),
      .push_ready(job_push_ready),
      .push_data (job_push),
      .pop_valid (job_head_valid),
      .pop_ready (job_head_pop),
      .pop_data  (job_head),
      .count     (job_count)
  );

  assign job_ready = job_push_ready && !init_active_q;

  // ===========================================================================
  // Stage 0: lookup issue
  // ===========================================================================
  logic [REFS-1:0] issued_q;
  logic [REFS-1:0] remaining;
  logic [REFS-1:0] pick;
  logic [REFS-1:0] later;
  logic issue;
  logic row_write;
  logic wait_q;
  logic result_credit;
  logic issue_last;
  bat_tag_lookup_t issue_lookup;
  logic [SET_W-1:0] issue_set;
  logic accept_s1;

  always_comb begin
    for (int index = 0; index < REFS; index++) begin
      remaining[index] = job_head.lookup[index].valid && !issued_q[index];
    end
    pick = remaining & ~(remaining - REFS'(1));
    later = remaining & ~pick;
    issue_lookup = '0;
    for (int index = 0; index < REFS; index++) begin
      if (pick[index]) begin
        issue_lookup.valid = 1'b1;
        issue_lookup.tile = job_head.lookup[index].tile;
        issue_lookup.ref_mask[REFS-1:0] = job_head.lookup[index].ref_mask;
      end
    end
  end

  // Tile x bits 1:0 follow from the class and tile y, so the set index takes
  // x from bit 2. Tile y enters bit-reversed, which puts the next tile row
  // half the sets away.
  function automatic logic [SET_W-1:0] set_of(bat_tile_t tile);
    logic [SET_W-1:0] row_spread;
    for (int bit_index = 0; bit_index < SET_W; bit_index++) begin
      row_spread[bit_index] = tile.ty[SET_W-1-bit_index];
    end
    return tile.tx[2+:SET_W] ^ row_spread;
  endfunction

  assign issue = job_head_valid && accept_s1 && !row_write && !wait_q && result_credit;
  assign issue_last = (later == '0);
  assign job_head_pop = issue && issue_last;
  assign issue_set    = set_of(issue_lookup.tile);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (issue) begin
      issued_q <= issue_last ? '0 : (issued_q | pick);
    end
  end

  // ===========================================================================
  // Stage 1: registers and tag read
  // ===========================================================================
  logic valid_s1;
  logic last_s1;
  stamp_t stamp_s1;
  bat_tag_lookup_t lookup_s1;
  logic [SET_W-1:0] set_s1;
  logic done_s1;
  logic alloc_s1;
  bat_tile_t [WAYS-1:0] tag_row_s1;
  logic [TAG_ROW_W-1:0] tag_ram_row;
  bat_tile_t [WAYS-1:0] tag_write_row;

  assign accept_s1 = !valid_s1 || done_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (accept_s1) begin
      valid_s1 <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      last_s1   <= issue_last;
      stamp_s1  <= job_head.stamp;
      lookup_s1 <= issue_lookup;
      set_s1    <= issue_set;
    end
  end

  // ===========================================================================
  // RAM reads
  // ===========================================================================
  // Every RAM read is chosen from registers, so the stage 1 decision stays
  // off the RAM pins. Stage 1 keeps no copy of what it read. A lookup that
  // waits has its set read again in every following cycle, and it decides
  // only on words read in the cycle before.
  logic fresh_q;
  logic [SET_W-1:0] read_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q  <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      wait_q  <= valid_s1 && !done_s1;
      fresh_q <= issue || wait_q;
    end
  end

  assign read_set = wait_q ? set_s1 : issue_set;

  // ===========================================================================
  // Tag RAM and row buffer
  // ===========================================================================
  // The tag RAM has one port. An allocation's row goes to the buffer and is
  // written in the next cycle, which takes the port from a read.
  logic row_valid_q;
  logic row_written_q;
  logic [SET_W-1:0] row_set_q;
  bat_tile_t [WAYS-1:0] row_tags_q;
  logic row_unwritten;

  assign row_unwritten = row_valid_q && !row_written_q;
  assign row_write     = row_unwritten;

  // Only the cycle after a read is used, so the wrapper needs no hold register
  bat_ram_1rw #(
      .DEPTH    (SETS),
      .WIDTH    (TAG_ROW_W),
      .READ_HOLD(1'b0)
  ) u_tag_ram (
      .clk    (clk),
      .en     (job_head_valid || wait_q || row_write),
      .wr_en  (row_write),
      .addr   (row_write ? row_set_q : read_set),
      .wr_data(row_tags_q),
      .rd_data(tag_ram_row)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q   <= 1'b0;
      row_written_q <= 1'b1;
    end else if (alloc_s1) begin
      row_valid_q   <= 1'b1;
      row_written_q <= 1'b0;
    end else if (row_write) begin
      row_written_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_s1) begin
      row_set_q  <= set_s1;
      row_tags_q <= tag_write_row;
    end
  end

  // The buffer holds the newest row of its set
  assign tag_row_s1 = (row_valid_q && row_set_q == set_s1) ? row_tags_q : tag_ram_row;

  // ===========================================================================
  // Use RAM and release counts
  // ===========================================================================
  // A write in the read cycle to the set read is forwarded, so no read
  // relies on what a RAM returns for a word written in the same clock.
  logic use_write;
  logic use_forward_q;
  logic view_forward_q;
  bat_tag_use_t [WAYS-1:0] use_ram_row;
  bat_tag_use_t [WAYS-1:0] use_forward_row_q;
  bat_tag_use_t [WAYS-1:0] use_row_s1;
  bat_tag_use_t [WAYS-1:0] use_write_row;
  count_t [WAYS-1:0] view_ram_row;
  count_t [WAYS-1:0] view_forward_row_q;
  count_t [WAYS-1:0] view_row_s1;
  logic release_write;
  logic [SET_W-1:0] release_write_set;
  count_t [WAYS-1:0] release_write_row;

  bat_ram_1r1w #(
      .DEPTH    (SETS),
      .WIDTH    (USE_ROW_W),
      .READ_HOLD(1'b0)
  ) u_use_ram (
      .clk    (clk),
      .wr_en  (use_write || init_active_q),
      .wr_addr(init_active_q ? init_set_q : set_s1),
      .wr_mask(1'b1),
      .wr_data(init_active_q ? '0 : use_write_row),
      .rd_en  (job_head_valid || wait_q),
      .rd_addr(read_set),
      .rd_data(use_ram_row)
  );

  bat_tag_release #(
      .PAIR_LANES   (PAIR_LANES),
      .SLOTS        (SLOTS),
      .RELEASE_DEPTH(RELEASE_DEPTH)
  ) u_release (
      .clk          (clk),
      .rst_n        (rst_n),
      .release_lanes(release_lanes),
      .release_ready(release_ready),
      .init_valid   (init_active_q),
      .init_set     (init_set_q),
      .view_read    (job_head_valid || wait_q),
      .view_set     (read_set),
      .view_row     (view_ram_row),
      .write_valid  (release_write),
      .write_set    (release_write_set),
      .write_row    (release_write_row)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_forward_q  <= 1'b0;
      view_forward_q <= 1'b0;
    end else begin
      use_forward_q  <= use_write && (set_s1 == read_set);
      view_forward_q <= release_write && (release_write_set == read_set);
    end
  end

  always_ff @(posedge clk) begin
    if (use_write) begin
      use_forward_row_q <= use_write_row;
    end
  end

  always_ff @(posedge clk) begin
    if (release_write) begin
      view_forward_row_q <= release_write_row;
    end
  end

  assign use_row_s1  = use_forward_q ? use_forward_row_q : use_ram_row;
  assign view_row_s1 = view_forward_q ? view_forward_row_q : view_ram_row;

  // ===========================================================================
  // Stage 1: hit, victim and wait
  // ===========================================================================
  logic [WAYS-1:0] set_valid;
  logic [WAYS-1:0] set_pending;
  logic [WAYS-1:0][WAYS-1:0] older_s1;
  stamp_t [WAYS-1:0] age_s1;
  logic [WAYS-1:0] aged_valid;
  logic [WAYS-1:0] invalid_free;
  logic [WAYS-1:0] oldest_free;
  count_t [WAYS-1:0] set_count;
  logic [WAYS-1:0] hit_vector;
  logic [WAYS-1:0] free_vector;
  logic [WAYS-1:0] victim_pool;
  logic [WAY_W-1:0] rotate_q;
  logic [WAY_W-1:0] hit_way;
  logic [WAY_W-1:0] victim_way;
  logic victim_found;
  logic hit;
  logic [REFS_W-1:0] refs;
  logic count_room;
  logic miss_room;
  logic [WAY_W-1:0] way_s1;
  logic [LOCAL_W-1:0] local_slot_s1;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      set_valid[way]   = line_valid_q[{set_s1, WAY_W'(way)}];
      set_pending[way] = line_pending_q[{set_s1, WAY_W'(way)}];
      set_count[way]   = use_row_s1[way].acquire - view_row_s1[way];
      hit_vector[way]  = set_valid[way] && (tag_row_s1[way] == lookup_s1.tile);
      free_vector[way] = (use_row_s1[way].acquire == view_row_s1[way]) && !set_pending[way];
      age_s1[way]      = stamp_s1 - use_row_s1[way].stamp;
    end
    invalid_free = free_vector & ~set_valid;
    for (int way = 0; way < WAYS; way++) begin
      for (int other = 0; other < WAYS; other++) begin
        older_s1[way][other] = age_s1[way] > age_s1[other];
      end
    end
  end

  // Oldest last use among the free valid ways
  always_comb begin
    aged_valid = free_vector & set_valid;
    for (int way = 0; way < WAYS; way++) begin
      oldest_free[way] = aged_valid[way];
      for (int other = 0; other < WAYS; other++) begin
        if (aged_valid[other] && older_s1[other][way]) begin
          oldest_free[way] = 1'b0;
        end
      end
    end
    victim_pool = (invalid_free != '0) ? invalid_free : oldest_free;
  end

  // Victim search starts at the way after the last allocation
  always_comb begin
    victim_found = 1'b0;
    victim_way   = '0;
    for (int step = WAYS - 1; step >= 0; step--) begin
      logic [WAY_W-1:0] way;
      way = rotate_q + WAY_W'(step);
      if (victim_pool[way]) begin
        victim_found = 1'b1;
        victim_way   = way;
      end
    end
  end

  always_comb begin
    hit_way = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (hit_vector[way]) begin
        hit_way = WAY_W'(way);
      end
    end
  end

  assign hit = (hit_vector != '0);
  assign refs = REFS_W'($countones(lookup_s1.ref_mask[REFS-1:0]));
  // A miss takes a free way, so only a hit can find its count full
  assign count_room = !hit || (({1'b0, set_count[hit_way]} + (COUNT_W + 1)'(refs))
      <= (COUNT_W + 1)'(COUNT_MAX));

  logic miss_staged_q;
  logic [MISS_COUNT_W-1:0] miss_count;

  // The miss waiting for its number takes a queue place ahead of its push
  assign miss_room = (miss_count + MISS_COUNT_W'(miss_staged_q) < MISS_COUNT_W'(MISS_DEPTH))
      && window_open;

  always_comb begin
    if (!lookup_s1.valid) begin
      done_s1 = valid_s1 && fresh_q;
    end else if (hit) begin
      done_s1 = valid_s1 && fresh_q && count_room;
    end else begin
      done_s1 = valid_s1 && fresh_q && miss_room && victim_found;
    end
  end

  assign alloc_s1 = done_s1 && lookup_s1.valid && !hit;
  assign way_s1 = hit ? hit_way : victim_way;
  assign local_slot_s1 = {set_s1, way_s1};

  // The row in stage 1 is current, so the whole row is written back
  always_comb begin
    tag_write_row = tag_row_s1;
    tag_write_row[victim_way] = lookup_s1.tile;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_q <= '0;
    end else if (alloc_s1) begin
      rotate_q <= victim_way + WAY_W'(1);
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  logic [REFS-1:0][LOCAL_W-1:0] partial_q;
  logic [REFS-1:0][LOCAL_W-1:0] result_next;

  localparam int RESULT_COUNT_W = $clog2(RESULT_DEPTH + 1);

  logic [RESULT_COUNT_W-1:0] result_count;

  // Room is kept at issue, and the bound checker reads push_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic result_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // A lookup that ends its job issues only with a result place kept for it,
  // counting the one in stage 1, so stage 1 never waits for room
  assign result_credit = !issue_last
      || (({1'b0, result_count} + (RESULT_COUNT_W + 1)'(valid_s1 && last_s1))
      < (RESULT_COUNT_W + 1)'(RESULT_DEPTH));

  always_comb begin
    result_next = partial_q;
    for (int index = 0; index < REFS; index++) begin
      if (lookup_s1.valid && lookup_s1.ref_mask[index]) begin
        result_next[index] = local_slot_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done_s1) begin
      partial_q <= result_next;
    end
  end

  bat_fifo #(
      .WIDTH(RESULT_W),
      .DEPTH(RESULT_DEPTH)
  ) u_result_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(done_s1 && last_s1),
      .push_ready(result_push_ready),
      .push_data (result_next),
      .pop_valid (result_valid),
      .pop_ready (result_ready),
      .pop_data  (result_slot),
      .count     (result_count)
  );

  // ===========================================================================
  // Misses
  // ===========================================================================
  // An allocation is registered and pushed in the next cycle with the number
  // the frontier gives it, so the decision reaches no other bank.
  typedef struct packed {
    bat_tile_t          tile;
    logic [LOCAL_W-1:0] slot;
    logic [MISS_W-1:0]  miss_seq;
  } miss_entry_t;

  bat_tile_t miss_tile_q;
  logic [LOCAL_W-1:0] miss_slot_q;
  miss_entry_t miss_push;
  miss_entry_t miss_head;
  logic miss_fifo_valid;

  // Room is kept by miss_room, so the push never waits
  /* verilator lint_off UNUSEDSIGNAL */
  logic miss_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_staged_q <= 1'b0;
    end else begin
      miss_staged_q <= alloc_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_s1) begin
      miss_tile_q <= lookup_s1.tile;
      miss_slot_q <= local_slot_s1;
    end
  end

  assign miss_push.tile     = miss_tile_q;
  assign miss_push.slot     = miss_slot_q;
  assign miss_push.miss_seq = alloc_seq;
  assign alloc              = miss_staged_q;

  bat_fifo #(
      .WIDTH($bits(miss_entry_t)),
      .DEPTH(MISS_DEPTH)
  ) u_miss_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(miss_staged_q),
      .push_ready(miss_push_ready),
      .push_data (miss_push),
      .pop_valid (miss_fifo_valid),
      .pop_ready (miss_ready),
      .pop_data  (miss_head),
      .count     (miss_count)
  );

  assign miss_valid = miss_fifo_valid;
  assign miss_tile  = miss_head.tile;
  assign miss_slot  = miss_head.slot;
  assign miss_seq   = miss_head.miss_seq;

  // ===========================================================================
  // Line state update
  // ===========================================================================
  logic lookup_take;
  logic fill_invalidate;

  assign lookup_take = done_s1 && lookup_s1.valid;
  assign use_write = lookup_take;
  assign fill_invalidate = fill_valid && fill_error;

  always_comb begin
    use_write_row = use_row_s1;
    use_write_row[way_s1].acquire = use_row_s1[way_s1].acquire + COUNT_W'(refs);
    use_write_row[way_s1].stamp = stamp_s1;
  end

  // Releases still on their way hold no frame start, as they change no tag
  // or valid flag
  assign idle = !init_active_q && (job_count == '0) && !valid_s1 && !miss_staged_q
      && (miss_count == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
    end else begin
      if (clear_valid) begin
        line_valid_q <= '0;
      end
      if (fill_invalidate) begin
        line_valid_q[fill_slot] <= 1'b0;
      end
      if (alloc_s1) begin
        line_valid_q[local_slot_s1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_pending_q <= '0;
    end else begin
      if (fill_valid) begin
        line_pending_q[fill_slot] <= 1'b0;
      end
      if (alloc_s1) begin
        line_pending_q[local_slot_s1] <= 1'b1;
      end
    end
  end

endmodule
