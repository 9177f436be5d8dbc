// =============================================================================
// bat_fifo_chk.sv: FIFO occupancy, handshake and order checks
// =============================================================================

module bat_fifo_chk #(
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

  logic push_fire;
  logic pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count == COUNT_W'(DEPTH)) |-> !push_ready);

  a_ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) (count != COUNT_W'(DEPTH)) |-> push_ready);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count == '0) |-> !pop_valid);

  a_valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (count != '0) |-> pop_valid);

  // Count one cycle on
  logic [COUNT_W-1:0] count_expected_q;

  always_ff @(posedge clk) begin
    count_expected_q <= count + COUNT_W'(push_fire) - COUNT_W'(pop_fire);
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == count_expected_q);

  // ===========================================================================
  // Output handshake
  // ===========================================================================
  logic [WIDTH-1:0] pop_data_q;

  always_ff @(posedge clk) begin
    pop_data_q <= pop_data;
  end

  a_pop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && !pop_ready |=> pop_valid && pop_data == pop_data_q);

  // ===========================================================================
  // Shadow queue
  // ===========================================================================
  logic [WIDTH-1:0] shadow_q[$];
  logic [WIDTH-1:0] shadow_head;
  int unsigned shadow_size;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.delete();
    end else begin
      if (pop_fire && shadow_q.size() != 0) begin
        void'(shadow_q.pop_front());
      end
      if (push_fire) begin
        shadow_q.push_back(push_data);
      end
    end
  end

  always_comb begin
    shadow_size = shadow_q.size();
    shadow_head = (shadow_size != 0) ? shadow_q[0] : '0;
  end

  a_shadow_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(shadow_size));

  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> pop_data == shadow_head);

endmodule

bind bat_fifo bat_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bat_fifo_chk (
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
