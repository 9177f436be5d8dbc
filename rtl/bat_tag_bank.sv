// =============================================================================
// bat_tag_bank.sv: one tag bank with line state
// =============================================================================

module bat_tag_bank
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter  int BANK         = 0,
    parameter  int PAIR_LANES   = 1,
    parameter  int SLOTS        = 2048,
    parameter  int JOB_DEPTH    = 8,
    parameter  int RESULT_DEPTH = 8,
    parameter  int MISS_DEPTH   = 4,
    localparam int LOCAL_W      = $clog2(SLOTS)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             job_valid,
    output logic                             job_ready,
    input  bat_tag_job_t                     job,
    output logic                             result_valid,
    input  logic                             result_ready,
    output bat_tag_result_t                  result,
    output logic                             miss_valid,
    input  logic                             miss_ready,
    output bat_tag_bank_miss_t               miss,
    output logic                             alloc,
    input  logic               [ MISS_W-1:0] alloc_seq,
    input  logic                             window_open,
    input  bat_tag_release_t                 release_lanes,
    input  logic                             fill_valid,
    input  logic               [LOCAL_W-1:0] fill_slot,
    input  logic                             fill_error,
    input  logic                             clear_valid,
    output logic                             idle
);

  localparam int WAYS = TAG_WAYS;
  localparam int WAY_W = $clog2(WAYS);
  localparam int SETS = SLOTS / WAYS;
  localparam int SET_W = $clog2(SETS);
  localparam int REFS = NUM_CHANNELS * PAIR_LANES;
  localparam int REFS_W = $clog2(LANE_REFS + 1);
  localparam int JOB_W = $bits(bat_tag_job_t);
  localparam int RESULT_W = $bits(bat_tag_result_t);
  localparam int MISS_REC_W = $bits(bat_tag_bank_miss_t);
  localparam int TAG_ROW_W = WAYS * $bits(bat_tile_t);

  if (SETS < 2 || SETS * WAYS != SLOTS || SET_W > TILE_W - 2) begin : g_bad_size
    $fatal(1, "bat_tag_bank: SLOTS must be whole sets of 16 to 4096 lines");
  end
  if (PAIR_LANES < 1 || PAIR_LANES > MAX_PAIR_LANES) begin : g_bad_lanes
    $fatal(1, "bat_tag_bank: PAIR_LANES must be 1 to %0d", MAX_PAIR_LANES);
  end

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [STAMP_W-1:0] stamp_t;

  // ===========================================================================
  // Line state
  // ===========================================================================
  logic [SLOTS-1:0] line_valid_q;
  logic [SLOTS-1:0] line_pending_q;
  stamp_t [SLOTS-1:0] line_stamp_q;
  count_t [SLOTS-1:0] line_count_q;

  // ===========================================================================
  // Job queue
  // ===========================================================================
  logic job_head_valid;
  logic job_head_pop;
  bat_tag_job_t job_head;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;

  bat_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_valid),
      .push_ready(job_ready),
      .push_data (job),
      .pop_valid (job_head_valid),
      .pop_ready (job_head_pop),
      .pop_data  (job_head),
      .count     (job_count)
  );

  // ===========================================================================
  // Stage 0: lookup issue
  // ===========================================================================
  logic [JOB_LOOKUPS-1:0] issued_q;
  logic [JOB_LOOKUPS-1:0] remaining;
  logic [JOB_LOOKUPS-1:0] pick;
  logic [JOB_LOOKUPS-1:0] later;
  logic issue;
  logic row_flush;
  logic issue_last;
  bat_tag_lookup_t issue_lookup;
  logic [SET_W-1:0] issue_set;
  logic accept_s1;

  always_comb begin
    for (int index = 0; index < JOB_LOOKUPS; index++) begin
      remaining[index] = job_head.lookup[index].valid && !issued_q[index];
    end
    pick = remaining & ~(remaining - JOB_LOOKUPS'(1));
    later = remaining & ~pick;
    issue_lookup = '0;
    for (int index = 0; index < JOB_LOOKUPS; index++) begin
      if (pick[index]) begin
        issue_lookup = job_head.lookup[index];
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

  assign issue        = job_head_valid && accept_s1 && !row_flush;
  assign issue_last   = (later == '0);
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
  // Tag RAM and row buffer
  // ===========================================================================
  // The tag RAM has one port. An allocation writes its whole set row into the
  // row buffer, which always holds the newest row of its set and is forwarded
  // to stage 1. The buffer is written to the RAM in a cycle without a lookup
  // read, and a lookup issue waits for one cycle only when an allocation to
  // another set finds the buffer not yet written.
  logic row_valid_q;
  logic row_written_q;
  logic [SET_W-1:0] row_set_q;
  bat_tile_t [WAYS-1:0] row_tags_q;
  logic row_write;
  logic ram_fresh_q;
  bat_tile_t [WAYS-1:0] ram_hold_q;
  bat_tile_t [WAYS-1:0] ram_row_s1;

  assign row_write = row_valid_q && !row_written_q && !issue;
  assign row_flush = alloc && row_valid_q && !row_written_q && (row_set_q != set_s1);

  bat_ram_1rw #(
      .DEPTH(SETS),
      .WIDTH(TAG_ROW_W)
  ) u_tag_ram (
      .clk    (clk),
      .en     (issue || row_write),
      .wr_en  (row_write),
      .addr   (row_write ? row_set_q : issue_set),
      .wr_data(row_tags_q),
      .rd_data(tag_ram_row)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q   <= 1'b0;
      row_written_q <= 1'b1;
    end else if (alloc) begin
      row_valid_q   <= 1'b1;
      row_written_q <= 1'b0;
    end else if (row_write) begin
      row_written_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      row_set_q  <= set_s1;
      row_tags_q <= tag_write_row;
    end
  end

  // The RAM output is good in the cycle after the read only, so a lookup
  // waiting in stage 1 keeps its own copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_fresh_q <= 1'b0;
    end else begin
      ram_fresh_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_fresh_q) begin
      ram_hold_q <= tag_ram_row;
    end
  end

  always_comb begin
    ram_row_s1 = ram_fresh_q ? tag_ram_row : ram_hold_q;
    tag_row_s1 = (row_valid_q && row_set_q == set_s1) ? row_tags_q : ram_row_s1;
  end

  // ===========================================================================
  // Stage 1: hit, victim and wait
  // ===========================================================================
  logic [WAYS-1:0] set_valid_s1;
  logic [WAYS-1:0] set_pending_s1;
  count_t [WAYS-1:0] set_count_s1;
  logic [WAYS-1:0][WAYS-1:0] older_s1;
  logic [WAYS-1:0] aged_valid;
  logic [WAYS-1:0] invalid_free;
  logic [WAYS-1:0] oldest_free;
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
  logic result_room;
  logic miss_room;
  logic [WAY_W-1:0] way_s1;
  logic [LOCAL_W-1:0] local_slot_s1;
  logic [SLOT_W-1:0] slot_s1;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      hit_vector[way]  = set_valid_s1[way] && (tag_row_s1[way] == lookup_s1.tile);
      free_vector[way] = (set_count_s1[way] == '0) && !set_pending_s1[way];
    end
    invalid_free = free_vector & ~set_valid_s1;
  end

  // Oldest last use among the free valid ways, from the age order of stage 0
  always_comb begin
    aged_valid = free_vector & set_valid_s1;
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
  assign count_room = !hit || (({1'b0, set_count_s1[hit_way]} + (COUNT_W + 1)'(refs))
      <= (COUNT_W + 1)'(COUNT_MAX));

  logic result_push_ready;
  logic miss_push_ready;

  assign result_room = !last_s1 || result_push_ready;
  assign miss_room   = miss_push_ready && window_open;

  always_comb begin
    if (!lookup_s1.valid) begin
      done_s1 = valid_s1 && result_room;
    end else if (hit) begin
      done_s1 = valid_s1 && result_room && count_room;
    end else begin
      done_s1 = valid_s1 && result_room && miss_room && victim_found;
    end
  end

  assign alloc = done_s1 && lookup_s1.valid && !hit;
  assign way_s1 = hit ? hit_way : victim_way;
  assign local_slot_s1 = {set_s1, way_s1};
  assign slot_s1 = SLOT_W'(BANK * SLOTS) + SLOT_W'(local_slot_s1);

  // The row in stage 1 is current, so the whole row is written back
  always_comb begin
    tag_write_row = tag_row_s1;
    tag_write_row[victim_way] = lookup_s1.tile;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_q <= '0;
    end else if (alloc) begin
      rotate_q <= victim_way + WAY_W'(1);
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  bat_tag_result_t partial_q;
  bat_tag_result_t result_next;

  // The result queue is sized for flow and its occupancy has no use here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RESULT_DEPTH+1)-1:0] result_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    result_next = partial_q;
    for (int index = 0; index < REFS; index++) begin
      if (lookup_s1.valid && lookup_s1.ref_mask[index]) begin
        result_next.slot[index] = slot_s1;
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
      .pop_data  (result),
      .count     (result_count)
  );

  // ===========================================================================
  // Misses
  // ===========================================================================
  bat_tag_bank_miss_t miss_push;
  logic miss_fifo_valid;
  logic [$clog2(MISS_DEPTH+1)-1:0] miss_count;

  assign miss_push.tile = lookup_s1.tile;
  assign miss_push.slot = slot_s1;
  assign miss_push.miss_seq = alloc_seq;

  bat_fifo #(
      .WIDTH(MISS_REC_W),
      .DEPTH(MISS_DEPTH)
  ) u_miss_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(alloc),
      .push_ready(miss_push_ready),
      .push_data (miss_push),
      .pop_valid (miss_fifo_valid),
      .pop_ready (miss_ready),
      .pop_data  (miss),
      .count     (miss_count)
  );

  assign miss_valid = miss_fifo_valid;

  // ===========================================================================
  // Line state update
  // ===========================================================================
  // Releases are registered before they reach the counts, which takes the
  // request queue's pop logic off the count update. A line then becomes free
  // one cycle later, never earlier.
  logic [REFS-1:0] release_valid_q;
  logic [REFS-1:0][SLOT_W-1:0] release_slot_q;
  bat_tag_release_t release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= '0;
    end else begin
      release_valid_q <= release_lanes.valid[REFS-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < REFS; index++) begin
      if (release_lanes.valid[index]) begin
        release_slot_q[index] <= release_lanes.slot[index];
      end
    end
  end

  always_comb begin
    release_q = '0;
    release_q.valid[REFS-1:0] = release_valid_q;
    release_q.slot[REFS-1:0] = release_slot_q;
  end

  assign idle = (job_count == '0) && !valid_s1 && (miss_count == '0) && (release_valid_q == '0);

  // ===========================================================================
  // Update stage: take register
  // ===========================================================================
  // A lookup's references and stamp reach the line flops one cycle after
  // stage 1, together with the releases of that cycle. The set view of the
  // next lookup already counts them, so the delay is not seen at stage 1.
  logic lookup_take;
  logic allocate;
  logic fill_invalidate;
  logic take_valid_s2;
  logic [LOCAL_W-1:0] take_slot_s2;
  logic [REFS_W-1:0] take_refs_s2;
  stamp_t take_stamp_s2;

  assign lookup_take = done_s1 && lookup_s1.valid;
  assign allocate = alloc;
  assign fill_invalidate = fill_valid && fill_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_s2 <= 1'b0;
    end else begin
      take_valid_s2 <= lookup_take;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_take) begin
      take_slot_s2  <= local_slot_s1;
      take_refs_s2  <= refs;
      take_stamp_s2 <= stamp_s1;
    end
  end

  // ===========================================================================
  // Update stage: counts
  // ===========================================================================
  // Every line adds its own merged change, the take's references less the
  // releases that name it, so no count is read through a port. Slots are
  // decoded in two halves and each line ANDs one bit of each.
  localparam int LOW_W = LOCAL_W / 2;
  localparam int HIGH_W = LOCAL_W - LOW_W;

  typedef struct packed {
    logic [(1 << HIGH_W)-1:0] high;
    logic [(1 << LOW_W)-1:0]  low;
  } line_decode_t;

  function automatic line_decode_t decode_line(logic enable, logic [LOCAL_W-1:0] line);
    line_decode_t decoded;
    decoded = '0;
    decoded.high[line[LOCAL_W-1:LOW_W]] = enable;
    decoded.low[line[LOW_W-1:0]] = 1'b1;
    return decoded;
  endfunction

  line_decode_t take_decode_s2;
  line_decode_t [REFS-1:0] release_decode;

  always_comb begin
    take_decode_s2 = decode_line(take_valid_s2, take_slot_s2);
    for (int index = 0; index < REFS; index++) begin
      release_decode[index] =
          decode_line(release_q.valid[index], release_q.slot[index][LOCAL_W-1:0]);
    end
  end

  logic [SLOTS-1:0] line_take;
  logic [SLOTS-1:0][REFS_W-1:0] line_drops;
  count_t [SLOTS-1:0] count_next;
  logic [SLOTS-1:0] count_write;

  // Per-line decode, built as generate blocks because the synthesis frontend
  // limits the number of procedural loop iterations
  for (genvar line = 0; line < SLOTS; line++) begin : g_line
    localparam int HIGH = line >> LOW_W;
    localparam int LOW = line % (1 << LOW_W);

    logic [REFS-1:0] drop_here;

    for (genvar index = 0; index < REFS; index++) begin : g_release
      assign drop_here[index] = release_decode[index].high[HIGH] && release_decode[index].low[LOW];
    end

    assign line_take[line]  = take_decode_s2.high[HIGH] && take_decode_s2.low[LOW];
    assign line_drops[line] = REFS_W'($countones(drop_here));
  end

  always_comb begin
    for (int line = 0; line < SLOTS; line++) begin
      count_write[line] = line_take[line] || (line_drops[line] != '0);
      count_next[line] = line_count_q[line] + (line_take[line] ? COUNT_W'(take_refs_s2) : '0)
          - COUNT_W'(line_drops[line]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < SLOTS; line++) begin
        line_count_q[line] <= '0;
      end
    end else begin
      for (int line = 0; line < SLOTS; line++) begin
        if (count_write[line]) begin
          line_count_q[line] <= count_next[line];
        end
      end
    end
  end

  // ===========================================================================
  // Update stage: stamps, valid and pending
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < SLOTS; line++) begin
        line_stamp_q[line] <= '0;
      end
    end else if (take_valid_s2) begin
      line_stamp_q[take_slot_s2] <= take_stamp_s2;
    end
  end

  // Valid and pending are written by the allocation itself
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
      if (allocate) begin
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
      if (allocate) begin
        line_pending_q[local_slot_s1] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Stage 0: set view
  // ===========================================================================
  // The issued set's valid, pending and count flags are read at issue with
  // every change of the issue cycle applied, including the take in flight to
  // the flops and the decision of stage 1 in that cycle. While the lookup
  // waits, its copy follows the releases, fills and clears of its set.
  function automatic logic [REFS_W-1:0] drops_on(logic [LOCAL_W-1:0] line);
    logic [REFS_W-1:0] drops;
    drops = '0;
    for (int index = 0; index < REFS; index++) begin
      drops = drops + REFS_W'(release_q.valid[index] && release_q.slot[index][LOCAL_W-1:0] == line);
    end
    return drops;
  endfunction

  logic same_set;
  logic [WAYS-1:0] taken_now;
  logic [WAYS-1:0] allocated_now;
  logic [WAYS-1:0] read_valid;
  logic [WAYS-1:0] read_pending;
  count_t [WAYS-1:0] read_count;
  count_t [WAYS-1:0] read_taken_count;
  logic [WAYS-1:0] held_valid;
  logic [WAYS-1:0] held_pending;
  count_t [WAYS-1:0] held_count;
  logic [WAYS-1:0] view_valid;
  logic [WAYS-1:0] view_pending;
  count_t [WAYS-1:0] view_count;

  assign same_set = (set_s1 == issue_set);

  // Issued set, read through the flops
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      logic [LOCAL_W-1:0] line;
      line = {issue_set, WAY_W'(way)};
      read_valid[way] = line_valid_q[line] && !clear_valid
          && !(fill_invalidate && fill_slot == line);
      read_pending[way] = line_pending_q[line] && !(fill_valid && fill_slot == line);
      read_count[way] = line_count_q[line] - COUNT_W'(drops_on(line));
      if (take_valid_s2 && take_slot_s2 == line) begin
        read_count[way] = read_count[way] + COUNT_W'(take_refs_s2);
      end
      read_taken_count[way] = read_count[way] + COUNT_W'(refs);
    end
  end

  // Waiting set, from its own copy
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      logic [LOCAL_W-1:0] line;
      line = {set_s1, WAY_W'(way)};
      held_valid[way] = set_valid_s1[way] && !clear_valid
          && !(fill_invalidate && fill_slot == line);
      held_pending[way] = set_pending_s1[way] && !(fill_valid && fill_slot == line);
      held_count[way] = set_count_s1[way] - COUNT_W'(drops_on(line));
    end
  end

  // Stage 1 decision of this cycle, applied last
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      taken_now[way] = lookup_take && same_set && (way_s1 == WAY_W'(way));
      allocated_now[way] = allocate && same_set && (way_s1 == WAY_W'(way));
      if (issue) begin
        view_valid[way]   = read_valid[way] || allocated_now[way];
        view_pending[way] = read_pending[way] || allocated_now[way];
        view_count[way]   = taken_now[way] ? read_taken_count[way] : read_count[way];
      end else begin
        view_valid[way]   = held_valid[way];
        view_pending[way] = held_pending[way];
        view_count[way]   = held_count[way];
      end
    end
  end

  always_ff @(posedge clk) begin
    set_valid_s1   <= view_valid;
    set_pending_s1 <= view_pending;
    set_count_s1   <= view_count;
  end

  // ===========================================================================
  // Stage 0: age order of the issued set
  // ===========================================================================
  // The order is taken at issue to keep the stamp read and compare off the
  // victim choice. Only a lookup in stage 1 writes stamps, so the stamp it
  // writes in the issue cycle is forwarded, and the order then holds while
  // the issued lookup waits.
  stamp_t [WAYS-1:0] issue_age;
  stamp_t taken_age;
  logic [WAYS-1:0] older_than_taken;
  logic [WAYS-1:0] younger_than_taken;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      logic [LOCAL_W-1:0] line;
      stamp_t last_use;
      line = {issue_set, WAY_W'(way)};
      last_use = line_stamp_q[line];
      if (take_valid_s2 && take_slot_s2 == line) begin
        last_use = take_stamp_s2;
      end
      issue_age[way] = job_head.stamp - last_use;
    end
    taken_age = job_head.stamp - stamp_s1;
    for (int way = 0; way < WAYS; way++) begin
      older_than_taken[way]   = issue_age[way] > taken_age;
      younger_than_taken[way] = taken_age > issue_age[way];
    end
  end

  // A way taken in the issue cycle compares with its new stamp, which is
  // selected last because the take is known late
  always_ff @(posedge clk) begin
    if (issue) begin
      for (int way = 0; way < WAYS; way++) begin
        for (int other = 0; other < WAYS; other++) begin
          if (way == other) begin
            older_s1[way][other] <= 1'b0;
          end else if (taken_now[way]) begin
            older_s1[way][other] <= younger_than_taken[other];
          end else if (taken_now[other]) begin
            older_s1[way][other] <= older_than_taken[way];
          end else begin
            older_s1[way][other] <= issue_age[way] > issue_age[other];
          end
        end
      end
    end
  end

endmodule
