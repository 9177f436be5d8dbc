// =============================================================================
// bat_pose_queue_cov.sv: pose queue cover points
// =============================================================================

module bat_pose_queue_cov #(
    parameter  int DEPTH   = 8,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               regs_pose_push,
    input logic               seq_regs_latch,
    input logic               pose_regs_drop,
    input logic [COUNT_W-1:0] pose_regs_count
);

  // ===========================================================================
  // Pose written during the latch
  // ===========================================================================
  c_push_in_latch :
  cover property (@(posedge clk) disable iff (!rst_n) regs_pose_push && seq_regs_latch);

  c_push_in_latch_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_pose_push && seq_regs_latch && (pose_regs_count == COUNT_W'(DEPTH)));

  c_push_in_latch_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_pose_push && seq_regs_latch && pose_regs_drop);

endmodule

bind bat_pose_queue bat_pose_queue_cov #(.DEPTH(DEPTH)) u_bat_pose_queue_cov (.*);
