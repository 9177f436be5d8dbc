// =============================================================================
// bat_regs_chk.sv: APB protocol, queue bound and interrupt checks
// =============================================================================

module bat_regs_chk
  import bat_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  apb_ready_q,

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
  // Completer outputs
  // ===========================================================================
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  a_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_pready |-> apb_prdata == '0);

  // One wait state follows the reset release, none later
  a_no_wait_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_ready_q && apb_psel && apb_penable |-> apb_pready);

  a_ready_after_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> apb_ready_q);

  // ===========================================================================
  // Requester rules seen at the port
  // ===========================================================================
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable |-> $past(apb_psel));

  a_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready |=>
      apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable);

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
    .apb_psel         (apb_psel),
    .apb_penable      (apb_penable),
    .apb_pwrite       (apb_pwrite),
    .apb_paddr        (apb_paddr),
    .apb_pwdata       (apb_pwdata),
    .apb_prdata       (apb_prdata),
    .apb_pready       (apb_pready),
    .apb_pslverr      (apb_pslverr),
    .apb_ready_q      (apb_ready_q),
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
