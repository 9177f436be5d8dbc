// =============================================================================
// bat_tag_bank_cov.sv: tag bank cover points
// =============================================================================

module bat_tag_bank_cov
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter  int SLOTS   = 2048,
    localparam int LOCAL_W = $clog2(SLOTS),
    localparam int WAY_W   = $clog2(TAG_WAYS),
    localparam int SET_W   = LOCAL_W - WAY_W
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           valid_s1,
    input logic                           done_s1,
    input bat_tag_lookup_t                lookup_s1,
    input logic             [  SET_W-1:0] set_s1,
    input logic             [  SET_W-1:0] read_set,
    input logic             [  SET_W-1:0] issue_set,
    input logic             [  SET_W-1:0] row_set_q,
    input logic                           hit,
    input logic                           alloc,
    input logic                           lookup_take,
    input logic             [LOCAL_W-1:0] local_slot_s1,
    input logic                           use_forward_q,
    input logic                           view_forward_q,
    input logic                           fresh_q,
    input logic                           wait_q,
    input logic                           issue,
    input logic                           job_head_valid,
    input logic                           row_write,
    input logic                           result_credit,
    input logic                           release_write,
    input logic             [  SET_W-1:0] release_write_set,
    input bat_tag_release_t               release_lanes,
    input logic                           release_ready,
    input logic                           fill_valid,
    input logic             [LOCAL_W-1:0] fill_slot,
    input logic                           fill_error,
    input logic                           fill_slot_held,
    input logic                           release_head_valid,
    input logic                           release_head_pop,
    input logic                           release_forward,
    input logic                           lag_wait
);

  function automatic logic released(bat_tag_release_t lanes, logic [LOCAL_W-1:0] slot);
    logic found;
    found = 1'b0;
    for (int index = 0; index < LANE_REFS; index++) begin
      if (lanes.valid[index] && lanes.slot[index][LOCAL_W-1:0] == slot) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // ===========================================================================
  // Fill and lookup on one set or line
  // ===========================================================================
  c_fill_lookup_one_set :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_valid && valid_s1 && lookup_s1.valid && (fill_slot[LOCAL_W-1:WAY_W] == set_s1));

  c_fill_alloc_one_set :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_valid && alloc && (fill_slot[LOCAL_W-1:WAY_W] == set_s1));

  c_fill_hit_one_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_valid && lookup_take && hit && (local_slot_s1 == fill_slot));

  // ===========================================================================
  // Releases against lookups
  // ===========================================================================
  c_release_hit_one_line :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_take && hit && released(
      release_lanes, local_slot_s1
  ));

  // Releases arrive a cycle after the pop, so the earliest allocation of a
  // released line is three cycles after they arrive
  c_release_then_alloc_one_line :
  cover property (@(posedge clk) disable iff (!rst_n) alloc && released(
      $past(release_lanes, 3), local_slot_s1
  ));

  c_lag_wait :
  cover property (@(posedge clk) disable iff (!rst_n) lag_wait);

  c_lag_wait_then_done :
  cover property (@(posedge clk) disable iff (!rst_n) lag_wait ##1 done_s1);

  // ===========================================================================
  // Forwarding and the release queue
  // ===========================================================================
  c_use_forward_take :
  cover property (@(posedge clk) disable iff (!rst_n) use_forward_q && lookup_take);

  // The release word reaches stage 1 by the read forward, after an issue or
  // after a re-read of a waiting lookup's set
  c_view_forward_issue :
  cover property (@(posedge clk) disable iff (!rst_n)
    issue && release_write && release_write_set == read_set ##1 valid_s1 && view_forward_q);

  c_view_forward_reread :
  cover property (@(posedge clk) disable iff (!rst_n)
    wait_q && release_write && release_write_set == set_s1 ##1 valid_s1 && view_forward_q);

  c_view_write_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
    fresh_q && !wait_q && valid_s1 && release_write && release_write_set == set_s1);

  c_view_write_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
    wait_q && valid_s1 && release_write && release_write_set == set_s1);

  // Waits: a lookup taken on a re-read, and with the next lookup of its set
  // at the head, a release applied in the clock a lookup first waits, a
  // re-read forward feeding an allocation, a wait beside the write of an
  // allocation of its set, a re-read with no job, and an issue held for a
  // result place
  c_reread_take :
  cover property (@(posedge clk) disable iff (!rst_n) wait_q && lookup_take);

  c_reread_take_same_set_head :
  cover property (@(posedge clk) disable iff (!rst_n)
    done_s1 && wait_q && job_head_valid && issue_set == set_s1);

  c_release_in_wait_clock :
  cover property (@(posedge clk) disable iff (!rst_n)
    valid_s1 && fresh_q && !done_s1 && release_write && release_write_set == set_s1 ##2 lookup_take);

  c_reread_forward_alloc :
  cover property (@(posedge clk) disable iff (!rst_n)
    wait_q && release_write && release_write_set == set_s1 ##1 alloc);

  c_wait_beside_row_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    row_write && valid_s1 && !done_s1 && set_s1 == row_set_q);

  c_reread_no_job :
  cover property (@(posedge clk) disable iff (!rst_n) wait_q && !job_head_valid);

  c_result_credit_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
    job_head_valid && (!valid_s1 || done_s1) && !row_write && !wait_q && !result_credit);

  c_alloc_after_view_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    valid_s1 && !done_s1 && release_write && release_write_set == set_s1 ##1 alloc);

  c_release_forward :
  cover property (@(posedge clk) disable iff (!rst_n) release_forward);

  c_release_head_two_sets :
  cover property (@(posedge clk) disable iff (!rst_n) release_head_valid && !release_head_pop);

  c_release_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) !release_ready);

  // ===========================================================================
  // Error fills
  // ===========================================================================
  c_error_fill_refs_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) fill_valid && fill_error && fill_slot_held);

  c_error_fill_hit_one_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_valid && fill_error && lookup_take && hit && (local_slot_s1 == fill_slot));

endmodule

bind bat_tag_bank bat_tag_bank_cov #(
    .SLOTS(SLOTS)
) u_bat_tag_bank_cov (
    .fill_slot_held(u_bat_tag_bank_chk.fill_slot_held),
    .release_head_valid(u_release.head_valid),
    .release_head_pop(u_release.head_pop),
    .release_forward   (u_release.apply_valid_q && u_release.last_valid_q
        && u_release.last_set_q == u_release.apply_set_q),
    .lag_wait(u_bat_tag_bank_chk.lag_wait),
    .alloc(alloc_s1),
    .*
);
