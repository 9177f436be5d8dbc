// =============================================================================
// bat_tag_bank_chk.sv: tag bank line state checks
// =============================================================================

module bat_tag_bank_chk
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter  int SLOTS   = 2048,
    localparam int LOCAL_W = $clog2(SLOTS),
    localparam int WAY_W   = $clog2(TAG_WAYS)
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                job_valid,
    input logic                                                job_ready,
    input logic                                                result_valid,
    input logic                                                result_ready,
    input bat_tag_result_t                                     result,
    input logic                                                miss_valid,
    input logic                                                miss_ready,
    input bat_tag_bank_miss_t                                  miss,
    input logic                                                valid_s1,
    input logic               [     TAG_WAYS-1:0]              hit_vector,
    input logic                                                hit,
    input logic                                                alloc,
    input logic                                                lookup_take,
    input logic               [        WAY_W-1:0]              victim_way,
    input logic               [      LOCAL_W-1:0]              local_slot_s1,
    input logic               [              2:0]              refs,
    input bat_tag_release_t                                    release_q,
    input logic                                                fill_valid,
    input logic               [      LOCAL_W-1:0]              fill_slot,
    input logic               [        SLOTS-1:0]              line_valid_q,
    input logic               [        SLOTS-1:0]              line_pending_q,
    input logic               [        SLOTS-1:0][COUNT_W-1:0] line_count_q,
    input logic               [        SLOTS-1:0][STAMP_W-1:0] line_stamp_q,
    input logic               [      STAMP_W-1:0]              stamp_s1,
    input bat_tag_lookup_t                                     lookup_s1,
    input bat_tile_t          [     TAG_WAYS-1:0]              tag_row_s1,
    input logic                                                issue,
    input logic                                                row_write,
    input logic                                                row_flush,
    input logic                                                done_s1,
    input logic                                                row_valid_q,
    input logic                                                row_written_q,
    input logic               [LOCAL_W-WAY_W-1:0]              row_set_q
);

  // Properties read the ports directly, as the simulator does not always
  // refresh a checker's own nets before it samples them
  function automatic logic [LOCAL_W-1:0] victim_of(logic [LOCAL_W-1:0] slot, logic [WAY_W-1:0] way);
    return {slot[LOCAL_W-1:WAY_W], way};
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
  // Handshakes
  // ===========================================================================
  a_job_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_ready);

  a_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && !result_ready |=> result_valid && $stable(
      result
  ));

  a_miss_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    miss_valid && !miss_ready |=> miss_valid && $stable(
      miss
  ));

  // ===========================================================================
  // Lookups
  // ===========================================================================
  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 |-> $onehot0(hit_vector));

  a_alloc_is_miss :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> lookup_take && !hit);

  // A line with references or a fill in flight is never replaced
  a_alloc_free_line :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> line_count_q[victim_of(
      local_slot_s1, victim_way
  )] == '0 && !line_pending_q[victim_of(
      local_slot_s1, victim_way
  )]);

  a_take_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_take |-> ({1'b0, line_count_q[local_slot_s1]} + (COUNT_W + 1)'(refs))
      <= (COUNT_W + 1)'(COUNT_MAX));

  a_take_refs :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_take |-> refs != '0);

  // Victim order: an invalid free way first, else a free way used longest ago
  logic [TAG_WAYS-1:0] way_free;
  logic [TAG_WAYS-1:0] way_invalid;
  logic [TAG_WAYS-1:0][STAMP_W-1:0] way_age;
  logic victim_order_ok;

  always_comb begin
    logic [LOCAL_W-1:0] chosen;
    chosen = victim_of(local_slot_s1, victim_way);
    victim_order_ok = 1'b1;
    for (int way = 0; way < TAG_WAYS; way++) begin
      logic [LOCAL_W-1:0] line;
      line = victim_of(local_slot_s1, WAY_W'(way));
      way_free[way] = (line_count_q[line] == '0) && !line_pending_q[line];
      way_invalid[way] = !line_valid_q[line];
      way_age[way] = stamp_s1 - line_stamp_q[line];
    end
    for (int way = 0; way < TAG_WAYS; way++) begin
      if (way_free[way] && way_invalid[way] && line_valid_q[chosen]) begin
        victim_order_ok = 1'b0;
      end
      if (way_free[way] && !way_invalid[way] && line_valid_q[chosen]
          && way_age[way] > (stamp_s1 - line_stamp_q[chosen])) begin
        victim_order_ok = 1'b0;
      end
    end
  end

  a_victim_order :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> victim_order_ok);

  // ===========================================================================
  // Tag RAM port
  // ===========================================================================
  // The RAM is read or written in a cycle, never both. A row left in the
  // buffer is written in the cycle an allocation to another set replaces it.
  a_tag_port_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && row_write));

  // No lookup is read while another waits in stage 1, so a held row cannot
  // miss a buffer write
  a_no_issue_in_stall :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && !done_s1 |-> !issue);

  a_row_flush_writes :
  assert property (@(posedge clk) disable iff (!rst_n) row_flush |-> row_write && !issue);

  // Every valid way seen in stage 1 holds the tile last allocated to it
  bat_tile_t [SLOTS-1:0] shadow_tile_q;
  logic stage_tags_ok;

  always_ff @(posedge clk) begin
    if (alloc) begin
      shadow_tile_q[local_slot_s1] <= lookup_s1.tile;
    end
  end

  always_comb begin
    stage_tags_ok = 1'b1;
    for (int way = 0; way < TAG_WAYS; way++) begin
      logic [LOCAL_W-1:0] line;
      line = victim_of(local_slot_s1, WAY_W'(way));
      if (line_valid_q[line] && tag_row_s1[way] != shadow_tile_q[line]) begin
        stage_tags_ok = 1'b0;
      end
    end
  end

  a_stage_tags :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 |-> stage_tags_ok);

  // ===========================================================================
  // Releases and fills
  // ===========================================================================
  for (genvar index = 0; index < LANE_REFS; index++) begin : g_release
    a_release_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_q.valid[index] |-> line_count_q[release_q.slot[index][LOCAL_W-1:0]] != '0);
  end

  a_releases_within_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (release_q.valid[2:0] == 3'b111 && release_q.slot[0] == release_q.slot[1]
      && release_q.slot[1] == release_q.slot[2])
      |-> line_count_q[release_q.slot[0][LOCAL_W-1:0]] >= COUNT_W'(3));

  // A lookup and a release meeting on one line both land in its count. The
  // expected counts are formed at the clock edge and compared a cycle later.
  logic take_last;
  logic [LOCAL_W-1:0] take_slot_last;
  logic [COUNT_W-1:0] take_count_expected;
  logic [LANE_REFS-1:0] drop_last;
  logic [LANE_REFS-1:0][LOCAL_W-1:0] drop_slot_last;
  logic [LANE_REFS-1:0][COUNT_W-1:0] drop_count_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_last <= 1'b0;
      drop_last <= '0;
    end else begin
      take_last <= lookup_take;
      take_slot_last <= local_slot_s1;
      take_count_expected <= line_count_q[local_slot_s1] + COUNT_W'(refs) - COUNT_W'(drops_on(
          release_q, local_slot_s1
      ));
      for (int index = 0; index < LANE_REFS; index++) begin
        logic [LOCAL_W-1:0] slot;
        slot = release_q.slot[index][LOCAL_W-1:0];
        drop_last[index] <= release_q.valid[index];
        drop_slot_last[index] <= slot;
        drop_count_expected[index] <= line_count_q[slot]
            + ((lookup_take && local_slot_s1 == slot) ? COUNT_W'(refs) : '0)
            - COUNT_W'(drops_on(
            release_q, slot
        ));
      end
    end
  end

  a_count_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_last |-> line_count_q[take_slot_last] == take_count_expected);

  for (genvar index = 0; index < LANE_REFS; index++) begin : g_drop
    a_release_update :
    assert property (@(posedge clk) disable iff (!rst_n)
      drop_last[index] |-> line_count_q[drop_slot_last[index]] == drop_count_expected[index]);
  end

  // Every fill completes a miss of its own line
  a_fill_pending :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> line_pending_q[fill_slot]);

  a_alloc_sets_state :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |=> line_valid_q[$past(
      victim_of(local_slot_s1, victim_way)
  )] && line_pending_q[$past(
      victim_of(local_slot_s1, victim_way)
  )]);

  // ===========================================================================
  // Properties shared with the formal proof
  // ===========================================================================
  a_alloc_at_victim :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> local_slot_s1 == victim_of(
      local_slot_s1, victim_way
  ));

  for (genvar index = 0; index < LANE_REFS; index++) begin : g_release_room
    a_release_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_q.valid[index] |-> line_count_q[release_q.slot[index][LOCAL_W-1:0]]
        >= COUNT_W'(drops_on(
        release_q, release_q.slot[index][LOCAL_W-1:0]
    )));
  end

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

  a_pending_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    pending_last |-> line_pending_q == pending_expected);

  // ===========================================================================
  // Protocol model counterexamples met in this run
  // ===========================================================================
  int unsigned take_with_release;
  int unsigned allocs_back_to_back;
  int unsigned row_flushes;
  int unsigned write_with_merge;
  logic alloc_last;
  logic [LOCAL_W-WAY_W-1:0] alloc_set_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_last <= 1'b0;
      take_with_release <= 0;
      allocs_back_to_back <= 0;
      row_flushes <= 0;
      write_with_merge <= 0;
    end else begin
      if (lookup_take && drops_on(release_q, local_slot_s1) != '0) begin
        take_with_release <= take_with_release + 1;
      end
      if (alloc && alloc_last && alloc_set_last == local_slot_s1[LOCAL_W-1:WAY_W]) begin
        allocs_back_to_back <= allocs_back_to_back + 1;
      end
      if (row_flush) begin
        row_flushes <= row_flushes + 1;
      end
      if (row_write && alloc && row_set_q == local_slot_s1[LOCAL_W-1:WAY_W]) begin
        write_with_merge <= write_with_merge + 1;
      end
      alloc_last <= alloc;
      alloc_set_last <= local_slot_s1[LOCAL_W-1:WAY_W];
    end
  end

  final begin
    $display("%m: lookup and release on one line %0d times, allocations in one set %0d times",
             take_with_release, allocs_back_to_back);
    $display(
        "%m: row buffer written ahead of an allocation %0d times, written and merged %0d times",
        row_flushes, write_with_merge);
  end

endmodule

bind bat_tag_bank bat_tag_bank_chk #(.SLOTS(SLOTS)) u_bat_tag_bank_chk (.*);
