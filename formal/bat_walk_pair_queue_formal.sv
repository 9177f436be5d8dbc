// =============================================================================
// bat_walk_pair_queue_formal.sv: pair queue order and count properties
// =============================================================================

module bat_walk_pair_queue_formal #(
    parameter  int TAG_BITS   = 8,
    parameter  int COORD_BITS = 8,
    parameter  int FADE_BITS  = 8,
    parameter  int DEPTH      = 16,
    localparam int COUNT_W    = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tag_write,
    input logic [  TAG_BITS-1:0] tag_data,
    input logic                  coord_write,
    input logic [COORD_BITS-1:0] coord_data,
    input logic                  push_valid,
    input logic [ FADE_BITS-1:0] fade_data,
    input logic                  pop_valid,
    input logic                  pop_ready,
    input logic [  TAG_BITS-1:0] pop_tag,
    input logic [COORD_BITS-1:0] pop_coord,
    input logic [ FADE_BITS-1:0] pop_fade,
    input logic [   COUNT_W-1:0] count
);

  localparam int OPEN_W = COUNT_W + 2;

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  logic first_q = 1'b1;
  logic checks_on;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (first_q != rst_n);
  end

  assign checks_on = !first_q;

  logic pop_fire;

  assign pop_fire = pop_valid && pop_ready;

  // ===========================================================================
  // Writer
  // ===========================================================================
  // Entries tagged without coordinates, with coordinates and not pushed, and
  // pushed and not popped, counted from the inputs alone
  logic [COUNT_W-1:0] tag_lead_q;
  logic [COUNT_W-1:0] coord_lead_q;
  logic [COUNT_W-1:0] held_q;
  logic [ OPEN_W-1:0] open;

  assign open = OPEN_W'(tag_lead_q) + OPEN_W'(coord_lead_q) + OPEN_W'(held_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_lead_q   <= '0;
      coord_lead_q <= '0;
      held_q       <= '0;
    end else begin
      tag_lead_q   <= tag_lead_q + COUNT_W'(tag_write) - COUNT_W'(coord_write);
      coord_lead_q <= coord_lead_q + COUNT_W'(coord_write) - COUNT_W'(push_valid);
      held_q       <= held_q + COUNT_W'(push_valid) - COUNT_W'(pop_fire);
    end
  end

  always_comb begin
    if (checks_on) begin
      assume (!tag_write || (open + OPEN_W'(1) <= OPEN_W'(DEPTH) + OPEN_W'(pop_fire)));
      assume (!coord_write || tag_write || (tag_lead_q != '0));
      assume (!push_valid || coord_write || (coord_lead_q != '0));
    end
  end

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  always_comb begin
    a_open_range : assert (!checks_on || open <= OPEN_W'(DEPTH));
  end

  always_comb begin
    a_count_held : assert (!checks_on || count == held_q);
  end

  always_comb begin
    a_valid_not_empty : assert (!checks_on || pop_valid == (count != '0));
  end

  // ===========================================================================
  // Watched entry
  // ===========================================================================
  // One tag write, chosen freely, is followed to its pop. For each of its
  // later fields and for the pop, the entries ahead of it that still wait
  // for the same step are counted down, and the step that finds none ahead
  // is its own.
  // Left undriven, so the solver sets it freely at every step
  logic                  watch_pick;
  logic                  watch_q;
  logic                  watch_start;
  logic [  TAG_BITS-1:0] watch_tag_q;
  logic                  watch_coord_q;
  logic [   COUNT_W-1:0] watch_coord_ahead_q;
  logic [COORD_BITS-1:0] watch_coord_data_q;
  logic                  watch_pushed_q;
  logic [   COUNT_W-1:0] watch_push_ahead_q;
  logic [ FADE_BITS-1:0] watch_fade_q;
  logic [   COUNT_W-1:0] watch_pop_ahead_q;
  logic                  watch_pop;
  logic [   COUNT_W-1:0] start_push_ahead;

  assign watch_start = checks_on && !watch_q && watch_pick && tag_write;
  assign watch_pop = watch_q && pop_fire && (watch_pop_ahead_q == '0);
  assign start_push_ahead = tag_lead_q + coord_lead_q;

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      watch_q <= 1'b0;
    end else if (watch_start) begin
      watch_q             <= 1'b1;
      watch_tag_q         <= tag_data;
      watch_pop_ahead_q   <= COUNT_W'(open) - COUNT_W'(pop_fire);

      watch_coord_q       <= coord_write && (tag_lead_q == '0);
      watch_coord_ahead_q <= tag_lead_q - COUNT_W'(coord_write);
      watch_coord_data_q  <= coord_data;

      watch_pushed_q      <= push_valid && (start_push_ahead == '0);
      watch_push_ahead_q  <= start_push_ahead - COUNT_W'(push_valid);
      watch_fade_q        <= fade_data;
    end else if (watch_q) begin
      if (pop_fire) begin
        watch_q           <= (watch_pop_ahead_q != '0);
        watch_pop_ahead_q <= watch_pop_ahead_q - COUNT_W'(1);
      end

      if (coord_write && !watch_coord_q) begin
        watch_coord_q       <= (watch_coord_ahead_q == '0);
        watch_coord_ahead_q <= watch_coord_ahead_q - COUNT_W'(1);
        watch_coord_data_q  <= coord_data;
      end

      if (push_valid && !watch_pushed_q) begin
        watch_pushed_q     <= (watch_push_ahead_q == '0);
        watch_push_ahead_q <= watch_push_ahead_q - COUNT_W'(1);
        watch_fade_q       <= fade_data;
      end
    end
  end

  // Place of the watched entry among the held ones
  always_comb begin
    a_watch_pop_ahead : assert (!checks_on || !watch_q || watch_pop_ahead_q < open);
  end

  always_comb begin
    a_watch_visible :
    assert (!checks_on || !watch_q || (watch_pushed_q == (watch_pop_ahead_q < count)));
  end

  always_comb begin
    a_watch_coord_ahead :
    assert (!checks_on || !watch_q || watch_coord_q || (watch_coord_ahead_q < tag_lead_q));
  end

  always_comb begin
    a_watch_push_ahead :
    assert (!checks_on || !watch_q || watch_pushed_q
            || (watch_push_ahead_q < tag_lead_q + coord_lead_q));
  end

  always_comb begin
    a_watch_pushed_coord : assert (!checks_on || !watch_q || !watch_pushed_q || watch_coord_q);
  end

  always_comb begin
    a_watch_coord_first :
    assert (!checks_on || !watch_q || watch_pushed_q || !watch_coord_q
            || (watch_push_ahead_q < coord_lead_q));
  end

  // Fields at its pop
  always_comb begin
    a_watch_tag : assert (!checks_on || !watch_pop || pop_tag == watch_tag_q);
  end

  always_comb begin
    a_watch_coord : assert (!checks_on || !watch_pop || pop_coord == watch_coord_data_q);
  end

  always_comb begin
    a_watch_fade : assert (!checks_on || !watch_pop || pop_fade == watch_fade_q);
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // The queue fills, and a watched entry whose three fields came in three
  // different cycles leaves after a full queue
  logic full_seen_q;
  logic watch_split_q;

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_split_q <= !(coord_write && (tag_lead_q == '0));
    end else if (push_valid && !watch_pushed_q && (watch_push_ahead_q == '0) && coord_write
                 && !watch_coord_q && (watch_coord_ahead_q == '0)) begin
      watch_split_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      full_seen_q <= 1'b0;
    end else if (count == COUNT_W'(DEPTH)) begin
      full_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (checks_on) begin
      c_full : cover (count == COUNT_W'(DEPTH));
      c_watch_split_after_full : cover (watch_pop && full_seen_q && watch_split_q);
    end
  end

endmodule

bind bat_walk_pair_queue bat_walk_pair_queue_formal #(
    .TAG_BITS  (TAG_BITS),
    .COORD_BITS(COORD_BITS),
    .FADE_BITS (FADE_BITS),
    .DEPTH     (DEPTH)
) u_bat_walk_pair_queue_formal (
    .clk        (clk),
    .rst_n      (rst_n),
    .tag_write  (tag_write),
    .tag_data   (tag_data),
    .coord_write(coord_write),
    .coord_data (coord_data),
    .push_valid (push_valid),
    .fade_data  (fade_data),
    .pop_valid  (pop_valid),
    .pop_ready  (pop_ready),
    .pop_tag    (pop_tag),
    .pop_coord  (pop_coord),
    .pop_fade   (pop_fade),
    .count      (count)
);
