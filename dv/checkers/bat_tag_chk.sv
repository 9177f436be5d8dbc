// =============================================================================
// bat_tag_chk.sv: tag unit handshake, order and reference checks
// =============================================================================

module bat_tag_chk
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter  int CACHE_LINES = 8192,
    parameter  int WINDOW      = 1024,
    parameter  int PIX_PER_CLK = 2,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           walk_tag_valid,
    input logic                           tag_walk_ready,
    input bat_pair_t    [ PAIR_LANES-1:0] walk_tag_pair,
    input logic                           tag_axi_miss_valid,
    input logic                           axi_tag_miss_ready,
    input bat_miss_t                      tag_axi_miss,
    input logic                           tag_filter_req_valid,
    input logic                           filter_tag_req_ready,
    input bat_request_t [ PAIR_LANES-1:0] tag_filter_req,
    input logic                           frame_accept,
    input logic                           drained,
    input logic         [  TAG_BANKS-1:0] bank_alloc,
    input logic         [  TAG_BANKS-1:0] bank_miss_valid,
    input logic                           unit_idle,
    input logic         [     MISS_W-1:0] newest,
    input logic         [     MISS_W-1:0] frontier,
    input logic         [CACHE_LINES-1:0] line_pending,
    input logic         [  TAG_BANKS-1:0] bank_refs_none,
    input logic                           samp_blocked
);

  localparam int LINE_W = $clog2(CACHE_LINES);

  typedef bat_request_t [PAIR_LANES-1:0] group_t;
  typedef logic [PAIR_LANES-1:0][NUM_LANES-1:0] group_lanes_t;

  logic counts_zero_q;

  // Properties read the ports directly, as the simulator does not always
  // refresh a checker's own nets before it samples them
  function automatic logic frontier_passed(logic [MISS_W-1:0] done, logic [MISS_W-1:0] needed);
    logic [MISS_W-1:0] lead;
    lead = done - needed;
    return !lead[MISS_W-1];
  endfunction

  function automatic group_lanes_t lanes_used(group_t group);
    for (int pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lanes_used[pair_lane][lane] = group[pair_lane].lane[lane].valid;
      end
    end
  endfunction

  function automatic group_lanes_t lanes_released(group_t group);
    for (int pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin
      lanes_released[pair_lane] = group[pair_lane].release_lane;
    end
  endfunction

  function automatic group_lanes_t lanes_unfilled(group_t group, logic [CACHE_LINES-1:0] pending);
    for (int pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lanes_unfilled[pair_lane][lane] = group[pair_lane].lane[lane].valid
            && pending[group[pair_lane].lane[lane].slot[LINE_W-1:0]];
      end
    end
  endfunction

  // Lanes of a group differ only in pix_valid, xpair, slots and samples
  function automatic logic group_differs(group_t group);
    group_differs = 1'b0;
    for (int pair_lane = 1; pair_lane < PAIR_LANES; pair_lane++) begin
      if ({group[pair_lane].epoch, group[pair_lane].last_of_band, group[pair_lane].empty,
           group[pair_lane].band, group[pair_lane].line, group[pair_lane].miss_seq}
          != {group[0].epoch, group[0].last_of_band, group[0].empty, group[0].band,
              group[0].line, group[0].miss_seq}) begin
        group_differs = 1'b1;
      end
    end
  endfunction

  // One pixel per clock keeps slot 1 empty
  function automatic logic slot_one_used(group_t group);
    slot_one_used = 1'b0;
    for (int pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin
      if (PIX_PER_CLK == 1 && (group[pair_lane].samp[1] != '0
          || group[pair_lane].pix_valid == 2'b11)) begin
        slot_one_used = 1'b1;
      end
    end
  endfunction

  // The held references are checked once per idle period, in its second cycle
  logic [1:0] idle_run_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !unit_idle) begin
      idle_run_q <= '0;
    end else if (idle_run_q != 2'd3) begin
      idle_run_q <= idle_run_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (unit_idle && idle_run_q == 2'd1) begin
      counts_zero_q <= (bank_refs_none == '1);
    end
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_pair_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_tag_valid && !tag_walk_ready |=> walk_tag_valid && $stable(
      walk_tag_pair
  ));

  a_miss_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_axi_miss_valid && !axi_tag_miss_ready |=> tag_axi_miss_valid && $stable(
      tag_axi_miss
  ));

  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_filter_req_valid && !filter_tag_req_ready
      |=> tag_filter_req_valid && $stable(
      tag_filter_req
  ));

  a_miss_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_axi_miss_valid |-> tag_axi_miss.addr[5:0] == '0);

  // ===========================================================================
  // Frontier
  // ===========================================================================
  a_request_after_frontier :
  assert property (@(posedge clk) disable iff (!rst_n) tag_filter_req_valid |-> frontier_passed(
      frontier, tag_filter_req[0].miss_seq
  ));

  // Properties name only these flags, so the simulator samples no copy of
  // the pending bits, whose copy the optimised build misaligned
  logic request_filled  /* verilator public_flat_rd */;
  logic none_pending  /* verilator public_flat_rd */;

  assign request_filled = (lanes_unfilled(tag_filter_req, line_pending) == '0);
  assign none_pending   = (line_pending == '0);

  // A popped request finds every line it names filled
  a_request_lines_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_filter_req_valid && filter_tag_req_ready |-> request_filled);

  a_frontier_behind_newest :
  assert property (@(posedge clk) disable iff (!rst_n) (newest - frontier) <= MISS_W'(WINDOW));

  // ===========================================================================
  // Lane runs
  // ===========================================================================
  a_release_used_lane :
  assert property (@(posedge clk) disable iff (!rst_n) tag_filter_req_valid |-> (lanes_released(
      tag_filter_req
  ) & ~lanes_used(
      tag_filter_req
  )) == '0);

  a_band_end_releases_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_filter_req_valid && tag_filter_req[0].last_of_band |-> lanes_released(
      tag_filter_req
  ) == lanes_used(
      tag_filter_req
  ));

  a_empty_has_no_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_filter_req_valid && tag_filter_req[0].empty |-> lanes_used(
      tag_filter_req
  ) == '0);

  a_group_shares_flags :
  assert property (@(posedge clk) disable iff (!rst_n) tag_filter_req_valid |-> !group_differs(
      tag_filter_req
  ));

  a_single_pixel_in_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_n) tag_filter_req_valid |-> !slot_one_used(
      tag_filter_req
  ));

  a_frame_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) frame_accept |-> drained);

  // The miss address is formed from the buffer latched at the frame start, so
  // no miss may wait for its number or sit in a bank queue at that point
  a_frame_no_miss_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame_accept |-> bank_alloc == '0 && bank_miss_valid == '0);

  // Every reference taken has been returned once the unit has been idle for
  // the cycle that applies the last release, and the scan takes one more
  a_idle_counts_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    unit_idle && idle_run_q == 2'd2 |-> counts_zero_q);

  a_idle_nothing_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    unit_idle && idle_run_q == 2'd2 && newest == frontier |-> none_pending);

  // ===========================================================================
  // Full request queue
  // ===========================================================================
  // A mapped request that the banks would take waits for room in the sample
  // queue, which holds every request past the mapper
  c_samp_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) samp_blocked);

