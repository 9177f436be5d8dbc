// =============================================================================
// bat_walk_column_queue_chk.sv: column queue fill, order and count checks
// =============================================================================

module bat_walk_column_queue_chk
  import bat_pkg::*;
  import bat_walk_pkg::*;
#(
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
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
    input logic                 [COUNT_W-1:0] reserved
);

  localparam int FIELDS = CORNER_ROWS * NUM_CHANNELS;

  typedef bat_corner_t [CORNER_ROWS-1:0][NUM_CHANNELS-1:0] corners_t;

  // An entry is reserved from its tag write to its pop. Corner results fill
  // the oldest reserved entry not yet pushed, each field once, and the push
  // comes with or after the last of its six fields. A tag write needs a free
  // entry, counting one popped in the same cycle. Nothing is written or
  // pushed in a flush cycle, and a flush or reset empties the queue and its
  // reservations. The queue pops pushed entries in order with the fields as
  // written, and its count is the number of pushed entries not yet popped.
  logic pop_fire;

  assign pop_fire = pop_valid && pop_ready;

  // ===========================================================================
  // Entry in filling
  // ===========================================================================
  logic     [FIELDS-1:0] fill_mask_q;
  corners_t              fill_corner_q;
  logic     [FIELDS-1:0] write_mask;
  logic     [FIELDS-1:0] fill_mask;
  corners_t              fill_corner;

  always_comb begin
    write_mask  = '0;
    fill_corner = fill_corner_q;
    if (corner_write && (corner_channel < 2'(NUM_CHANNELS))) begin
      write_mask[NUM_CHANNELS*int'(corner_row)+int'(corner_channel)] = 1'b1;
      fill_corner[corner_row][corner_channel] = corner_data;
    end
    fill_mask = fill_mask_q | write_mask;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_mask_q <= '0;
    end else if (flush || push_valid) begin
      fill_mask_q <= '0;
    end else begin
      fill_mask_q <= fill_mask;
    end
  end

  always_ff @(posedge clk) begin
    fill_corner_q <= fill_corner;
  end

  // ===========================================================================
  // Shadow queues
  // ===========================================================================
  // Tags of reserved entries and corners of pushed ones, in order
  bat_walk_column_tag_t tag_shadow   [$];
  corners_t             column_shadow[$];
  bat_walk_column_tag_t tag_head;
  corners_t             column_head;
  int unsigned          tag_size;
  int unsigned          column_size;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_shadow.delete();
      column_shadow.delete();
    end else if (flush) begin
      tag_shadow.delete();
      column_shadow.delete();
    end else begin
      if (pop_fire) begin
        if (tag_shadow.size() != 0) void'(tag_shadow.pop_front());
        if (column_shadow.size() != 0) void'(column_shadow.pop_front());
      end
      if (tag_write) tag_shadow.push_back(tag_data);
      if (push_valid) column_shadow.push_back(fill_corner);
    end
  end

  always_comb begin
    tag_size    = tag_shadow.size();
    column_size = column_shadow.size();
    tag_head    = (tag_size != 0) ? tag_shadow[0] : '0;
    column_head = (column_size != 0) ? column_shadow[0] : '0;
  end

  // ===========================================================================
  // Writer
  // ===========================================================================
  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush |-> !tag_write && !corner_write && !push_valid);

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_write |-> tag_size < DEPTH + int'(pop_fire));

  a_corner_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    corner_write |-> column_size < tag_size + int'(tag_write));

  a_corner_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
    corner_write |-> corner_channel < 2'(NUM_CHANNELS));

  a_corner_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    corner_write |-> (fill_mask_q & write_mask) == '0);

  a_push_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid |-> column_size < tag_size + int'(tag_write));

  a_push_filled :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> &fill_mask);

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= reserved);

  a_reserved_range :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= COUNT_W'(DEPTH));

  a_count_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == column_size);

  a_reserved_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reserved) == tag_size);

  a_valid_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));

  a_reset_empty :
  assert property (@(posedge clk) !rst_n |-> (count == '0) && (reserved == '0) && !pop_valid);

  // ===========================================================================
  // Head
  // ===========================================================================
  a_pop_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_fire |-> (column_size != 0) && (pop_column.first == tag_head.first)
                 && (pop_column.last == tag_head.last) && (pop_column.band == tag_head.band));

  a_pop_corner :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_fire |-> (column_size != 0) && (pop_column.corner == column_head));

  a_pop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && !pop_ready && !flush |=> pop_valid && $stable(
      pop_column
  ));

endmodule

bind bat_walk_column_queue bat_walk_column_queue_chk #(
    .DEPTH(DEPTH)
) u_bat_walk_column_queue_chk (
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
    .reserved      (reserved)
);
