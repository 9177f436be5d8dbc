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
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        valid_s1,
    input bat_tag_lookup_t                             lookup_s1,
    input logic             [  SET_W-1:0]              set_s1,
    input logic                                        hit,
    input logic                                        alloc,
    input logic                                        lookup_take,
    input logic             [LOCAL_W-1:0]              local_slot_s1,
    input bat_tag_release_t                            release_q,
    input logic                                        fill_valid,
    input logic             [LOCAL_W-1:0]              fill_slot,
    input logic                                        fill_error,
    input logic             [  SLOTS-1:0][COUNT_W-1:0] line_count_q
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
  // Release against a lookup or an allocation on one line
  // ===========================================================================
  // Releases reach the counts from the bank's release register
  c_release_hit_one_line :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_take && hit && released(
      release_q, local_slot_s1
  ));

  // A line is free only once its count reads zero, so the earliest allocation
  // of a released line is in the cycle after the release register applies it
  c_release_then_alloc_one_line :
  cover property (@(posedge clk) disable iff (!rst_n) alloc && released(
      $past(release_q), local_slot_s1
  ));

  // ===========================================================================
  // Error fills
  // ===========================================================================
  c_error_fill_refs_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_valid && fill_error && (line_count_q[fill_slot] != '0));

  c_error_fill_hit_one_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_valid && fill_error && lookup_take && hit && (local_slot_s1 == fill_slot));

endmodule

bind bat_tag_bank bat_tag_bank_cov #(.SLOTS(SLOTS)) u_bat_tag_bank_cov (.*);
