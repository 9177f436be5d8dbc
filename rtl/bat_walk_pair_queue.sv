// =============================================================================
// bat_walk_pair_queue.sv: pixel group queue filled along the output stages
// =============================================================================

module bat_walk_pair_queue #(
    parameter int TAG_BITS = 8,
    parameter int COORD_BITS = 8,
    parameter int FADE_BITS = 8,
    parameter int DEPTH = 16,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Entry fields in group order, the tag at issue, the coordinates one
    // clock later and the fade with the push
    input logic                  tag_write,
    input logic [  TAG_BITS-1:0] tag_data,
    input logic                  coord_write,
    input logic [COORD_BITS-1:0] coord_data,
    input logic                  push_valid,
    input logic [ FADE_BITS-1:0] fade_data,

    // Head of the queue
    output logic                  pop_valid,
    input  logic                  pop_ready,
    output logic [  TAG_BITS-1:0] pop_tag,
    output logic [COORD_BITS-1:0] pop_coord,
    output logic [ FADE_BITS-1:0] pop_fade,
    output logic [   COUNT_W-1:0] count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  if (DEPTH < 1) begin : g_bad_size
    $fatal(1, "bat_walk_pair_queue: DEPTH must be positive");
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================
  // The issuer holds a credit for every entry from its tag write to its pop,
  // so no field write reaches an entry still waiting to be read.
  logic [PTR_W-1:0] tag_ptr_q;
  logic [PTR_W-1:0] coord_ptr_q;
  logic [PTR_W-1:0] push_ptr_q;
  logic [PTR_W-1:0] pop_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic pop_fire;

  function automatic logic [PTR_W-1:0] ptr_step(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign pop_fire = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_ptr_q <= '0;
    end else if (tag_write) begin
      tag_ptr_q <= ptr_step(tag_ptr_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coord_ptr_q <= '0;
    end else if (coord_write) begin
      coord_ptr_q <= ptr_step(coord_ptr_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_ptr_q <= '0;
    end else if (push_valid) begin
      push_ptr_q <= ptr_step(push_ptr_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_ptr_q <= '0;
    end else if (pop_fire) begin
      pop_ptr_q <= ptr_step(pop_ptr_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_valid != pop_fire) begin
      count_q <= push_valid ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
    end
  end

  assign count     = count_q;
  assign pop_valid = (count_q != '0);

  // ===========================================================================
  // Entries
  // ===========================================================================
  logic [DEPTH-1:0][  TAG_BITS-1:0] tag_q;
  logic [DEPTH-1:0][COORD_BITS-1:0] coord_q;
  logic [DEPTH-1:0][ FADE_BITS-1:0] fade_q;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (tag_write && (tag_ptr_q == PTR_W'(entry))) begin
        tag_q[entry] <= tag_data;
      end
      if (coord_write && (coord_ptr_q == PTR_W'(entry))) begin
        coord_q[entry] <= coord_data;
      end
      if (push_valid && (push_ptr_q == PTR_W'(entry))) begin
        fade_q[entry] <= fade_data;
      end
    end
  end

  assign pop_tag   = tag_q[pop_ptr_q];
  assign pop_coord = coord_q[pop_ptr_q];
  assign pop_fade  = fade_q[pop_ptr_q];

endmodule
