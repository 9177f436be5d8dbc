// =============================================================================
// bat_walk_column_queue_formal.sv: column queue order and count properties
// =============================================================================

module bat_walk_column_queue_formal
  import bat_pkg::*;
  import bat_walk_pkg::*;
#(
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               flush,
    input logic                               tag_write,
    input bat_walk_column_tag_t               tag_data,
    input logic                               corner_write,
    input logic                               corner_row,
    input logic                 [        1:0] corner_channel,
    input bat_corner_t                        corner_data,
    input logic                               push_valid,
    input logic                               pop_valid,
    input logic                               pop_ready,
    input bat_walk_column_t                   pop_column,
    input logic                 [COUNT_W-1:0] count,
    input logic                 [COUNT_W-1:0] reserved,

    // Queue state, read by the induction lemmas only
    input logic                 [PTR_W-1:0]                                    tag_ptr_q,
    input logic                 [PTR_W-1:0]                                    corner_ptr_q,
    input logic                 [PTR_W-1:0]                                    pop_ptr_q,
    input bat_walk_column_tag_t [DEPTH-1:0]                                    tag_q,
    input bat_corner_t          [DEPTH-1:0][CORNER_ROWS-1:0][NUM_CHANNELS-1:0] corner_q
);

  localparam int OPEN_W = COUNT_W + 1;
  localparam int FIELDS = CORNER_ROWS * NUM_CHANNELS;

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
  // Entries tagged and not pushed, and pushed and not popped, counted from
  // the inputs alone, and the corner fields written to the oldest entry not
  // yet pushed
  logic [COUNT_W-1:0] tag_lead_q;
  logic [COUNT_W-1:0] held_q;
  logic [ OPEN_W-1:0] open;
  logic [ FIELDS-1:0] fill_mask_q;
  logic [ FIELDS-1:0] write_mask;
  logic [ FIELDS-1:0] fill_mask;

  assign open = OPEN_W'(tag_lead_q) + OPEN_W'(held_q);

  always_comb begin
    write_mask = '0;
    for (int row = 0; row < CORNER_ROWS; row++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (corner_write && (corner_row == 1'(row)) && (corner_channel == 2'(channel))) begin
          write_mask[NUM_CHANNELS*row+channel] = 1'b1;
        end
      end
    end
    fill_mask = fill_mask_q | write_mask;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_lead_q  <= '0;
      held_q      <= '0;
      fill_mask_q <= '0;
    end else begin
      tag_lead_q  <= tag_lead_q + COUNT_W'(tag_write) - COUNT_W'(push_valid);
      held_q      <= held_q + COUNT_W'(push_valid) - COUNT_W'(pop_fire);
      fill_mask_q <= push_valid ? '0 : fill_mask;
    end
  end

  always_comb begin
    if (checks_on) begin
      assume (!flush || (!tag_write && !corner_write && !push_valid));
      assume (!tag_write || (open + OPEN_W'(1) <= OPEN_W'(DEPTH) + OPEN_W'(pop_fire)));
      assume (!corner_write || tag_write || (tag_lead_q != '0));
      assume (!corner_write || (corner_channel < 2'(NUM_CHANNELS)));
      assume (!push_valid || tag_write || (tag_lead_q != '0));
      assume (!push_valid || (&fill_mask));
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
    a_reserved_open : assert (!checks_on || OPEN_W'(reserved) == open);
  end

  always_comb begin
    a_fill_idle : assert (!checks_on || (tag_lead_q != '0) || (fill_mask_q == '0));
  end

  always_comb begin
    a_valid_not_empty : assert (!checks_on || pop_valid == (count != '0));
  end

  // ===========================================================================
  // Watched entry
  // ===========================================================================
  // One tag write, chosen freely, is followed to its pop or a flush. Corner
  // writes and the push reach it once no entry tagged before it waits for
  // its push, and it pops once no pushed entry is ahead of it.
  // Left undriven, so the solver sets it freely at every step
  logic                                                     watch_pick;
  logic                                                     watch_q;
  logic                                                     watch_start;
  bat_walk_column_tag_t                                     watch_tag_q;
  logic                                                     watch_pushed_q;
  logic                 [    COUNT_W-1:0]                   watch_push_ahead_q;
  logic                 [    COUNT_W-1:0]                   watch_pop_ahead_q;
  logic                 [     FIELDS-1:0]                   watch_mask_q;
  bat_corner_t          [CORNER_ROWS-1:0][NUM_CHANNELS-1:0] watch_corner_q;
  logic                                                     watch_filling;
  logic                                                     watch_pop;

  assign watch_start = checks_on && !watch_q && watch_pick && tag_write && !flush;
  assign watch_filling = watch_start ? (tag_lead_q == '0) :
                         (watch_q && !watch_pushed_q && (watch_push_ahead_q == '0));
  assign watch_pop = watch_q && pop_fire && (watch_pop_ahead_q == '0);

  always_ff @(posedge clk) begin
    if (!checks_on || flush) begin
      watch_q <= 1'b0;
    end else if (watch_start) begin
      watch_q            <= 1'b1;
      watch_tag_q        <= tag_data;
      watch_pop_ahead_q  <= COUNT_W'(open) - COUNT_W'(pop_fire);
      watch_pushed_q     <= push_valid && (tag_lead_q == '0);
      watch_push_ahead_q <= tag_lead_q - COUNT_W'(push_valid);
    end else if (watch_q) begin
      if (pop_fire) begin
        watch_q           <= (watch_pop_ahead_q != '0);
        watch_pop_ahead_q <= watch_pop_ahead_q - COUNT_W'(1);
      end

      if (push_valid && !watch_pushed_q) begin
        watch_pushed_q     <= (watch_push_ahead_q == '0);
        watch_push_ahead_q <= watch_push_ahead_q - COUNT_W'(1);
      end
    end
  end

  // Corner fields as last written while it was the entry in filling
  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_mask_q <= '0;
    end
    if (corner_write && watch_filling) begin
      watch_corner_q[corner_row][corner_channel] <= corner_data;
      watch_mask_q <= (watch_start ? '0 : watch_mask_q) | write_mask;
    end
  end

  // Place of the watched entry among the reserved ones
  always_comb begin
    a_watch_pop_ahead : assert (!checks_on || !watch_q || watch_pop_ahead_q < open);
  end

  always_comb begin
    a_watch_visible :
    assert (!checks_on || !watch_q || (watch_pushed_q == (watch_pop_ahead_q < count)));
  end

  always_comb begin
    a_watch_push_ahead :
    assert (!checks_on || !watch_q || watch_pushed_q || (watch_push_ahead_q < tag_lead_q));
  end

  always_comb begin
    a_watch_mask :
    assert (!checks_on || !watch_q || !watch_filling || (watch_mask_q == fill_mask_q));
  end

  always_comb begin
    a_watch_mask_waiting :
    assert (!checks_on || !watch_q || watch_pushed_q || watch_filling || (watch_mask_q == '0));
  end

  always_comb begin
    a_watch_filled : assert (!checks_on || !watch_q || !watch_pushed_q || (&watch_mask_q));
  end

  always_comb begin
    a_watch_pop_split :
    assert (!checks_on || !watch_q || watch_pushed_q
            || (watch_pop_ahead_q == count + watch_push_ahead_q));
  end

  // ===========================================================================
  // Induction lemmas
  // ===========================================================================
  // Pointers as placed by the counts, and the watched entry's storage
  function automatic logic [PTR_W-1:0] slot_after(logic [PTR_W-1:0] base,
                                                  logic [COUNT_W-1:0] ahead);
    logic [COUNT_W:0] sum;
    sum = (COUNT_W + 1)'(base) + (COUNT_W + 1)'(ahead);
    if (sum >= (COUNT_W + 1)'(DEPTH)) begin
      sum = sum - (COUNT_W + 1)'(DEPTH);
    end
    return sum[PTR_W-1:0];
  endfunction

  logic [PTR_W-1:0] watch_slot;

  assign watch_slot = slot_after(pop_ptr_q, watch_pop_ahead_q);

  always_comb begin
    a_inv_pop_ptr : assert (!checks_on || (PTR_W + 1)'(pop_ptr_q) < (PTR_W + 1)'(DEPTH));
  end

  always_comb begin
    a_inv_tag_ptr : assert (!checks_on || tag_ptr_q == slot_after(pop_ptr_q, reserved));
  end

  always_comb begin
    a_inv_corner_ptr : assert (!checks_on || corner_ptr_q == slot_after(pop_ptr_q, count));
  end

  always_comb begin
    a_inv_watch_tag : assert (!checks_on || !watch_q || tag_q[watch_slot] == watch_tag_q);
  end

  for (genvar row = 0; row < CORNER_ROWS; row++) begin : g_inv_row
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_inv_channel
      always_comb begin
        a_inv_watch_corner :
        assert (!checks_on || !watch_q || !watch_mask_q[NUM_CHANNELS*row+channel]
                || corner_q[watch_slot][row][channel] == watch_corner_q[row][channel]);
      end
    end
  end

  // Fields at its pop
  always_comb begin
    a_watch_tag :
    assert (!checks_on || !watch_pop
            || ((pop_column.first == watch_tag_q.first) && (pop_column.last == watch_tag_q.last)
                && (pop_column.band == watch_tag_q.band)));
  end

  always_comb begin
    a_watch_corner : assert (!checks_on || !watch_pop || (pop_column.corner == watch_corner_q));
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // The queue fills, a watched entry leaves after a full queue with the next
  // entry in filling, and a flush of a full queue is followed by a pop
  logic full_seen_q;
  logic flush_seen_q;

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      full_seen_q  <= 1'b0;
      flush_seen_q <= 1'b0;
    end else begin
      if (count == COUNT_W'(DEPTH)) begin
        full_seen_q <= 1'b1;
      end
      if (flush && (count == COUNT_W'(DEPTH))) begin
        flush_seen_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (checks_on) begin
      c_full : cover (count == COUNT_W'(DEPTH));
      c_watch_pop_filling : cover (watch_pop && full_seen_q && (fill_mask_q != '0));
      c_watch_pop_after_flush : cover (watch_pop && flush_seen_q);
    end
  end

endmodule

bind bat_walk_column_queue bat_walk_column_queue_formal #(
    .DEPTH(DEPTH)
) u_bat_walk_column_queue_formal (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .tag_write     (tag_write),
    .tag_data      (tag_data),
    .corner_write  (corner_write),
    .corner_row    (corner_row),
    .corner_channel(corner_channel),
    .corner_data   (corner_data),
    .push_valid    (push_valid),
    .pop_valid     (pop_valid),
    .pop_ready     (pop_ready),
    .pop_column    (pop_column),
    .count         (count),
    .reserved      (reserved),
    .tag_ptr_q     (tag_ptr_q),
    .corner_ptr_q  (corner_ptr_q),
    .pop_ptr_q     (pop_ptr_q),
    .tag_q         (tag_q),
    .corner_q      (corner_q)
);
