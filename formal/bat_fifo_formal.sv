// =============================================================================
// bat_fifo_formal.sv: FIFO occupancy and order properties
// =============================================================================

module bat_fifo_formal #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push_valid,
    input logic               push_ready,
    input logic [  WIDTH-1:0] push_data,
    input logic               pop_valid,
    input logic               pop_ready,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count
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

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  logic [COUNT_W-1:0] count_expected_q;
  logic step_on_q = 1'b0;

  always_ff @(posedge clk) begin
    step_on_q        <= checks_on;
    count_expected_q <= count + COUNT_W'(push_fire) - COUNT_W'(pop_fire);
  end

  always_comb begin
    a_count_range : assert (!checks_on || count <= COUNT_W'(DEPTH));
  end

  always_comb begin
    a_ready_not_full : assert (!checks_on || push_ready == (count != COUNT_W'(DEPTH)));
  end

  always_comb begin
    a_valid_not_empty : assert (!checks_on || pop_valid == (count != '0));
  end

  always_comb begin
    a_count_step : assert (!step_on_q || count == count_expected_q);
  end

  // ===========================================================================
  // Watched entry
  // ===========================================================================
  // One push, chosen freely, is followed to the output. Its place in the queue
  // falls by one on every pop, and the pop that finds it at the head must
  // carry its data.
  // Left undriven, so the solver sets it freely at every step
  logic watch_pick;
  logic watch_q;
  logic [COUNT_W-1:0] watch_ahead_q;
  logic [WIDTH-1:0] watch_data_q;
  logic watch_start;

  assign watch_start = checks_on && !watch_q && watch_pick && push_fire;

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      watch_q <= 1'b0;
    end else if (watch_start) begin
      watch_q       <= 1'b1;
      watch_ahead_q <= count - COUNT_W'(pop_fire);
      watch_data_q  <= push_data;
    end else if (watch_q && pop_fire) begin
      watch_q       <= (watch_ahead_q != '0);
      watch_ahead_q <= watch_ahead_q - COUNT_W'(1);
    end
  end

  always_comb begin
    a_watch_in_queue : assert (!checks_on || !watch_q || watch_ahead_q < count);
  end

  always_comb begin
    a_watch_order :
    assert (!checks_on || !watch_q || !pop_fire || watch_ahead_q != '0 || pop_data == watch_data_q);
  end

endmodule

bind bat_fifo bat_fifo_formal #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bat_fifo_formal (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);
