// =============================================================================
// bat_seq_miter.sv: product against offset-reset mutant
// =============================================================================

module bat_seq_miter
  import bat_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        disp_vsync,
    input logic                        disp_line_start,
    input bat_frame_cfg_t              regs_frame_cfg,
    input logic                        homography_seq_busy,
    input logic                        rob_seq_first_beat,
    input logic           [LINE_W-1:0] rob_seq_first_beat_line
);

  localparam int SCHED_IDLE = 0;
  localparam int SCHED_PRODUCT = 1;

  typedef struct packed {
    logic               latch;
    logic               timing_error;
    logic               latch_cycles_valid;
    logic [CYCLE_W-1:0] latch_cycles;
    logic [CYCLE_W-1:0] line_period;
    logic               homography_start;
    logic [SLICE_W-1:0] homography_slice;
    logic               frame_start;
    logic               early_vsync;
    logic               line_start;
    logic [LINE_W-1:0]  line;
    logic               line_first;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  // The initial value selects the reset step of the proof only.
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (!first_q || !rst_n);
  end

  // ===========================================================================
  // Both copies on the same inputs
  // ===========================================================================
  bat_seq_gold u_gold (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .disp_vsync                 (disp_vsync),
      .disp_line_start            (disp_line_start),
      .regs_frame_cfg             (regs_frame_cfg),
      .seq_regs_latch             (gold.latch),
      .seq_regs_timing_error      (gold.timing_error),
      .seq_regs_latch_cycles_valid(gold.latch_cycles_valid),
      .seq_regs_latch_cycles      (gold.latch_cycles),
      .seq_regs_line_period       (gold.line_period),
      .homography_seq_busy        (homography_seq_busy),
      .seq_homography_start       (gold.homography_start),
      .seq_homography_slice       (gold.homography_slice),
      .seq_units_frame_start      (gold.frame_start),
      .seq_units_early_vsync      (gold.early_vsync),
      .seq_units_line_start       (gold.line_start),
      .seq_units_line             (gold.line),
      .seq_units_line_first       (gold.line_first),
      .rob_seq_first_beat         (rob_seq_first_beat),
      .rob_seq_first_beat_line    (rob_seq_first_beat_line)
  );

  bat_seq_gate u_gate (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .disp_vsync                 (disp_vsync),
      .disp_line_start            (disp_line_start),
      .regs_frame_cfg             (regs_frame_cfg),
      .seq_regs_latch             (gate.latch),
      .seq_regs_timing_error      (gate.timing_error),
      .seq_regs_latch_cycles_valid(gate.latch_cycles_valid),
      .seq_regs_latch_cycles      (gate.latch_cycles),
      .seq_regs_line_period       (gate.line_period),
      .homography_seq_busy        (homography_seq_busy),
      .seq_homography_start       (gate.homography_start),
      .seq_homography_slice       (gate.homography_slice),
      .seq_units_frame_start      (gate.frame_start),
      .seq_units_early_vsync      (gate.early_vsync),
      .seq_units_line_start       (gate.line_start),
      .seq_units_line             (gate.line),
      .seq_units_line_first       (gate.line_first),
      .rob_seq_first_beat         (rob_seq_first_beat),
      .rob_seq_first_beat_line    (rob_seq_first_beat_line)
  );

  // ===========================================================================
  // Invariant relating the two copies
  // ===========================================================================
  // Registers without reset (multiplier stages and FIFO storage) power up
  // alike in both copies, and reset loads the others in the first step.
  // Every register matches, except that the latch offset may differ while
  // the scheduler is idle or waits for its products, where nothing reads it.
  always_comb begin
    l_vsync_s1 : assert (u_gate.vsync_s1_q == u_gold.vsync_s1_q);
    l_line_start_s1 : assert (u_gate.line_start_s1_q == u_gold.line_start_s1_q);
    l_line_cycles : assert (u_gate.line_cycles_q == u_gold.line_cycles_q);
    l_line_period : assert (u_gate.line_period_q == u_gold.line_period_q);
    l_line_seen : assert (u_gate.line_seen_q == u_gold.line_seen_q);
    l_frame_cycle : assert (u_gate.frame_cycle_q == u_gold.frame_cycle_q);
    l_frame_seen : assert (u_gate.frame_seen_q == u_gold.frame_seen_q);
    l_display_line : assert (u_gate.display_line_q == u_gold.display_line_q);
    l_line_valid_s2 : assert (u_gate.line_valid_s2_q == u_gold.line_valid_s2_q);
    l_display_line_s2 : assert (u_gate.display_line_s2_q == u_gold.display_line_s2_q);
    l_line_lead_s2 : assert (u_gate.line_lead_s2_q == u_gold.line_lead_s2_q);
    l_vsync_s2 : assert (u_gate.vsync_s2_q == u_gold.vsync_s2_q);
    l_line_start_s3 : assert (u_gate.line_start_s3_q == u_gold.line_start_s3_q);
    l_line_s3 : assert (u_gate.line_s3_q == u_gold.line_s3_q);
    l_line_first_s3 : assert (u_gate.line_first_s3_q == u_gold.line_first_s3_q);
    l_short_lead_s3 : assert (u_gate.short_lead_s3_q == u_gold.short_lead_s3_q);
    l_frame_open : assert (u_gate.frame_open_q == u_gold.frame_open_q);
    l_period_frame : assert (u_gate.period_frame_q == u_gold.period_frame_q);
    l_sched_state : assert (u_gate.sched_state_q == u_gold.sched_state_q);
    l_product_wait : assert (u_gate.product_wait_q == u_gold.product_wait_q);
    l_step : assert (u_gate.step_q == u_gold.step_q);
    l_diff : assert (u_gate.diff_q == u_gold.diff_q);
    l_target_early : assert (u_gate.target_early_q == u_gold.target_early_q);
    l_slice : assert (u_gate.slice_q == u_gold.slice_q);
    l_slice_line : assert (u_gate.slice_line_q == u_gold.slice_line_q);
    l_latch : assert (u_gate.latch_q == u_gold.latch_q);
    l_hom_start : assert (u_gate.hom_start_q == u_gold.hom_start_q);
    l_hom_slice : assert (u_gate.hom_slice_q == u_gold.hom_slice_q);
    l_stamp : assert (u_gate.stamp_q == u_gold.stamp_q);
    l_drain : assert (u_gate.drain_q == u_gold.drain_q);
    l_beat_valid : assert (u_gate.beat_valid_q == u_gold.beat_valid_q);
    l_beat_line : assert (u_gate.beat_line_q == u_gold.beat_line_q);
    l_beat_stamp : assert (u_gate.beat_stamp_q == u_gold.beat_stamp_q);
    l_latch_cycles_valid : assert (u_gate.latch_cycles_valid_q == u_gold.latch_cycles_valid_q);
    l_latch_cycles : assert (u_gate.latch_cycles_q == u_gold.latch_cycles_q);
    l_fifo_count : assert (u_gate.u_measure_fifo.count_q == u_gold.u_measure_fifo.count_q);
    l_fifo_wr_ptr :
    assert (u_gate.u_measure_fifo.g_flops.wr_ptr_q == u_gold.u_measure_fifo.g_flops.wr_ptr_q);
    l_fifo_rd_ptr :
    assert (u_gate.u_measure_fifo.g_flops.rd_ptr_q == u_gold.u_measure_fifo.g_flops.rd_ptr_q);
    l_offset :
    assert (int'(u_gold.sched_state_q) == SCHED_IDLE
        || int'(u_gold.sched_state_q) == SCHED_PRODUCT || u_gate.offset_q == u_gold.offset_q);
  end

  always_comb begin
    if (first_q) begin
      assume (u_gate.u_measure_fifo.g_flops.store_q == u_gold.u_measure_fifo.g_flops.store_q);
      assume (u_gate.u_first_mul.pp_low_low_s1 == u_gold.u_first_mul.pp_low_low_s1);
      assume (u_gate.u_first_mul.pp_low_high_s1 == u_gold.u_first_mul.pp_low_high_s1);
      assume (u_gate.u_first_mul.pp_high_low_s1 == u_gold.u_first_mul.pp_high_low_s1);
      assume (u_gate.u_first_mul.pp_high_high_s1 == u_gold.u_first_mul.pp_high_high_s1);
      assume (u_gate.u_first_mul.pair_low_s2 == u_gold.u_first_mul.pair_low_s2);
      assume (u_gate.u_first_mul.pair_high_s2 == u_gold.u_first_mul.pair_high_s2);
      assume (u_gate.u_first_mul.product_s3 == u_gold.u_first_mul.product_s3);
      assume (u_gate.u_step_mul.pp_low_low_s1 == u_gold.u_step_mul.pp_low_low_s1);
      assume (u_gate.u_step_mul.pp_low_high_s1 == u_gold.u_step_mul.pp_low_high_s1);
      assume (u_gate.u_step_mul.pp_high_low_s1 == u_gold.u_step_mul.pp_high_low_s1);
      assume (u_gate.u_step_mul.pp_high_high_s1 == u_gold.u_step_mul.pp_high_high_s1);
      assume (u_gate.u_step_mul.pair_low_s2 == u_gold.u_step_mul.pair_low_s2);
      assume (u_gate.u_step_mul.pair_high_s2 == u_gold.u_step_mul.pair_high_s2);
      assume (u_gate.u_step_mul.product_s3 == u_gold.u_step_mul.product_s3);
    end
  end

  always_comb begin
    l_fifo_store :
    assert (u_gate.u_measure_fifo.g_flops.store_q == u_gold.u_measure_fifo.g_flops.store_q);
    l_first_mul_pp_low_low_s1 :
    assert (u_gate.u_first_mul.pp_low_low_s1 == u_gold.u_first_mul.pp_low_low_s1);
    l_first_mul_pp_low_high_s1 :
    assert (u_gate.u_first_mul.pp_low_high_s1 == u_gold.u_first_mul.pp_low_high_s1);
    l_first_mul_pp_high_low_s1 :
    assert (u_gate.u_first_mul.pp_high_low_s1 == u_gold.u_first_mul.pp_high_low_s1);
    l_first_mul_pp_high_high_s1 :
    assert (u_gate.u_first_mul.pp_high_high_s1 == u_gold.u_first_mul.pp_high_high_s1);
    l_first_mul_pair_low_s2 :
    assert (u_gate.u_first_mul.pair_low_s2 == u_gold.u_first_mul.pair_low_s2);
    l_first_mul_pair_high_s2 :
    assert (u_gate.u_first_mul.pair_high_s2 == u_gold.u_first_mul.pair_high_s2);
    l_first_mul_product_s3 :
    assert (u_gate.u_first_mul.product_s3 == u_gold.u_first_mul.product_s3);
    l_step_mul_pp_low_low_s1 :
    assert (u_gate.u_step_mul.pp_low_low_s1 == u_gold.u_step_mul.pp_low_low_s1);
    l_step_mul_pp_low_high_s1 :
    assert (u_gate.u_step_mul.pp_low_high_s1 == u_gold.u_step_mul.pp_low_high_s1);
    l_step_mul_pp_high_low_s1 :
    assert (u_gate.u_step_mul.pp_high_low_s1 == u_gold.u_step_mul.pp_high_low_s1);
    l_step_mul_pp_high_high_s1 :
    assert (u_gate.u_step_mul.pp_high_high_s1 == u_gold.u_step_mul.pp_high_high_s1);
    l_step_mul_pair_low_s2 :
    assert (u_gate.u_step_mul.pair_low_s2 == u_gold.u_step_mul.pair_low_s2);
    l_step_mul_pair_high_s2 :
    assert (u_gate.u_step_mul.pair_high_s2 == u_gold.u_step_mul.pair_high_s2);
    l_step_mul_product_s3 : assert (u_gate.u_step_mul.product_s3 == u_gold.u_step_mul.product_s3);
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    a_outputs : assert (gold == gate);
  end

endmodule
