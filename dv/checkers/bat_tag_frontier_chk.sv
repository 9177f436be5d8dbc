// =============================================================================
// bat_tag_frontier_chk.sv: miss window and frontier checks
// =============================================================================

module bat_tag_frontier_chk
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

  // Misses numbered after newest, one per allocating bank
  function automatic logic [WINDOW-1:0] alloc_map_of(logic [INDEX_W-1:0] last,
                                                     logic [ALLOC_W-1:0] count);
    logic [WINDOW-1:0] map;
    map = '0;
    for (int rank = 0; rank < TAG_BANKS; rank++) begin
      if (ALLOC_W'(rank) < count) begin
        map[last+INDEX_W'(rank+1)] = 1'b1;
      end
    end
    return map;
  endfunction

  // Places of the misses after start, up to and including start + span. The
  // run of ones is rotated into place with word-wide shifts, because a loop
  // over every place was the largest single cost of a tag unit simulation.
  function automatic logic [WINDOW-1:0] span_map_of(logic [INDEX_W-1:0] start,
                                                    logic [MISS_W-1:0] span);
    logic [  WINDOW-1:0] run;
    logic [2*WINDOW-1:0] doubled;
    run = (span >= MISS_W'(WINDOW)) ? '1 : ((WINDOW'(1) << span) - WINDOW'(1));
    doubled = {run, run} << (start + INDEX_W'(1));
    return doubled[2*WINDOW-1:WINDOW];
  endfunction

  // ===========================================================================
  // Outstanding misses
  // ===========================================================================
  logic [WINDOW-1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= (outstanding_q & ~(fill_valid ? (WINDOW'(1) << fill_index) : '0))
          | alloc_map_of(newest[INDEX_W-1:0], alloc_count);
    end
  end

  // ===========================================================================
  // Inputs
  // ===========================================================================
  // The banks register their allocations, so the window was tested a cycle
  // before the numbers are given
  a_alloc_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_count != '0 |-> $past(window_open));

  a_fill_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> outstanding_q[fill_index]);

  // ===========================================================================
  // Window and completion map
  // ===========================================================================
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) newest - frontier_q <= MISS_W'(WINDOW));

  a_alloc_fresh_index :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_map_of(
      newest[INDEX_W-1:0], alloc_count
  ) & outstanding_q) == '0);

  logic [WINDOW-1:0] window_map;

  assign window_map = span_map_of(frontier_q[INDEX_W-1:0], newest - frontier_q);

  a_done_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_q & window_map) == (~outstanding_q & window_map));

  a_clear_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((done_q | outstanding_q) & ~window_map) == '0);

  // The misses the frontier stepped over had all been filled
  logic [MISS_W-1:0] frontier_last;
  logic [WINDOW-1:0] outstanding_last;
  logic step_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_on <= 1'b0;
    end else begin
      step_on <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    frontier_last    <= frontier_q;
    outstanding_last <= outstanding_q;
  end

  // ===========================================================================
  // Full window
  // ===========================================================================
  // A run given +window_full must hold the window at its limit for 1,000
  // cycles in all, counting every cycle with fewer than two cycles of bank
  // allocations left before the window size.
  localparam int FULL_LEVEL = WINDOW - 2 * TAG_BANKS;
  localparam int FULL_CYCLES = 1000;

  logic [MISS_W-1:0] in_flight;
  logic [MISS_W-1:0] in_flight_max_q;
  logic [      31:0] full_cycles_q;

  assign in_flight = newest - frontier_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_max_q <= '0;
      full_cycles_q   <= '0;
    end else begin
      if (in_flight > in_flight_max_q) begin
        in_flight_max_q <= in_flight;
      end
      if (in_flight >= MISS_W'(FULL_LEVEL)) begin
        full_cycles_q <= full_cycles_q + 32'd1;
      end
    end
  end

  final begin
    if ($test$plusargs("window_full")) begin
      $display("tag frontier: %0d cycles at %0d or more misses in flight, at most %0d of %0d",
               full_cycles_q, FULL_LEVEL, in_flight_max_q, WINDOW);
      if (full_cycles_q < FULL_CYCLES) begin
        $error("window held full for %0d cycles, below %0d", full_cycles_q, FULL_CYCLES);
      end
    end
  end

  a_frontier_below_open_miss :
  assert property (@(posedge clk) disable iff (!rst_n) step_on |-> (span_map_of(
      frontier_last[INDEX_W-1:0], frontier_q - frontier_last
  ) & outstanding_last) == '0);

endmodule

bind bat_tag_frontier bat_tag_frontier_chk #(
    .WINDOW(WINDOW)
) u_bat_tag_frontier_chk (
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
