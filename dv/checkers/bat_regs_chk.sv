// =============================================================================
// bat_regs_chk.sv: queue bound, time base and interrupt checks
// =============================================================================

module bat_regs_chk
  import bat_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [3:0] pose_count,
    input logic [2:0] sub_pending_count,
    input logic [3:0] sub_retire_count,
    input logic       pose_stale,
    input logic       seq_regs_latch,

    input logic [TIME_W-1:0] regs_time,
    input logic [      10:0] irq_status_q,
    input logic [      10:0] irq_enable,
    input logic              irq
);

  // ===========================================================================
  // Queue bounds
  // ===========================================================================
  a_pose_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pose_count <= 4'd8);

  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sub_pending_count <= 3'd4);

  a_retire_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sub_retire_count <= 4'd8);

  a_stale_needs_latch :
  assert property (@(posedge clk) disable iff (!rst_n) pose_stale |-> seq_regs_latch);

  a_stale_leaves_queue :
  assert property (@(posedge clk) disable iff (!rst_n) pose_stale |=> pose_count >= $past(
      pose_count
  ));

  // ===========================================================================
  // Time base and interrupt
  // ===========================================================================
  a_time_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> regs_time == $past(
      regs_time
  ) + 64'd1);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable));

endmodule

bind bat_regs bat_regs_chk u_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pose_count       (pose_count),
    .sub_pending_count(sub_pending_count),
    .sub_retire_count (sub_retire_count),
    .pose_stale       (pose_stale),
    .seq_regs_latch   (seq_regs_latch),
    .regs_time        (regs_time),
    .irq_status_q     (irq_status_q),
    .irq_enable       (irq_enable),
    .irq              (irq)
);
