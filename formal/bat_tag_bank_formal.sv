// =============================================================================
// bat_tag_bank_formal.sv: tag bank line state properties
// =============================================================================

module bat_tag_bank_formal
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter  int SLOTS      = 2048,
    parameter  int PAIR_LANES = 1,
    localparam int LOCAL_W    = $clog2(SLOTS),
    localparam int WAY_W      = $clog2(TAG_WAYS),
    localparam int SET_W      = LOCAL_W - WAY_W,
    localparam int STEP_W     = $clog2(LANE_REFS + 1),
    localparam int REFS       = NUM_CHANNELS * PAIR_LANES,
    localparam int ENTRY_W    = REFS * (1 + LOCAL_W)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         alloc,
    input logic                                         lookup_take,
    input logic                                         done_s1,
    input logic                                         hit,
    input logic             [TAG_WAYS-1:0]              hit_vector,
    input logic                                         fresh_q,
    input logic                                         miss_room,
    input logic             [   WAY_W-1:0]              victim_way,
    input logic             [ LOCAL_W-1:0]              local_slot_s1,
    input logic             [   SET_W-1:0]              set_s1,
    input logic             [         2:0]              refs,
    input bat_tag_release_t                             release_lanes,
    input logic                                         release_ready,
    input logic                                         fill_valid,
    input logic             [ LOCAL_W-1:0]              fill_slot,
    input logic             [   SLOTS-1:0]              line_pending_q,
    input logic             [   SLOTS-1:0]              line_valid_q,
    input logic                                         valid_s1,
    input bat_tag_lookup_t                              lookup_s1,
    input bat_tile_t        [TAG_WAYS-1:0]              tag_row_s1,
    input bat_tag_use_t     [TAG_WAYS-1:0]              use_row_s1,
    input logic             [TAG_WAYS-1:0][COUNT_W-1:0] view_row_s1,
    input logic                                         init_active_q,
    input logic                                         job_valid,
    input logic                                         job_ready,
    input logic                                         release_head_valid,
    input logic                                         release_head_pop,
    input logic                                         release_apply_valid,
    input logic             [   SET_W-1:0]              release_apply_set,
    input logic             [TAG_WAYS-1:0][ STEP_W-1:0] release_apply_step,
    // State for the induction invariants, at two sets
    input logic                                         init_set_q,
    input bat_tag_use_t     [TAG_WAYS-1:0]              use_word_0,
    input bat_tag_use_t     [TAG_WAYS-1:0]              use_word_1,
    input logic             [TAG_WAYS-1:0][COUNT_W-1:0] release_word_0,
    input logic             [TAG_WAYS-1:0][COUNT_W-1:0] release_word_1,
    input logic             [TAG_WAYS-1:0][COUNT_W-1:0] view_word_0,
    input logic             [TAG_WAYS-1:0][COUNT_W-1:0] view_word_1,
    input logic             [         1:0]              queue_count,
    input logic                                         queue_read,
    input logic                                         queue_write,
    input logic             [         1:0][ENTRY_W-1:0] queue_store,
    input logic             [    REFS-1:0]              head_applied,
    input logic                                         last_valid,
    input logic                                         last_set,
    input logic             [TAG_WAYS-1:0][COUNT_W-1:0] last_row
);

  localparam int SETS = SLOTS / TAG_WAYS;
  localparam int WIDE_W = COUNT_W + 2;
  localparam int HEAD_CYCLES = REFS;

  if (SETS != 2) begin : g_bad_sets
    $fatal(1, "bat_tag_bank_formal: the invariants are written for two sets");
  end

  // The bank takes the release lanes of its own pair lanes only

  function automatic logic [2:0] drops_on(bat_tag_release_t lanes, logic [LOCAL_W-1:0] slot);
    logic [2:0] drops;
    drops = '0;
    for (int index = 0; index < REFS; index++) begin
      if (lanes.valid[index] && lanes.slot[index][LOCAL_W-1:0] == slot) begin
        drops = drops + 3'd1;
      end
    end
    return drops;
  endfunction

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  // The proof starts from an arbitrary state, so these initial values only
  // select the reset cycle and are not relied on by the design.
  logic first_q = 1'b1;
  logic checks_on;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (first_q != rst_n);
  end

  assign checks_on = !first_q;

  // ===========================================================================
  // Watched line
  // ===========================================================================
  // One line, chosen freely, keeps wide shadows of the references held on it
  // (taken by lookups, dropped as their releases reach the bank), of the
  // releases received and not yet applied by R1, and of its applied release
  // count. The watched line is a flop without reset that
  // holds its value, so the solver picks it once at the start.
  logic [LOCAL_W-1:0] watch_slot;
  logic [SET_W-1:0] watch_set;
  logic [WAY_W-1:0] watch_way;
  logic [2:0] watch_drops;
  logic [STEP_W-1:0] watch_step;
  logic watch_take;
  logic watch_apply;
  logic [WIDE_W-1:0] watch_held_q;
  logic [WIDE_W-1:0] watch_queued_q;
  logic [COUNT_W-1:0] watch_applied_q;
  logic [COUNT_W-1:0] watch_acquire;
  logic watch_pending_q;

  always_ff @(posedge clk) watch_slot <= watch_slot;

  assign watch_set = watch_slot[LOCAL_W-1:WAY_W];
  assign watch_way = watch_slot[WAY_W-1:0];
  assign watch_drops = drops_on(release_lanes, watch_slot);
  assign watch_take = lookup_take && local_slot_s1 == watch_slot;
  assign watch_apply = release_apply_valid && release_apply_set == watch_set;
  assign watch_step = watch_apply ? release_apply_step[watch_way] : '0;

  // Every reference taken is held, queued or applied
  assign watch_acquire = COUNT_W'(watch_applied_q + COUNT_W'(watch_held_q + watch_queued_q));

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      watch_held_q    <= '0;
      watch_queued_q  <= '0;
      watch_applied_q <= '0;
      watch_pending_q <= 1'b0;
    end else begin
      watch_held_q <= watch_held_q - WIDE_W'(watch_drops) + (watch_take ? WIDE_W'(refs) : '0);
      watch_queued_q <= watch_queued_q + WIDE_W'(watch_drops) - WIDE_W'(watch_step);
      watch_applied_q <= watch_applied_q + COUNT_W'(watch_step);
      if (alloc && local_slot_s1 == watch_slot) begin
        watch_pending_q <= 1'b1;
      end else if (fill_valid && fill_slot == watch_slot) begin
        watch_pending_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  // A release returns a reference taken earlier, it follows a pop made while
  // the bank had room and had cleared its RAMs, a fill answers a miss of the line it names, and a job
  // is offered only while the bank takes it.
  logic room_q;

  always_ff @(posedge clk) room_q <= release_ready;

  always_comb begin
    assume (!checks_on || watch_held_q >= WIDE_W'(watch_drops));
  end

  always_comb begin
    assume (!checks_on || release_lanes.valid == '0 || (room_q && !init_active_q));
  end

  always_comb begin
    assume (!checks_on || !fill_valid || line_pending_q[fill_slot]);
  end

  always_comb begin
    assume (!checks_on || !job_valid || job_ready);
  end

  // ===========================================================================
  // No referenced line replaced
  // ===========================================================================
  logic [LOCAL_W-1:0] victim_slot;

  assign victim_slot = {set_s1, victim_way};

  always_comb begin
    a_alloc_at_victim : assert (!checks_on || !alloc || local_slot_s1 == victim_slot);
  end

  always_comb begin
    a_alloc_free_line :
    assert (!checks_on || !alloc || local_slot_s1 != watch_slot
            || (watch_held_q == '0 && !line_pending_q[watch_slot]));
  end

  // ===========================================================================
  // Counts within 0 and 63
  // ===========================================================================
  // The held count stays at or below 63 with every reference taken, and no
  // release is applied before it reached the bank.
  always_comb begin
    a_take_no_overflow :
    assert (!checks_on || !watch_take
            || watch_held_q + watch_queued_q + WIDE_W'(refs) <= WIDE_W'(COUNT_MAX));
  end

  always_comb begin
    a_apply_not_early : assert (!checks_on || WIDE_W'(watch_step) <= watch_queued_q);
  end

  always_comb begin
    a_count_range :
    assert (!checks_on || (watch_held_q <= WIDE_W'(COUNT_MAX) && watch_queued_q <= WIDE_W'(COUNT_MAX)
                           && watch_held_q + watch_queued_q <= WIDE_W'(COUNT_MAX)));
  end

  always_comb begin
    a_watch_pending : assert (!checks_on || line_pending_q[watch_slot] == watch_pending_q);
  end

  // Stage 1 sees the watched line's acquire and applied release counts in
  // every cycle after a read of its set
  logic watch_in_s1;

  assign watch_in_s1 = checks_on && valid_s1 && fresh_q && set_s1 == watch_set;

  always_comb begin
    a_view_acquire : assert (!watch_in_s1 || use_row_s1[watch_way].acquire == watch_acquire);
  end

  always_comb begin
    a_view_release : assert (!watch_in_s1 || view_row_s1[watch_way] == watch_applied_q);
  end

  // ===========================================================================
  // Progress
  // ===========================================================================
  // Stage 1 does not wait for the watched line once the releases that reached
  // the bank are applied: a hit completes when its count allows, a miss when
  // the line is free. The release queue head leaves within one cycle per
  // lane, the clearing ends after one cycle per set, and an empty release
  // queue with R1 idle has applied every release received.
  // A second way of the set holding the same tile is excluded by the
  // checker's a_one_hit, which rests on the tags and is not proved here
  logic watch_hit;

  assign watch_hit = hit_vector == TAG_WAYS'(1) << watch_way;

  always_comb begin
    a_hit_progress :
    assert (!watch_in_s1 || !lookup_s1.valid || !watch_hit
            || watch_held_q + watch_queued_q + WIDE_W'(refs) > WIDE_W'(COUNT_MAX) || done_s1);
  end

  always_comb begin
    a_miss_progress :
    assert (!watch_in_s1 || !lookup_s1.valid || hit || !miss_room || watch_held_q != '0
            || watch_queued_q != '0 || line_pending_q[watch_slot] || done_s1);
  end

  logic [$clog2(HEAD_CYCLES+1)-1:0] head_cycles_q;
  logic [SET_W:0] init_cycles_q;

  always_ff @(posedge clk) begin
    if (!checks_on || !release_head_valid || release_head_pop) begin
      head_cycles_q <= '0;
    end else if (head_cycles_q != '1) begin
      head_cycles_q <= head_cycles_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      init_cycles_q <= '0;
    end else if (init_active_q && init_cycles_q != '1) begin
      init_cycles_q <= init_cycles_q + 1'b1;
    end
  end

  always_comb begin
    a_release_head_progress :
    assert (!checks_on || !release_head_valid || head_cycles_q < HEAD_CYCLES);
  end

  always_comb begin
    a_init_ends : assert (!checks_on || !init_active_q || init_cycles_q < (SET_W + 1)'(SETS));
  end

  always_comb begin
    a_init_quiet : assert (!checks_on || !init_active_q || (!job_ready && !valid_s1));
  end

  always_comb begin
    a_idle_applied :
    assert (!checks_on || release_head_valid || release_apply_valid || watch_queued_q == '0);
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================
  // The RAM words of the watched line hold its acquire and applied release
  // counts once the clearing has passed its set, the R1 forward word holds the
  // applied count, and the releases queued for it are the lanes of the queue
  // entries not yet applied plus the step in R1.
  typedef struct packed {
    logic [REFS-1:0]              valid;
    logic [REFS-1:0][LOCAL_W-1:0] slot;
  } entry_t;

  function automatic logic [2:0] entry_drops(entry_t entry, logic [REFS-1:0] done,
                                             logic [LOCAL_W-1:0] slot);
    logic [2:0] drops;
    drops = '0;
    for (int index = 0; index < REFS; index++) begin
      if (entry.valid[index] && !done[index] && entry.slot[index] == slot) begin
        drops = drops + 3'd1;
      end
    end
    return drops;
  endfunction

  logic watch_cleared;
  bat_tag_use_t watch_use_word;
  logic [COUNT_W-1:0] watch_release_word;
  logic [COUNT_W-1:0] watch_view_word;
  logic [WIDE_W-1:0] queue_drops;

  assign watch_cleared = !init_active_q || init_set_q > watch_set;
  assign watch_use_word = watch_set ? use_word_1[watch_way] : use_word_0[watch_way];
  assign watch_release_word = watch_set ? release_word_1[watch_way] : release_word_0[watch_way];
  assign watch_view_word = watch_set ? view_word_1[watch_way] : view_word_0[watch_way];

  always_comb begin
    queue_drops = WIDE_W'(watch_step);
    for (int entry = 0; entry < 2; entry++) begin
      if (entry < int'(queue_count)) begin
        queue_drops = queue_drops +
            WIDE_W'(entry_drops(queue_store[queue_read^1'(entry)], (entry == 0) ? head_applied : '0,
                                watch_slot));
      end
    end
  end

  always_comb begin
    a_inv_use_word :
    assert (!checks_on || !watch_cleared || watch_use_word.acquire == watch_acquire);
  end

  always_comb begin
    a_inv_release_word :
    assert (!checks_on || !watch_cleared || watch_release_word == watch_applied_q);
  end

  always_comb begin
    a_inv_view_word : assert (!checks_on || !watch_cleared || watch_view_word == watch_applied_q);
  end

  always_comb begin
    a_inv_last_row :
    assert (!checks_on || !last_valid || last_set != watch_set
            || last_row[watch_way] == watch_applied_q);
  end

  always_comb begin
    a_inv_queued : assert (!checks_on || watch_queued_q == queue_drops);
  end

  // The queue's pointers and count agree, and only a waiting head has lanes
  // marked applied
  always_comb begin
    a_inv_queue_ptr :
    assert (!checks_on || (queue_count <= 2'd2 && queue_write == (queue_read ^ queue_count[0])));
  end

  always_comb begin
    a_inv_head_applied : assert (!checks_on || queue_count != '0 || head_applied == '0);
  end

  // The clearing counts its sets from reset, and no release is on its way
  // while it runs
  always_comb begin
    a_inv_init :
    assert (!checks_on || !init_active_q
            || (init_set_q == init_cycles_q[0] && queue_count == '0 && !release_apply_valid
                && !last_valid));
  end

  // ===========================================================================
  // Watched line's tag through the one-port RAM and the row buffer
  // ===========================================================================
  // PDR does not close this property within the time limit, so it is checked
  // by a bounded task of its own.
`ifdef BAT_WATCH_TAG
  logic watch_known_q;
  bat_tile_t watch_tile_q;

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      watch_known_q <= 1'b0;
    end else if (alloc && local_slot_s1 == watch_slot) begin
      watch_known_q <= 1'b1;
      watch_tile_q  <= lookup_s1.tile;
    end
  end

  always_comb begin
    a_watch_tag :
    assert (!watch_in_s1 || !watch_known_q || !line_valid_q[watch_slot]
            || tag_row_s1[watch_way] == watch_tile_q);
  end

  always_comb begin
    a_watch_valid_known : assert (!checks_on || !line_valid_q[watch_slot] || watch_known_q);
  end
`endif

endmodule

bind bat_tag_bank bat_tag_bank_formal #(
    .SLOTS     (SLOTS),
    .PAIR_LANES(PAIR_LANES)
) u_bat_tag_bank_formal (
    .alloc              (alloc_s1),
    .release_head_valid (u_release.head_valid),
    .release_head_pop   (u_release.head_pop),
    .release_apply_valid(u_release.apply_valid_q),
    .release_apply_set  (u_release.apply_set_q),
    .release_apply_step (u_release.apply_step_q),
    .use_word_0         (u_use_ram.g_flops.mem[0]),
    .use_word_1         (u_use_ram.g_flops.mem[1]),
    .release_word_0     (u_release.u_release_ram.g_flops.mem[0]),
    .release_word_1     (u_release.u_release_ram.g_flops.mem[1]),
    .view_word_0        (u_release.u_view_ram.g_flops.mem[0]),
    .view_word_1        (u_release.u_view_ram.g_flops.mem[1]),
    .queue_count        (u_release.queue_count),
    .queue_read         (u_release.u_release_fifo.g_flops.rd_ptr_q),
    .queue_write        (u_release.u_release_fifo.g_flops.wr_ptr_q),
    .queue_store        (u_release.u_release_fifo.g_flops.store_q),
    .head_applied       (u_release.applied_q),
    .last_valid         (u_release.last_valid_q),
    .last_set           (u_release.last_set_q),
    .last_row           (u_release.last_row_q),
    .*
);
