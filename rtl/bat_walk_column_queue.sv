// =============================================================================
// bat_walk_column_queue.sv: corner column queue filled result by result
// =============================================================================

module bat_walk_column_queue
  import bat_pkg::*;
  import bat_walk_pkg::*;
#(
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Empties the queue and its reservations
    input logic flush,

    // Column tag at the column's first issue
    input logic                 tag_write,
    input bat_walk_column_tag_t tag_data,

    // Corner transform results in issue order, the last one of a column
    // pushes it
    input logic              corner_write,
    input logic              corner_row,
    input logic        [1:0] corner_channel,
    input bat_corner_t       corner_data,
    input logic              push_valid,

    // Head of the queue
    output logic                           pop_valid,
    input  logic                           pop_ready,
    output bat_walk_column_t               pop_column,
    output logic             [COUNT_W-1:0] count,
    output logic             [COUNT_W-1:0] reserved
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  if (DEPTH < 1) begin : g_bad_size
    $fatal(1, "bat_walk_column_queue: DEPTH must be positive");
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================
  // The issuer holds a column credit from a column's first issue to its pop,
  // so no write reaches an entry still waiting to be read.
  logic [  PTR_W-1:0] tag_ptr_q;
  logic [  PTR_W-1:0] corner_ptr_q;
  logic [  PTR_W-1:0] pop_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] reserved_q;
  logic               pop_fire;

  function automatic logic [PTR_W-1:0] ptr_step(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign pop_fire = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_ptr_q    <= '0;
      corner_ptr_q <= '0;
      pop_ptr_q    <= '0;
    end else if (flush) begin
      tag_ptr_q    <= '0;
      corner_ptr_q <= '0;
      pop_ptr_q    <= '0;
    end else begin
      if (tag_write) begin
        tag_ptr_q <= ptr_step(tag_ptr_q);
      end
      if (push_valid) begin
        corner_ptr_q <= ptr_step(corner_ptr_q);
      end
      if (pop_fire) begin
        pop_ptr_q <= ptr_step(pop_ptr_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= '0;
      reserved_q <= '0;
    end else if (flush) begin
      count_q    <= '0;
      reserved_q <= '0;
    end else begin
      if (push_valid != pop_fire) begin
        count_q <= push_valid ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);
      end
      if (tag_write != pop_fire) begin
        reserved_q <= tag_write ? reserved_q + COUNT_W'(1) : reserved_q - COUNT_W'(1);
      end
    end
  end

  assign count     = count_q;
  assign reserved  = reserved_q;
  assign pop_valid = (count_q != '0);

  // ===========================================================================
  // Entries
  // ===========================================================================
  bat_walk_column_tag_t [DEPTH-1:0]                                    tag_q;
  bat_corner_t          [DEPTH-1:0][CORNER_ROWS-1:0][NUM_CHANNELS-1:0] corner_q;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (tag_write && (tag_ptr_q == PTR_W'(entry))) begin
        tag_q[entry] <= tag_data;
      end
    end

    for (genvar row = 0; row < CORNER_ROWS; row++) begin : g_row
      for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
        always_ff @(posedge clk) begin
          if (corner_write && (corner_ptr_q == PTR_W'(entry)) && (corner_row == 1'(row))
              && (corner_channel == 2'(channel))) begin
            corner_q[entry][row][channel] <= corner_data;
          end
        end
      end
    end
  end

  always_comb begin
    pop_column.first  = tag_q[pop_ptr_q].first;
    pop_column.last   = tag_q[pop_ptr_q].last;
    pop_column.band   = tag_q[pop_ptr_q].band;
    pop_column.corner = corner_q[pop_ptr_q];
  end

endmodule