endmodule

bind bat_tag bat_tag_chk #(
    .CACHE_LINES(CACHE_LINES),
    .WINDOW     (WINDOW),
    .PIX_PER_CLK(PIX_PER_CLK)
) u_bat_tag_chk (
    .clk(clk),
    .rst_n(rst_n),
    .walk_tag_valid(walk_tag_valid),
    .tag_walk_ready(tag_walk_ready),
    .walk_tag_pair(walk_tag_pair),
    .tag_axi_miss_valid(tag_axi_miss_valid),
    .axi_tag_miss_ready(axi_tag_miss_ready),
    .tag_axi_miss(tag_axi_miss),
    .tag_filter_req_valid(tag_filter_req_valid),
    .filter_tag_req_ready(filter_tag_req_ready),
    .tag_filter_req(tag_filter_req),
    .frame_accept(frame_accept),
    .drained(drained),
    .bank_alloc(alloc),
    .bank_miss_valid(bank_miss_valid),
    .unit_idle(unit_idle),
    .newest(newest),
    .frontier(frontier),
    .line_pending({
      g_bank[3].u_bank.line_pending_q,
      g_bank[2].u_bank.line_pending_q,
      g_bank[1].u_bank.line_pending_q,
      g_bank[0].u_bank.line_pending_q
    }),
    .bank_refs_none({
      g_bank[3].u_bank.u_bat_tag_bank_chk.refs_none,
      g_bank[2].u_bank.u_bat_tag_bank_chk.refs_none,
      g_bank[1].u_bank.u_bat_tag_bank_chk.refs_none,
      g_bank[0].u_bank.u_bat_tag_bank_chk.refs_none
    }),
    .samp_blocked(mapped_valid && jobs_ready && !samp_ready)
);
