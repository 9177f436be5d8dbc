// =============================================================================
// bat_tag_chk.sv: tag unit handshake, order and reference checks
// =============================================================================

module bat_tag_chk
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter int CACHE_LINES = 8192,
    parameter int WINDOW      = 1024
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        walk_tag_valid,
    input logic                                        tag_walk_ready,
    input bat_pair_t                                   walk_tag_pair,
    input logic                                        tag_axi_miss_valid,
    input logic                                        axi_tag_miss_ready,
    input bat_miss_t                                   tag_axi_miss,
    input logic                                        tag_filter_req_valid,
    input logic                                        filter_tag_req_ready,
    input bat_request_t                                tag_filter_req,
    input logic                                        frame_accept,
    input logic                                        drained,
    input logic                                        unit_idle,
    input logic         [     MISS_W-1:0]              newest,
    input logic         [     MISS_W-1:0]              frontier,
    input logic         [CACHE_LINES-1:0]              line_pending,
    input logic         [CACHE_LINES-1:0][COUNT_W-1:0] line_count
);

  localparam int LINE_W = $clog2(CACHE_LINES);

  logic counts_zero_q;

  // Properties read the ports directly, as the simulator does not always
  // refresh a checker's own nets before it samples them
  function automatic logic frontier_passed(logic [MISS_W-1:0] done, logic [MISS_W-1:0] needed);
    logic [MISS_W-1:0] lead;
    lead = done - needed;
    return !lead[MISS_W-1];
  endfunction

  function automatic logic [NUM_LANES-1:0] lanes_used(bat_request_t request);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lanes_used[lane] = request.lane[lane].valid;
    end
  endfunction

  function automatic logic [NUM_LANES-1:0] lanes_unfilled(bat_request_t request,
                                                          logic [CACHE_LINES-1:0] pending);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lanes_unfilled[lane] = request.lane[lane].valid
          && pending[request.lane[lane].slot[LINE_W-1:0]];
    end
  endfunction

  // The count scan walks every line, so it runs once per idle period, in its
  // second cycle, which keeps the simulation fast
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
      counts_zero_q <= 1'b1;
      for (int line = 0; line < CACHE_LINES; line++) begin
        if (line_count[line] != '0) begin
          counts_zero_q <= 1'b0;
        end
      end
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
      frontier, tag_filter_req.miss_seq
  ));

  // A popped request finds every line it names filled
  a_request_lines_filled :
  assert property (@(posedge clk) disable iff (!rst_n) tag_filter_req_valid && filter_tag_req_ready
      |-> lanes_unfilled(
      tag_filter_req, line_pending
  ) == '0);

  a_frontier_behind_newest :
  assert property (@(posedge clk) disable iff (!rst_n) (newest - frontier) <= MISS_W'(WINDOW));

  // ===========================================================================
  // Lane runs
  // ===========================================================================
  a_release_used_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_filter_req_valid |-> (tag_filter_req.release_lane & ~lanes_used(
      tag_filter_req
  )) == '0);

  a_band_end_releases_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_filter_req_valid && tag_filter_req.last_of_band |-> tag_filter_req.release_lane == lanes_used(
      tag_filter_req
  ));

  a_empty_has_no_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_filter_req_valid && tag_filter_req.empty |-> lanes_used(
      tag_filter_req
  ) == '0);

  a_frame_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) frame_accept |-> drained);

  // Every reference taken has been returned once the unit has been idle for
  // the cycle that applies the last release, and the scan takes one more
  a_idle_counts_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    unit_idle && idle_run_q == 2'd2 |-> counts_zero_q);

  a_idle_nothing_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    unit_idle && idle_run_q == 2'd2 && newest == frontier |-> line_pending == '0);

endmodule

bind bat_tag bat_tag_chk #(
    .CACHE_LINES(CACHE_LINES),
    .WINDOW     (WINDOW)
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
    .unit_idle(unit_idle),
    .newest(newest),
    .frontier(frontier),
    .line_pending({
      g_bank[3].u_bank.line_pending_q,
      g_bank[2].u_bank.line_pending_q,
      g_bank[1].u_bank.line_pending_q,
      g_bank[0].u_bank.line_pending_q
    }),
    .line_count({
      g_bank[3].u_bank.line_count_q,
      g_bank[2].u_bank.line_count_q,
      g_bank[1].u_bank.line_count_q,
      g_bank[0].u_bank.line_count_q
    })
);
