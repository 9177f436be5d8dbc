// =============================================================================
// bat_homography_miter.sv: product against store-pending mutant
// =============================================================================

module bat_homography_miter
  import bat_pkg::*;
  import bat_hom_seq_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       seq_homography_start,
    input logic           [ SLICE_W-1:0]              seq_homography_slice,
    input logic                                       seq_homography_frame_start,
    input bat_pose_t                                  regs_homography_latched_pose,
    input bat_pose_t                                  regs_homography_render_pose,
    input bat_slice_cfg_t                             regs_homography_slice_cfg,
    input bat_frame_cfg_t                             regs_homography_frame_cfg,
    input logic           [NUM_EYES-1:0]              regs_homography_mesh_valid,
    input bat_eye_buf_t   [NUM_EYES-1:0]              regs_homography_eye_buf,
    input logic           [NUM_EYES-1:0][SLICE_W-1:0] walk_homography_slice,
    input logic           [NUM_EYES-1:0]              walk_homography_slice_valid
);

  localparam int STATE_STORE = 2;

  logic gold_busy;
  logic gate_busy;
  bat_hbuf_t [NUM_EYES-1:0][1:0] gold_hbuf;
  bat_hbuf_t [NUM_EYES-1:0][1:0] gate_hbuf;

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
  bat_homography_gold u_gold (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .seq_homography_start        (seq_homography_start),
      .seq_homography_slice        (seq_homography_slice),
      .seq_homography_frame_start  (seq_homography_frame_start),
      .homography_seq_busy         (gold_busy),
      .regs_homography_latched_pose(regs_homography_latched_pose),
      .regs_homography_render_pose (regs_homography_render_pose),
      .regs_homography_slice_cfg   (regs_homography_slice_cfg),
      .regs_homography_frame_cfg   (regs_homography_frame_cfg),
      .regs_homography_mesh_valid  (regs_homography_mesh_valid),
      .regs_homography_eye_buf     (regs_homography_eye_buf),
      .walk_homography_slice       (walk_homography_slice),
      .walk_homography_slice_valid (walk_homography_slice_valid),
      .homography_units_hbuf       (gold_hbuf)
  );

  bat_homography_gate u_gate (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .seq_homography_start        (seq_homography_start),
      .seq_homography_slice        (seq_homography_slice),
      .seq_homography_frame_start  (seq_homography_frame_start),
      .homography_seq_busy         (gate_busy),
      .regs_homography_latched_pose(regs_homography_latched_pose),
      .regs_homography_render_pose (regs_homography_render_pose),
      .regs_homography_slice_cfg   (regs_homography_slice_cfg),
      .regs_homography_frame_cfg   (regs_homography_frame_cfg),
      .regs_homography_mesh_valid  (regs_homography_mesh_valid),
      .regs_homography_eye_buf     (regs_homography_eye_buf),
      .walk_homography_slice       (walk_homography_slice),
      .walk_homography_slice_valid (walk_homography_slice_valid),
      .homography_units_hbuf       (gate_hbuf)
  );

  // ===========================================================================
  // Invariant relating the two copies
  // ===========================================================================
  // Both copies stand for the same device, so the registers without reset
  // power up alike, and reset loads the others in the first step. The lemmas
  // below hold in every step, the first included, and make the output checks
  // provable by induction. Every register matches, except that the
  // store-pending flags may differ outside the store state, where nothing
  // reads them.
  logic [16:0] lemma;
  logic [HOM_LANES-1:0][6:0] lane_lemma;

  always_comb begin
    lemma[0] = u_gate.state_q == u_gold.state_q;
    lemma[1] = u_gate.step_q == u_gold.step_q;
    lemma[2] = u_gate.slice_q == u_gold.slice_q;
    lemma[3] = int'(u_gold.state_q) != STATE_STORE
        || u_gate.store_pending_q == u_gold.store_pending_q;
    lemma[4] = u_gate.step_s1 == u_gold.step_s1;
    lemma[5] = u_gate.ctl_q == u_gold.ctl_q;
    lemma[6] = u_gate.reg_q == u_gold.reg_q;
    lemma[7] = u_gate.operand_a_s2 == u_gold.operand_a_s2 && u_gate.operand_b_s2 == u_gold.operand_b_s2;
    lemma[8] = u_gate.round_term_s5 == u_gold.round_term_s5;
    lemma[9] = u_gate.csa_sum_s6 == u_gold.csa_sum_s6 && u_gate.csa_carry_s6 == u_gold.csa_carry_s6;
    lemma[10] = u_gate.low_s7 == u_gold.low_s7;
    lemma[11] = u_gate.high_sum_s7 == u_gold.high_sum_s7 && u_gate.high_carry_s7 == u_gold.high_carry_s7;
    lemma[12] = u_gate.total_s8 == u_gold.total_s8;
    lemma[13] = u_gate.hbuf_valid_q == u_gold.hbuf_valid_q;
    lemma[14] = u_gate.hbuf_slice_q == u_gold.hbuf_slice_q;
    lemma[15] = u_gate.hbuf_hmat_q == u_gold.hbuf_hmat_q;
    lemma[16] = u_gate.first_hold_q == u_gold.first_hold_q;
  end

  for (genvar lane = 0; lane < HOM_LANES; lane++) begin : g_lane
    always_comb begin
      lane_lemma[lane][0] = u_gate.g_lane[lane].u_mul.pp_low_low_s1 == u_gold.g_lane[lane].u_mul.pp_low_low_s1;
      lane_lemma[lane][1] = u_gate.g_lane[lane].u_mul.pp_low_high_s1 == u_gold.g_lane[lane].u_mul.pp_low_high_s1;
      lane_lemma[lane][2] = u_gate.g_lane[lane].u_mul.pp_high_low_s1 == u_gold.g_lane[lane].u_mul.pp_high_low_s1;
      lane_lemma[lane][3] = u_gate.g_lane[lane].u_mul.pp_high_high_s1 == u_gold.g_lane[lane].u_mul.pp_high_high_s1;
      lane_lemma[lane][4] = u_gate.g_lane[lane].u_mul.pair_low_s2 == u_gold.g_lane[lane].u_mul.pair_low_s2;
      lane_lemma[lane][5] = u_gate.g_lane[lane].u_mul.pair_high_s2 == u_gold.g_lane[lane].u_mul.pair_high_s2;
      lane_lemma[lane][6] = u_gate.g_lane[lane].u_mul.product_s3 == u_gold.g_lane[lane].u_mul.product_s3;
    end
  end

  always_comb begin
    if (first_q) begin
      assume (lemma[12:6] == '1 && lemma[15] && lane_lemma == '1);
    end
  end

  always_comb begin
    l_control : assert (lemma[4:0] == '1 && lemma[16]);
  end

  always_comb begin
    l_datapath : assert (lemma[15:5] == '1);
  end

  always_comb begin
    l_multipliers : assert (lane_lemma == '1);
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    a_busy : assert (gold_busy == gate_busy);
  end

  always_comb begin
    a_hbuf : assert (gold_hbuf == gate_hbuf);
  end

endmodule
