// =============================================================================
// bat_tag_bank_chk.sv: tag bank line state checks
// =============================================================================

module bat_tag_bank_chk
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter  int SLOTS      = 2048,
    parameter  int PAIR_LANES = 1,
    localparam int LOCAL_W    = $clog2(SLOTS),
    localparam int WAY_W      = $clog2(TAG_WAYS),
    localparam int SET_W      = LOCAL_W - WAY_W,
    localparam int STEP_W     = $clog2(LANE_REFS + 1)
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        job_valid,
    input logic                                                        job_ready,
    input bat_tag_job_t                                                job,
    input logic                                                        result_valid,
    input logic                                                        result_ready,
    input logic             [NUM_CHANNELS*PAIR_LANES-1:0][LOCAL_W-1:0] result_slot,
    input logic                                                        miss_valid,
    input logic                                                        miss_ready,
    input bat_tile_t                                                   miss_tile,
    input logic             [                LOCAL_W-1:0]              miss_slot,
    input logic             [                 MISS_W-1:0]              miss_seq,
    input logic                                                        valid_s1,
    input logic             [               TAG_WAYS-1:0]              hit_vector,
    input logic                                                        hit,
    input logic                                                        alloc,
    input logic                                                        lookup_take,
    input logic             [                  WAY_W-1:0]              victim_way,
    input logic                                                        victim_found,
    input logic                                                        count_room,
    input logic                                                        miss_room,
    input logic             [                LOCAL_W-1:0]              local_slot_s1,
    input logic             [                  SET_W-1:0]              set_s1,
    input logic             [                        2:0]              refs,
    input bat_tag_release_t                                            release_lanes,
    input logic                                                        release_ready,
    input logic                                                        fill_valid,
    input logic             [                LOCAL_W-1:0]              fill_slot,
    input logic             [                  SLOTS-1:0]              line_valid_q,
    input logic             [                  SLOTS-1:0]              line_pending_q,
    input logic             [                STAMP_W-1:0]              stamp_s1,
    input bat_tag_lookup_t                                             lookup_s1,
    input bat_tile_t        [               TAG_WAYS-1:0]              tag_row_s1,
    input bat_tag_use_t     [               TAG_WAYS-1:0]              use_row_s1,
    input logic             [               TAG_WAYS-1:0][COUNT_W-1:0] view_row_s1,
    input logic             [               TAG_WAYS-1:0]              free_vector,
    input logic                                                        init_active_q,
    input logic                                                        idle,
    input logic                                                        issue,
    input logic                                                        job_head_valid,
    input logic                                                        row_write,
    input logic                                                        row_unwritten,
    input logic                                                        wait_q,
    input logic                                                        tag_ram_en,
    input logic                                                        tag_ram_wr_en,
    input logic             [                  SET_W-1:0]              tag_ram_addr,
    input logic                                                        use_ram_rd_en,
    input logic             [                  SET_W-1:0]              use_ram_rd_addr,
    input logic                                                        view_read,
    input logic             [                  SET_W-1:0]              view_set,
    input logic                                                        fresh_q,
    input logic                                                        last_s1,
    input logic                                                        result_credit,
    input logic                                                        result_push_ready,
    input logic                                                        miss_staged_q,
    input bat_tile_t                                                   miss_tile_q,
    input logic             [                LOCAL_W-1:0]              miss_slot_q,
    input logic                                                        miss_push_ready,
    input logic                                                        done_s1,
    input logic             [                  SET_W-1:0]              row_set_q,
    input logic                                                        release_push_valid,
    input logic                                                        release_push_ready,
    input logic                                                        release_head_valid,
    input logic                                                        release_head_pop,
    input logic                                                        release_apply_valid,
    input logic             [                  SET_W-1:0]              release_apply_set,
    input logic             [               TAG_WAYS-1:0][ STEP_W-1:0] release_apply_step,
    input logic             [               TAG_WAYS-1:0][COUNT_W-1:0] release_apply_row
);

  localparam int SETS = SLOTS / TAG_WAYS;
  localparam int HELD_W = COUNT_W + 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [HELD_W-1:0] held_t;

  // Properties read the ports directly, as the simulator does not always
  // refresh a checker's own nets before it samples them
  function automatic logic [LOCAL_W-1:0] line_of(logic [SET_W-1:0] set, int way);
    return {set, WAY_W'(way)};
  endfunction

  function automatic logic [2:0] drops_on(bat_tag_release_t lanes, logic [LOCAL_W-1:0] slot);
    logic [2:0] drops;
    drops = '0;
    for (int index = 0; index < LANE_REFS; index++) begin
      if (lanes.valid[index] && lanes.slot[index][LOCAL_W-1:0] == slot) begin
        drops = drops + 3'd1;
      end
    end
    return drops;
  endfunction

  // ===========================================================================
  // Reference model of the line state
  // ===========================================================================
  // Held counts drop when a release reaches the bank, which is the count the
  // specification protects. Acquire counts and stamps are what the use RAM
  // must hold, and applied counts what the release RAM must hold.
  held_t shadow_held_q[SLOTS];
  int shadow_acquire_q[SLOTS];
  int shadow_arrived_q[SLOTS];
  int shadow_applied_q[SLOTS];
  logic [STAMP_W-1:0] shadow_stamp_q[SLOTS];
  logic [SLOTS-1:0] shadow_used_q;
  bat_tile_t shadow_tile_q[SLOTS];
  int held_total_q;
  logic refs_none;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < SLOTS; line++) begin
        shadow_held_q[line] <= '0;
        shadow_acquire_q[line] <= 0;
        shadow_arrived_q[line] <= 0;
        shadow_applied_q[line] <= 0;
      end
      shadow_used_q <= '0;
      held_total_q  <= 0;
    end else begin
      // Writes to one line carry the same value
      for (int index = 0; index < LANE_REFS; index++) begin
        if (release_lanes.valid[index]) begin
          logic [LOCAL_W-1:0] slot;
          slot = release_lanes.slot[index][LOCAL_W-1:0];
          shadow_held_q[slot] <= shadow_held_q[slot] - HELD_W'(drops_on(
              release_lanes, slot
          )) + ((lookup_take && local_slot_s1 == slot) ? HELD_W'(refs) : '0);
          shadow_arrived_q[slot] <= shadow_arrived_q[slot] + int'(drops_on(release_lanes, slot));
        end
      end
      if (lookup_take) begin
        shadow_held_q[local_slot_s1] <= shadow_held_q[local_slot_s1] + HELD_W'(refs)
            - HELD_W'(drops_on(
            release_lanes, local_slot_s1
        ));
        shadow_acquire_q[local_slot_s1] <= shadow_acquire_q[local_slot_s1] + int'(refs);
        shadow_stamp_q[local_slot_s1] <= stamp_s1;
        shadow_used_q[local_slot_s1] <= 1'b1;
      end
      if (release_apply_valid) begin
        for (int way = 0; way < TAG_WAYS; way++) begin
          shadow_applied_q[line_of(release_apply_set, way)] <=
              shadow_applied_q[line_of(release_apply_set, way)] + int'(release_apply_step[way]);
        end
      end
      held_total_q <= held_total_q + (lookup_take ? int'(refs) : 0) - $countones(
          release_lanes.valid
      );
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      shadow_tile_q[local_slot_s1] <= lookup_s1.tile;
    end
  end

  // Read by the tag unit checker and the cover points
  logic fill_slot_held  /* verilator public_flat_rd */;

  assign refs_none = (held_total_q == 0);
  assign fill_slot_held = (shadow_held_q[fill_slot] != '0);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_job_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_ready);

  // The job queue keeps the lookups and references of the bank's pair lanes
  // only, so a job must have none beyond them
  logic job_lanes_ok  /* verilator public_flat_rd */;

  always_comb begin
    job_lanes_ok = 1'b1;
    for (int index = 0; index < LANE_REFS; index++) begin
      if (index >= NUM_CHANNELS * PAIR_LANES && job.lookup[index].valid) begin
        job_lanes_ok = 1'b0;
      end
      for (int ref_index = NUM_CHANNELS * PAIR_LANES; ref_index < LANE_REFS; ref_index++) begin
        if (job.lookup[index].ref_mask[ref_index]) begin
          job_lanes_ok = 1'b0;
        end
      end
    end
  end

  a_job_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_lanes_ok);

  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && !result_ready |=> result_valid && $stable(
      result_slot
  ));

  a_miss_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    miss_valid && !miss_ready |=> miss_valid && $stable(
      {miss_tile, miss_slot, miss_seq}
  ));

  // ===========================================================================
  // State RAM clearing
  // ===========================================================================
  int init_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_cycles_q <= 0;
    end else if (init_active_q) begin
      init_cycles_q <= init_cycles_q + 1;
    end
  end

  a_init_length :
  assert property (@(posedge clk) disable iff (!rst_n) init_active_q |-> init_cycles_q < SETS);

  a_init_ends :
  assert property (@(posedge clk) disable iff (!rst_n) !init_active_q |-> init_cycles_q == SETS);

  a_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_active_q |-> !job_ready && !valid_s1 && release_lanes.valid == '0 && !idle);

  // ===========================================================================
  // Lookups
  // ===========================================================================
  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && fresh_q |-> $onehot0(
      hit_vector
  ));

  a_alloc_is_miss :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> lookup_take && !hit);

  a_take_refs :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_take |-> refs != '0);

  // A line with references or a fill in flight is never replaced
  // Properties name only flags formed here, so the simulator samples no
  // line array
  logic alloc_free_ok  /* verilator public_flat_rd */;
  logic take_fits_ok  /* verilator public_flat_rd */;

  assign alloc_free_ok = (shadow_held_q[line_of(
      set_s1, int'(victim_way)
  )] == '0) && !line_pending_q[line_of(
      set_s1, int'(victim_way)
  )];
  assign take_fits_ok = (shadow_held_q[local_slot_s1] + HELD_W'(refs)) <= HELD_W'(COUNT_MAX);

  a_alloc_free_line :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> alloc_free_ok);

  a_alloc_at_victim :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> local_slot_s1 == line_of(
      set_s1, int'(victim_way)
  ));

  a_take_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_take |-> take_fits_ok);

  // Stage 1 sees exact acquire counts and stamps and the release counts
  // applied so far. Those lag the releases received but never lead them, and
  // the difference of the counts never wraps.
  logic use_row_ok  /* verilator public_flat_rd */;
  logic view_row_ok  /* verilator public_flat_rd */;
  logic view_order_ok  /* verilator public_flat_rd */;
  logic free_ok  /* verilator public_flat_rd */;

  always_comb begin
    use_row_ok = 1'b1;
    view_row_ok = 1'b1;
    view_order_ok = 1'b1;
    free_ok = 1'b1;
    for (int way = 0; way < TAG_WAYS; way++) begin
      logic [LOCAL_W-1:0] line;
      line = line_of(set_s1, way);
      if (use_row_s1[way].acquire != COUNT_W'(shadow_acquire_q[line])
          || (shadow_used_q[line] && use_row_s1[way].stamp != shadow_stamp_q[line])) begin
        use_row_ok = 1'b0;
      end
      if (view_row_s1[way] != COUNT_W'(shadow_applied_q[line])) begin
        view_row_ok = 1'b0;
      end
      if (shadow_applied_q[line] > shadow_arrived_q[line]
          || shadow_acquire_q[line] - shadow_applied_q[line] > COUNT_MAX) begin
        view_order_ok = 1'b0;
      end
      if (free_vector[way] && (shadow_applied_q[line] != shadow_arrived_q[line]
          || shadow_held_q[line] != '0 || line_pending_q[line])) begin
        free_ok = 1'b0;
      end
    end
  end

  a_use_row_exact :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && fresh_q |-> use_row_ok);

  a_view_row_exact :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && fresh_q |-> view_row_ok);

  a_view_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 |-> view_order_ok);

  a_free_nothing_queued :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && fresh_q |-> free_ok);

  // Progress: stage 1 waits only for a reason of its own, never for a count
  // that it has already been told about
  logic hit_fits  /* verilator public_flat_rd */;
  logic miss_fits  /* verilator public_flat_rd */;

  always_comb begin
    hit_fits  = 1'b0;
    miss_fits = 1'b0;
    for (int way = 0; way < TAG_WAYS; way++) begin
      logic [LOCAL_W-1:0] line;
      line = line_of(set_s1, way);
      if (hit_vector[way]
          && shadow_acquire_q[line] - shadow_applied_q[line] + int'(refs) <= COUNT_MAX) begin
        hit_fits = 1'b1;
      end
      if (shadow_acquire_q[line] == shadow_applied_q[line] && !line_pending_q[line]) begin
        miss_fits = 1'b1;
      end
    end
  end

  a_no_needless_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s1 && fresh_q && lookup_s1.valid && (hit ? hit_fits : (miss_fits && miss_room))
      |-> done_s1);

  // A lookup decides only on words read in the cycle before, and one that
  // waits has its set read again from the next cycle on
  a_stale_no_done :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && !fresh_q |-> !done_s1);

  a_wait_rereads :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && !done_s1 |=> wait_q);

  a_reread_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q |=> fresh_q);

  // A re-read reads all three RAMs at the set of the waiting lookup, and the
  // words of a fresh stage 1 come from a read of its set in the cycle before
  a_reread_addressed :
  assert property (@(posedge clk) disable iff (!rst_n)
    wait_q |-> tag_ram_en && !tag_ram_wr_en && tag_ram_addr == set_s1 && use_ram_rd_en
      && use_ram_rd_addr == set_s1 && view_read && view_set == set_s1);

  a_fresh_read :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && fresh_q |-> $past(
      tag_ram_en && !tag_ram_wr_en && use_ram_rd_en && view_read
  ) && $past(
      tag_ram_addr
  ) == set_s1 && $past(
      use_ram_rd_addr
  ) == set_s1 && $past(
      view_set
  ) == set_s1);

  // A lookup that ends its job has a result place in stage 1
  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && last_s1 |-> result_push_ready);

  // Victim order: an invalid free way first, else a free way used longest
  // ago, and among equals the first from the way after the last allocation.
  // The checker keeps its own record of that way.
  logic [WAY_W-1:0] next_way_q;
  logic victim_order_ok  /* verilator public_flat_rd */;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_way_q <= '0;
    end else if (alloc) begin
      next_way_q <= local_slot_s1[WAY_W-1:0] + WAY_W'(1);
    end
  end

  always_comb begin
    logic [LOCAL_W-1:0] chosen;
    logic [STAMP_W-1:0] chosen_age;
    chosen = line_of(set_s1, int'(victim_way));
    chosen_age = stamp_s1 - shadow_stamp_q[chosen];
    victim_order_ok = 1'b1;
    for (int way = 0; way < TAG_WAYS; way++) begin
      logic [LOCAL_W-1:0] line;
      logic way_free;
      line = line_of(set_s1, way);
      way_free = (use_row_s1[way].acquire == view_row_s1[way]) && !line_pending_q[line];
      if (way_free && line_valid_q[chosen] && !line_valid_q[line]) begin
        victim_order_ok = 1'b0;
      end
      if (way_free && line_valid_q[chosen] && line_valid_q[line]
          && STAMP_W'(stamp_s1 - shadow_stamp_q[line]) > chosen_age) begin
        victim_order_ok = 1'b0;
      end
    end
    for (int step = 0; step < TAG_WAYS; step++) begin
      logic [WAY_W-1:0] way;
      logic [LOCAL_W-1:0] line;
      logic same_rank;
      way = next_way_q + WAY_W'(step);
      line = line_of(set_s1, int'(way));
      same_rank = line_valid_q[line] ? (line_valid_q[chosen]
          && STAMP_W'(stamp_s1 - shadow_stamp_q[line]) == chosen_age) : !line_valid_q[chosen];
      if (WAY_W'(step) < victim_way - next_way_q && same_rank
          && use_row_s1[way].acquire == view_row_s1[way] && !line_pending_q[line]) begin
        victim_order_ok = 1'b0;
      end
    end
  end

  a_victim_order :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> victim_order_ok);

  // ===========================================================================
  // Tag RAM port
  // ===========================================================================
  // The RAM is read or written in a cycle, never both. An allocation's row
  // is written in the next cycle, which is never one of a re-read.
  a_tag_port_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && row_write));

  a_no_write_in_reread :
  assert property (@(posedge clk) disable iff (!rst_n) !(wait_q && row_write));

  a_no_issue_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && !done_s1 |-> !issue);

  a_no_issue_in_reread :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q |-> !issue);

  a_buffer_written_next :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |=> row_write);

  // A lookup that stage 1 could take waits only for the tag RAM port or for
  // a result place
  a_issue_waits_for_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_head_valid && (!valid_s1 || done_s1) && !issue |-> row_write || wait_q || !result_credit);

  // ===========================================================================
  // Miss push
  // ===========================================================================
  // An allocation is pushed in the next cycle, with the number of that cycle,
  // and the push always finds room
  a_miss_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc |=> miss_staged_q && miss_tile_q == $past(
      lookup_s1.tile
  ) && miss_slot_q == $past(
      local_slot_s1
  ));

  a_miss_staged_only :
  assert property (@(posedge clk) disable iff (!rst_n) miss_staged_q |-> $past(alloc));

  a_miss_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) miss_staged_q |-> miss_push_ready);

  // Every valid way seen in stage 1 holds the tile last allocated to it
  logic stage_tags_ok  /* verilator public_flat_rd */;

  always_comb begin
    stage_tags_ok = 1'b1;
    for (int way = 0; way < TAG_WAYS; way++) begin
      logic [LOCAL_W-1:0] line;
      line = line_of(set_s1, way);
      if (line_valid_q[line] && tag_row_s1[way] != shadow_tile_q[line]) begin
        stage_tags_ok = 1'b0;
      end
    end
  end

  a_stage_tags :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && fresh_q |-> stage_tags_ok);

  // ===========================================================================
  // Releases
  // ===========================================================================
  logic [LANE_REFS-1:0] release_held_ok  /* verilator public_flat_rd */;

  always_comb begin
    for (int index = 0; index < LANE_REFS; index++) begin
      logic [LOCAL_W-1:0] slot;
      slot = release_lanes.slot[index][LOCAL_W-1:0];
      release_held_ok[index] = shadow_held_q[slot] >= HELD_W'(drops_on(release_lanes, slot));
    end
  end

  a_release_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (release_lanes.valid & ~release_held_ok) == '0);

  a_release_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) release_push_valid |-> release_push_ready);

  // The release RAM word written by R1 is the sum of every release applied
  logic apply_row_ok  /* verilator public_flat_rd */;

  always_comb begin
    apply_row_ok = 1'b1;
    for (int way = 0; way < TAG_WAYS; way++) begin
      if (release_apply_row[way] != COUNT_W'(shadow_applied_q[line_of(
              release_apply_set, way
          )] + int'(release_apply_step[way]))) begin
        apply_row_ok = 1'b0;
      end
    end
  end

  a_release_apply_row :
  assert property (@(posedge clk) disable iff (!rst_n) release_apply_valid |-> apply_row_ok);

  // Progress: a queue head leaves after at most one cycle per lane
  int head_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_cycles_q <= 0;
    end else if (!release_head_valid || release_head_pop) begin
      head_cycles_q <= 0;
    end else begin
      head_cycles_q <= head_cycles_q + 1;
    end
  end

  a_release_head_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_head_valid |-> head_cycles_q < NUM_CHANNELS * PAIR_LANES);

  // Once the release pipeline is empty every release received has been applied
  int arrived_total_q;
  int applied_total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_total_q <= 0;
      applied_total_q <= 0;
    end else begin
      arrived_total_q <= arrived_total_q + $countones(release_lanes.valid);
      if (release_apply_valid) begin
        int steps;
        steps = 0;
        for (int way = 0; way < TAG_WAYS; way++) begin
          steps += int'(release_apply_step[way]);
        end
        applied_total_q <= applied_total_q + steps;
      end
    end
  end

  a_idle_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
    !release_push_valid && !release_head_valid && !release_apply_valid
      |-> applied_total_q == arrived_total_q);

  // A released line is replaced no earlier than three cycles after its
  // release reaches the bank, which is four after the filter's pop
  localparam int REUSE_GAP = 3;

  longint cycle_q;
  longint arrival_cycle_q[SLOTS];
  longint reuse_gap_min;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      for (int line = 0; line < SLOTS; line++) begin
        arrival_cycle_q[line] <= -longint'(REUSE_GAP);
      end
    end else begin
      cycle_q <= cycle_q + 1;
      for (int index = 0; index < LANE_REFS; index++) begin
        if (release_lanes.valid[index]) begin
          arrival_cycle_q[release_lanes.slot[index][LOCAL_W-1:0]] <= cycle_q;
        end
      end
    end
  end

  logic reuse_gap_ok  /* verilator public_flat_rd */;

  assign reuse_gap_ok = cycle_q - arrival_cycle_q[local_slot_s1] >= longint'(REUSE_GAP);

  a_release_reuse_gap :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> reuse_gap_ok);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reuse_gap_min <= 1000;
    end else if (alloc && cycle_q - arrival_cycle_q[local_slot_s1] < reuse_gap_min) begin
      reuse_gap_min <= cycle_q - arrival_cycle_q[local_slot_s1];
    end
  end

  // ===========================================================================
  // Fills
  // ===========================================================================
  logic fill_pending_ok  /* verilator public_flat_rd */;
  logic alloc_last_q;
  logic [LOCAL_W-1:0] alloc_slot_last_q;
  logic alloc_state_ok  /* verilator public_flat_rd */;

  assign fill_pending_ok = line_pending_q[fill_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_last_q <= 1'b0;
    end else begin
      alloc_last_q <= alloc;
    end
  end

  always_ff @(posedge clk) begin
    alloc_slot_last_q <= local_slot_s1;
  end

  assign alloc_state_ok = line_valid_q[alloc_slot_last_q] && line_pending_q[alloc_slot_last_q];

  a_fill_pending :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> fill_pending_ok);

  a_alloc_sets_state :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_last_q |-> alloc_state_ok);

  // A line is pending from its allocation until its fill
  logic pending_last;
  logic [SLOTS-1:0] pending_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_last <= 1'b0;
    end else begin
      pending_last <= 1'b1;
      pending_expected <= (line_pending_q & ~(fill_valid ? (SLOTS'(1) << fill_slot) : '0))
          | (alloc ? (SLOTS'(1) << local_slot_s1) : '0);
    end
  end

  logic pending_ok  /* verilator public_flat_rd */;

  assign pending_ok = (line_pending_q == pending_expected);

  a_pending_update :
  assert property (@(posedge clk) disable iff (!rst_n) pending_last |-> pending_ok);

  // ===========================================================================
  // Events met in this run
  // ===========================================================================
  // A lag wait is a cycle in which stage 1 waits only because a release has
  // not yet reached its view of the counts
  logic lag_wait  /* verilator public_flat_rd */;

  always_comb begin
    lag_wait = 1'b0;
    if (valid_s1 && fresh_q && !done_s1 && lookup_s1.valid) begin
      if (hit && !count_room) begin
        for (int way = 0; way < TAG_WAYS; way++) begin
          if (hit_vector[way] && shadow_held_q[line_of(
                  set_s1, way
              )] + HELD_W'(refs) <= HELD_W'(COUNT_MAX)) begin
            lag_wait = 1'b1;
          end
        end
      end else if (!victim_found) begin
        for (int way = 0; way < TAG_WAYS; way++) begin
          if (shadow_held_q[line_of(
                  set_s1, way
              )] == '0 && !line_pending_q[line_of(
                  set_s1, way
              )]) begin
            lag_wait = 1'b1;
          end
        end
      end
    end
  end

  int unsigned take_with_release;
  int unsigned allocs_back_to_back;
  int unsigned rereads;
  int unsigned write_with_merge;
  int unsigned release_full_cycles;
  int unsigned release_sets;
  int unsigned release_pushes;
  int unsigned lag_waits;
  logic alloc_last;
  logic [SET_W-1:0] alloc_set_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_last <= 1'b0;
      take_with_release <= 0;
      allocs_back_to_back <= 0;
      rereads <= 0;
      write_with_merge <= 0;
    end else begin
      if (lookup_take && drops_on(release_lanes, local_slot_s1) != '0) begin
        take_with_release <= take_with_release + 1;
      end
      if (alloc && alloc_last && alloc_set_last == set_s1) begin
        allocs_back_to_back <= allocs_back_to_back + 1;
      end
      if (wait_q) begin
        rereads <= rereads + 1;
      end
      if (row_write && alloc && row_set_q == set_s1) begin
        write_with_merge <= write_with_merge + 1;
      end
      alloc_last <= alloc;
      alloc_set_last <= set_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_full_cycles <= 0;
      release_sets <= 0;
      release_pushes <= 0;
      lag_waits <= 0;
    end else begin
      if (!release_ready) begin
        release_full_cycles <= release_full_cycles + 1;
      end
      if (release_apply_valid) begin
        release_sets <= release_sets + 1;
      end
      if (release_push_valid) begin
        release_pushes <= release_pushes + 1;
      end
      if (lag_wait) begin
        lag_waits <= lag_waits + 1;
      end
    end
  end

  final begin
    $display("%m: lookup and release on one line %0d times, allocations in one set %0d times",
             take_with_release, allocs_back_to_back);
    $display("%m: %0d cycles re-read a waiting lookup's set, row written and merged %0d times",
             rereads, write_with_merge);
    $display("%m: %0d release pushes in %0d set writes, release queue full %0d cycles",
             release_pushes, release_sets, release_full_cycles);
    $display("%m: stage 1 waited %0d cycles for a release not yet seen", lag_waits);
    $display("%m: shortest reuse of a released line %0d cycles after its release arrived",
             reuse_gap_min);
  end

endmodule

bind bat_tag_bank bat_tag_bank_chk #(
    .SLOTS     (SLOTS),
    .PAIR_LANES(PAIR_LANES)
) u_bat_tag_bank_chk (
    .release_push_valid (u_release.push_valid),
    .release_push_ready (u_release.push_ready),
    .release_head_valid (u_release.head_valid),
    .release_head_pop   (u_release.head_pop),
    .release_apply_valid(u_release.apply_valid_q),
    .release_apply_set  (u_release.apply_set_q),
    .release_apply_step (u_release.apply_step_q),
    .release_apply_row  (u_release.apply_row),
    .tag_ram_en         (u_tag_ram.en),
    .tag_ram_wr_en      (u_tag_ram.wr_en),
    .tag_ram_addr       (u_tag_ram.addr),
    .use_ram_rd_en      (u_use_ram.rd_en),
    .use_ram_rd_addr    (u_use_ram.rd_addr),
    .view_read          (u_release.view_read),
    .view_set           (u_release.view_set),
    .alloc              (alloc_s1),
    .*
);
