// =============================================================================
// bat_tag_frontier_formal.sv: miss window and frontier properties
// =============================================================================

module bat_tag_frontier_formal
  import bat_pkg::*;
#(
    parameter  int WINDOW  = 1024,
    localparam int ALLOC_W = $clog2(TAG_BANKS + 1),
    localparam int INDEX_W = $clog2(WINDOW)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ALLOC_W-1:0] alloc_count,
    input logic               fill_valid,
    input logic [INDEX_W-1:0] fill_index,
    input logic [ MISS_W-1:0] newest,
    input logic [ MISS_W-1:0] frontier_q,
    input logic               window_open,
    input logic [ WINDOW-1:0] done_q
);

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  // The proof starts from an arbitrary state, so the initial value here only
  // selects the reset cycle and is not relied on by the design.
  logic first_q = 1'b1;
  logic checks_on;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (first_q != rst_n);
  end

  assign checks_on = !first_q;

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Banks allocate only while the window is open, and a fill answers a miss
  // that is still outstanding. The outstanding map is kept here from
  // allocations and fills alone.
  logic [ WINDOW-1:0] outstanding_q;
  logic [ WINDOW-1:0] alloc_map;
  logic [INDEX_W-1:0] newest_index;

  assign newest_index = newest[INDEX_W-1:0];

  always_comb begin
    alloc_map = '0;
    for (int rank = 0; rank < TAG_BANKS; rank++) begin
      if (ALLOC_W'(rank) < alloc_count) begin
        alloc_map[newest_index+INDEX_W'(rank+1)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= (outstanding_q & ~(fill_valid ? (WINDOW'(1) << fill_index) : '0))
          | alloc_map;
    end
  end

  // The banks register their allocations, so the numbers of a cycle belong
  // to decisions made under the window test of the cycle before
  logic window_open_last_q;

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      window_open_last_q <= 1'b0;
    end else begin
      window_open_last_q <= window_open;
    end
  end

  always_comb begin
    assume (!checks_on || alloc_count == '0 || window_open_last_q);
  end

  always_comb begin
    assume (!checks_on || !fill_valid || outstanding_q[fill_index]);
  end

  // ===========================================================================
  // Window
  // ===========================================================================
  always_comb begin
    a_window_bound : assert (!checks_on || newest - frontier_q <= MISS_W'(WINDOW));
  end

  // A new miss never shares its bitmap place with a miss still outstanding
  always_comb begin
    a_alloc_fresh_index : assert (!checks_on || (alloc_map & outstanding_q) == '0);
  end

  // ===========================================================================
  // Completion map
  // ===========================================================================
  // Inside the window the map holds exactly the filled misses, and outside it
  // nothing is set. These also make the window properties inductive.
  logic [MISS_W-1:0] in_flight;

  assign in_flight = newest - frontier_q;

  for (genvar index = 0; index < WINDOW; index++) begin : g_map
    logic [INDEX_W-1:0] offset;
    logic in_window;

    assign offset = INDEX_W'(index) - frontier_q[INDEX_W-1:0] - INDEX_W'(1);
    assign in_window = MISS_W'(offset) < in_flight;

    always_comb begin
      a_done_inside : assert (!checks_on || !in_window || done_q[index] == !outstanding_q[index]);
    end

    always_comb begin
      a_clear_outside :
      assert (!checks_on || in_window || (!done_q[index] && !outstanding_q[index]));
    end
  end

  // ===========================================================================
  // Watched miss
  // ===========================================================================
  // One miss number, chosen by the solver at the start, is followed from its
  // allocation to its fill. The frontier stays below it until then.
  logic [MISS_W-1:0] watch_seq;
  logic watch_alloc_q;
  logic watch_fill_q;
  logic watch_open;

  always_ff @(posedge clk) watch_seq <= watch_seq;

  assign watch_open = watch_alloc_q && !watch_fill_q;

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      watch_alloc_q <= 1'b0;
      watch_fill_q  <= 1'b0;
    end else begin
      if (watch_seq - newest - MISS_W'(1) < MISS_W'(alloc_count)) begin
        watch_alloc_q <= 1'b1;
      end
      if (watch_open && fill_valid && fill_index == watch_seq[INDEX_W-1:0]) begin
        watch_fill_q <= 1'b1;
      end
    end
  end

  always_comb begin
    a_open_miss_outstanding :
    assert (!checks_on || !watch_open || outstanding_q[watch_seq[INDEX_W-1:0]]);
  end

  always_comb begin
    a_frontier_below_open_miss :
    assert (!checks_on || !watch_open || watch_seq - frontier_q - MISS_W'(1) < newest - frontier_q);
  end

endmodule

bind bat_tag_frontier bat_tag_frontier_formal #(
    .WINDOW(WINDOW)
) u_bat_tag_frontier_formal (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_count(alloc_count),
    .fill_valid (fill_valid),
    .fill_index (fill_index),
    .newest     (newest_q),
    .frontier_q (frontier_q),
    .window_open(window_open),
    .done_q     (done_q)
);
