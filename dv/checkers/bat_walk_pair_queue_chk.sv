// =============================================================================
// bat_walk_pair_queue_chk.sv: pair queue fill, order and count checks
// =============================================================================

module bat_walk_pair_queue_chk #(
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

  // An entry is held from its tag write to its pop. Its coordinates and its
  // fade with the push follow in tag order, each in the same cycle as the
  // previous field or later, and every field is written once. A tag write
  // needs a free entry, counting one popped in the same cycle. The queue
  // pops pushed entries in order with the fields as written, its count is
  // the number of pushed entries not yet popped, and reset empties it.
  logic pop_fire;

  assign pop_fire = pop_valid && pop_ready;

  // ===========================================================================
  // Shadow queues
  // ===========================================================================
  // One queue per field, in write order. Every held entry has its tag, so
  // the three heads always belong to the oldest entry.
  logic        [  TAG_BITS-1:0] tag_shadow  [$];
  logic        [COORD_BITS-1:0] coord_shadow[$];
  logic        [ FADE_BITS-1:0] fade_shadow [$];
  logic        [  TAG_BITS-1:0] tag_head;
  logic        [COORD_BITS-1:0] coord_head;
  logic        [ FADE_BITS-1:0] fade_head;
  int unsigned                  tag_size;
  int unsigned                  coord_size;
  int unsigned                  fade_size;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_shadow.delete();
      coord_shadow.delete();
      fade_shadow.delete();
    end else begin
      if (pop_fire) begin
        if (tag_shadow.size() != 0) void'(tag_shadow.pop_front());
        if (coord_shadow.size() != 0) void'(coord_shadow.pop_front());
        if (fade_shadow.size() != 0) void'(fade_shadow.pop_front());
      end
      if (tag_write) tag_shadow.push_back(tag_data);
      if (coord_write) coord_shadow.push_back(coord_data);
      if (push_valid) fade_shadow.push_back(fade_data);
    end
  end

  always_comb begin
    tag_size   = tag_shadow.size();
    coord_size = coord_shadow.size();
    fade_size  = fade_shadow.size();
    tag_head   = (tag_size != 0) ? tag_shadow[0] : '0;
    coord_head = (coord_size != 0) ? coord_shadow[0] : '0;
    fade_head  = (fade_size != 0) ? fade_shadow[0] : '0;
  end

  // ===========================================================================
  // Writer
  // ===========================================================================
  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_write |-> tag_size < DEPTH + int'(pop_fire));

  a_coord_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    coord_write |-> coord_size < tag_size + int'(tag_write));

  a_push_has_coord :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid |-> fade_size < coord_size + int'(coord_write));

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_count_held :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == fade_size);

  a_valid_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));

  a_reset_empty :
  assert property (@(posedge clk) !rst_n |-> (count == '0) && !pop_valid);

  // ===========================================================================
  // Head
  // ===========================================================================
  a_pop_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_fire |-> (fade_size != 0) && (pop_tag == tag_head));

  a_pop_coord :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_fire |-> (fade_size != 0) && (pop_coord == coord_head));

  a_pop_fade :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_fire |-> (fade_size != 0) && (pop_fade == fade_head));

  a_pop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && !pop_ready
    |=> pop_valid && $stable(
      pop_tag
  ) && $stable(
      pop_coord
  ) && $stable(
      pop_fade
  ));

endmodule

bind bat_walk_pair_queue bat_walk_pair_queue_chk #(
    .TAG_BITS  (TAG_BITS),
    .COORD_BITS(COORD_BITS),
    .FADE_BITS (FADE_BITS),
    .DEPTH     (DEPTH)
) u_bat_walk_pair_queue_chk (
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
