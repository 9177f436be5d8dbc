// =============================================================================
// bat_homography.sv: per-slice homography for both eyes
// =============================================================================

module bat_homography
  import bat_pkg::*;
  import bat_hom_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencer
    input  logic               seq_homography_start,
    input  logic [SLICE_W-1:0] seq_homography_slice,
    input  logic               seq_homography_frame_start,
    output logic               homography_seq_busy,

    // Register bank levels
    input bat_pose_t      regs_homography_latched_pose,
    input bat_pose_t      regs_homography_render_pose,
    input bat_slice_cfg_t regs_homography_slice_cfg,

    // Frame levels that decide which eyes render
    /* verilator lint_off UNUSEDSIGNAL */
    input bat_frame_cfg_t                regs_homography_frame_cfg,
    input logic           [NUM_EYES-1:0] regs_homography_mesh_valid,
    input bat_eye_buf_t   [NUM_EYES-1:0] regs_homography_eye_buf,
    /* verilator lint_on UNUSEDSIGNAL */

    // Walkers
    input logic [NUM_EYES-1:0][SLICE_W-1:0] walk_homography_slice,
    input logic [NUM_EYES-1:0]              walk_homography_slice_valid,

    // Homography buffers, [eye][slice mod 2]
    output bat_hbuf_t [NUM_EYES-1:0][1:0] homography_units_hbuf
);

  localparam int WORD_W = 32;
  localparam int SUM_W = 66;  // four 64-bit products and the rounding term
  localparam int SUM_LOW_W = 33;
  localparam int SUM_HIGH_W = SUM_W - SUM_LOW_W;
  localparam int PROD_W = 2 * WORD_W;
  localparam int ROUND_W = 31;
  localparam int LAST_STEP = NUM_STEPS + STEP_LATENCY - 1;

  // Stage numbers count cycles after a step leaves the table
  localparam int STAGE_OPERAND = 2;
  localparam int STAGE_PRODUCT = STAGE_OPERAND + MUL_LATENCY;
  localparam int STAGE_WRITE = STAGE_PRODUCT + 3;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_RUN,
    STATE_STORE
  } state_e;

  typedef struct packed {
    logic                 write;
    hom_reg_e             dest;
    hom_shift_e           shift;
    logic                 round_down;
    logic [HOM_LANES-1:0] enable;
    logic [HOM_LANES-1:0] negate;
  } step_ctl_t;

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  state_e state_q;
  logic [STEP_W-1:0] step_q;
  logic [SLICE_W-1:0] slice_q;
  logic [NUM_EYES-1:0] store_pending_q;
  logic [NUM_EYES-1:0] store_now;
  logic start_take;

  assign start_take = seq_homography_start && (state_q == STATE_IDLE);
  assign homography_seq_busy = (state_q != STATE_IDLE);

  // A frame start drops the slice in progress, since its poses and buffers
  // belong to the frame that ended.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= STATE_IDLE;
      step_q          <= '0;
      slice_q         <= '0;
      store_pending_q <= '0;
    end else if (start_take) begin
      state_q         <= STATE_RUN;
      step_q          <= '0;
      slice_q         <= seq_homography_slice;
      store_pending_q <= '0;
    end else if (seq_homography_frame_start) begin
      state_q         <= STATE_IDLE;
      store_pending_q <= '0;
    end else begin
      unique case (state_q)
        STATE_RUN: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(LAST_STEP)) begin
            state_q         <= STATE_STORE;
            store_pending_q <= '1;
          end
        end
        STATE_STORE: begin
          store_pending_q <= store_pending_q & ~store_now;
          if ((store_pending_q & ~store_now) == '0) begin
            state_q <= STATE_IDLE;
          end
        end
        STATE_IDLE: ;
      endcase
    end
  end

  // ===========================================================================
  // Step issue
  // ===========================================================================
  hom_step_t step_s1;
  logic issue;

  assign issue = (state_q == STATE_RUN) && (step_q < STEP_W'(NUM_STEPS))
                 && !seq_homography_frame_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s1 <= '0;
    end else if (issue) begin
      step_s1 <= hom_step(step_q);
    end else begin
      step_s1 <= '0;
    end
  end

  // ===========================================================================
  // Operand sources
  // ===========================================================================
  word_t reg_q[NUM_REGS];
  word_t src_a_word[NUM_SRC_A];
  word_t src_b_word[NUM_SRC_B];

  for (genvar index = 0; index < NUM_SRC_A; index++) begin : g_src_a_reg
    if (SRC_A_REG[index] >= 0) begin : g_reg
      assign src_a_word[index] = reg_q[SRC_A_REG[index]];
    end
  end

  for (genvar index = 0; index < NUM_SRC_B; index++) begin : g_src_b_reg
    if (SRC_B_REG[index] >= 0) begin : g_reg
      assign src_b_word[index] = reg_q[SRC_B_REG[index]];
    end
  end

  // Poses and constants
  assign src_a_word[SRC_A_RQ0] = regs_homography_render_pose.qw;
  assign src_a_word[SRC_A_RQ1] = regs_homography_render_pose.qx;
  assign src_a_word[SRC_A_RQ2] = regs_homography_render_pose.qy;
  assign src_a_word[SRC_A_RQ3] = regs_homography_render_pose.qz;
  assign src_b_word[SRC_B_RQ1] = regs_homography_render_pose.qx;
  assign src_b_word[SRC_B_RQ2] = regs_homography_render_pose.qy;
  assign src_b_word[SRC_B_RQ3] = regs_homography_render_pose.qz;
  assign src_b_word[SRC_B_LQ0] = regs_homography_latched_pose.qw;
  assign src_b_word[SRC_B_LQ1] = regs_homography_latched_pose.qx;
  assign src_b_word[SRC_B_LQ2] = regs_homography_latched_pose.qy;
  assign src_b_word[SRC_B_LQ3] = regs_homography_latched_pose.qz;
  assign src_a_word[SRC_A_RT0] = regs_homography_render_pose.tx;
  assign src_a_word[SRC_A_RT1] = regs_homography_render_pose.ty;
  assign src_a_word[SRC_A_RT2] = regs_homography_render_pose.tz;
  assign src_a_word[SRC_A_LT0] = regs_homography_latched_pose.tx;
  assign src_a_word[SRC_A_LT1] = regs_homography_latched_pose.ty;
  assign src_a_word[SRC_A_LT2] = regs_homography_latched_pose.tz;
  assign src_a_word[SRC_A_C30] = word_t'(1 << 30);
  assign src_b_word[SRC_B_C29] = word_t'(1 << 29);
  assign src_b_word[SRC_B_C18] = word_t'(1 << 18);
  assign src_b_word[SRC_B_ONE] = word_t'(1);

  // Focal plane
  assign src_a_word[SRC_A_PN0] = regs_homography_slice_cfg.plane_normal[0];
  assign src_a_word[SRC_A_PN1] = regs_homography_slice_cfg.plane_normal[1];
  assign src_a_word[SRC_A_PN2] = regs_homography_slice_cfg.plane_normal[2];
  assign src_b_word[SRC_B_PG] = regs_homography_slice_cfg.plane_inv_dist;

  // Left eye
  assign src_a_word[SRC_A_E0_FX] = regs_homography_slice_cfg.eye[0].src_fx;
  assign src_a_word[SRC_A_E0_FY] = regs_homography_slice_cfg.eye[0].src_fy;
  assign src_a_word[SRC_A_E0_CX] = regs_homography_slice_cfg.eye[0].src_cx;
  assign src_a_word[SRC_A_E0_CY] = regs_homography_slice_cfg.eye[0].src_cy;
  assign src_a_word[SRC_A_E0_EO0] = regs_homography_slice_cfg.eye[0].eye_offset[0];
  assign src_a_word[SRC_A_E0_EO1] = regs_homography_slice_cfg.eye[0].eye_offset[1];
  assign src_a_word[SRC_A_E0_EO2] = regs_homography_slice_cfg.eye[0].eye_offset[2];
  assign src_b_word[SRC_B_E0_EO0] = regs_homography_slice_cfg.eye[0].eye_offset[0];
  assign src_b_word[SRC_B_E0_EO1] = regs_homography_slice_cfg.eye[0].eye_offset[1];
  assign src_b_word[SRC_B_E0_EO2] = regs_homography_slice_cfg.eye[0].eye_offset[2];
  assign src_b_word[SRC_B_E0_K0] = regs_homography_slice_cfg.eye[0].kmesh_inv[0];
  assign src_b_word[SRC_B_E0_K1] = regs_homography_slice_cfg.eye[0].kmesh_inv[1];
  assign src_b_word[SRC_B_E0_K2] = regs_homography_slice_cfg.eye[0].kmesh_inv[2];
  assign src_b_word[SRC_B_E0_K3] = regs_homography_slice_cfg.eye[0].kmesh_inv[3];
  assign src_b_word[SRC_B_E0_K4] = regs_homography_slice_cfg.eye[0].kmesh_inv[4];
  assign src_b_word[SRC_B_E0_K5] = regs_homography_slice_cfg.eye[0].kmesh_inv[5];
  assign src_b_word[SRC_B_E0_K6] = regs_homography_slice_cfg.eye[0].kmesh_inv[6];
  assign src_b_word[SRC_B_E0_K7] = regs_homography_slice_cfg.eye[0].kmesh_inv[7];
  assign src_b_word[SRC_B_E0_K8] = regs_homography_slice_cfg.eye[0].kmesh_inv[8];

  // Right eye
  assign src_a_word[SRC_A_E1_FX] = regs_homography_slice_cfg.eye[1].src_fx;
  assign src_a_word[SRC_A_E1_FY] = regs_homography_slice_cfg.eye[1].src_fy;
  assign src_a_word[SRC_A_E1_CX] = regs_homography_slice_cfg.eye[1].src_cx;
  assign src_a_word[SRC_A_E1_CY] = regs_homography_slice_cfg.eye[1].src_cy;
  assign src_a_word[SRC_A_E1_EO0] = regs_homography_slice_cfg.eye[1].eye_offset[0];
  assign src_a_word[SRC_A_E1_EO1] = regs_homography_slice_cfg.eye[1].eye_offset[1];
  assign src_a_word[SRC_A_E1_EO2] = regs_homography_slice_cfg.eye[1].eye_offset[2];
  assign src_b_word[SRC_B_E1_EO0] = regs_homography_slice_cfg.eye[1].eye_offset[0];
  assign src_b_word[SRC_B_E1_EO1] = regs_homography_slice_cfg.eye[1].eye_offset[1];
  assign src_b_word[SRC_B_E1_EO2] = regs_homography_slice_cfg.eye[1].eye_offset[2];
  assign src_b_word[SRC_B_E1_K0] = regs_homography_slice_cfg.eye[1].kmesh_inv[0];
  assign src_b_word[SRC_B_E1_K1] = regs_homography_slice_cfg.eye[1].kmesh_inv[1];
  assign src_b_word[SRC_B_E1_K2] = regs_homography_slice_cfg.eye[1].kmesh_inv[2];
  assign src_b_word[SRC_B_E1_K3] = regs_homography_slice_cfg.eye[1].kmesh_inv[3];
  assign src_b_word[SRC_B_E1_K4] = regs_homography_slice_cfg.eye[1].kmesh_inv[4];
  assign src_b_word[SRC_B_E1_K5] = regs_homography_slice_cfg.eye[1].kmesh_inv[5];
  assign src_b_word[SRC_B_E1_K6] = regs_homography_slice_cfg.eye[1].kmesh_inv[6];
  assign src_b_word[SRC_B_E1_K7] = regs_homography_slice_cfg.eye[1].kmesh_inv[7];
  assign src_b_word[SRC_B_E1_K8] = regs_homography_slice_cfg.eye[1].kmesh_inv[8];

  // ===========================================================================
  // Operand select
  // ===========================================================================
  word_t [HOM_LANES-1:0] operand_a_s2;
  word_t [HOM_LANES-1:0] operand_b_s2;
  step_ctl_t ctl_q[STAGE_WRITE:STAGE_OPERAND];
  step_ctl_t ctl_s1;

  always_comb begin
    ctl_s1.write = step_s1.write;
    ctl_s1.dest = step_s1.dest;
    ctl_s1.shift = step_s1.shift;
    ctl_s1.round_down = step_s1.round_down;
    for (int lane = 0; lane < HOM_LANES; lane++) begin
      ctl_s1.enable[lane] = step_s1.lane[lane].enable;
      ctl_s1.negate[lane] = step_s1.lane[lane].negate;
    end
  end

  // Each lane muxes only the sources that its terms use
  for (genvar lane = 0; lane < HOM_LANES; lane++) begin : g_operand
    word_t lane_a_word[LANE_A_MAX];
    word_t lane_b_word[LANE_B_MAX];

    for (genvar index = 0; index < LANE_A_MAX; index++) begin : g_a
      if (index < LANE_A_COUNT[lane]) begin : g_used
        assign lane_a_word[index] = src_a_word[LANE_A_SRC[lane][index]];
      end else begin : g_unused
        assign lane_a_word[index] = '0;
      end
    end

    for (genvar index = 0; index < LANE_B_MAX; index++) begin : g_b
      if (index < LANE_B_COUNT[lane]) begin : g_used
        assign lane_b_word[index] = src_b_word[LANE_B_SRC[lane][index]];
      end else begin : g_unused
        assign lane_b_word[index] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (step_s1.write) begin
        operand_a_s2[lane] <= lane_a_word[step_s1.lane[lane].src_a];
        operand_b_s2[lane] <= lane_b_word[step_s1.lane[lane].src_b];
      end
    end
  end

  // Only the write flag needs a reset, the rest follows it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = STAGE_OPERAND; stage <= STAGE_WRITE; stage++) begin
        ctl_q[stage] <= '0;
      end
    end else if (seq_homography_frame_start) begin
      for (int stage = STAGE_OPERAND; stage <= STAGE_WRITE; stage++) begin
        ctl_q[stage].write <= 1'b0;
      end
    end else begin
      ctl_q[STAGE_OPERAND] <= ctl_s1;
      for (int stage = STAGE_OPERAND + 1; stage <= STAGE_WRITE; stage++) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Multiplier array
  // ===========================================================================
  logic mul_en;
  logic [HOM_LANES-1:0][PROD_W-1:0] product;

  assign mul_en = ctl_q[STAGE_OPERAND].write || ctl_q[STAGE_OPERAND+1].write
                  || ctl_q[STAGE_OPERAND+2].write;

  for (genvar lane = 0; lane < HOM_LANES; lane++) begin : g_lane
    bat_mul #(
        .A_W(WORD_W),
        .B_W(WORD_W)
    ) u_mul (
        .clk    (clk),
        .en     (mul_en),
        .a      (operand_a_s2[lane]),
        .b      (operand_b_s2[lane]),
        .product(product[lane])
    );
  end

  // ===========================================================================
  // Accumulate
  // ===========================================================================
  // A negated product enters as its complement, and the missing ones join
  // the rounding constant, so the five terms reduce without a carry chain.
  sum_t [HOM_LANES:0] term;
  sum_t level1_sum;
  sum_t level1_carry;
  sum_t level2_sum;
  sum_t level2_carry;
  sum_t csa_sum;
  sum_t csa_carry;
  logic [SUM_W-1:0] csa_sum_s6;
  logic [SUM_W-1:0] csa_carry_s6;
  logic [SUM_LOW_W:0] low_s7;
  logic [SUM_HIGH_W-1:0] high_sum_s7;
  logic [SUM_HIGH_W-1:0] high_carry_s7;
  sum_t total_s8;
  logic product_write;
  logic [HOM_LANES-1:0] product_enable;
  logic [HOM_LANES-1:0] product_negate;

  assign product_write  = ctl_q[STAGE_PRODUCT].write;
  assign product_enable = ctl_q[STAGE_PRODUCT].enable;
  assign product_negate = ctl_q[STAGE_PRODUCT].negate;

  // The rounding term is formed a stage early, off the product path
  logic round_write;
  hom_shift_e round_shift;
  logic round_down;
  logic [HOM_LANES-1:0] round_negated;
  logic [ROUND_W-1:0] round_base;
  logic [ROUND_W-1:0] round_term_s5;

  assign round_write   = ctl_q[STAGE_PRODUCT-1].write;
  assign round_shift   = ctl_q[STAGE_PRODUCT-1].shift;
  assign round_down    = ctl_q[STAGE_PRODUCT-1].round_down;
  assign round_negated = ctl_q[STAGE_PRODUCT-1].enable & ctl_q[STAGE_PRODUCT-1].negate;

  always_comb begin
    case (round_shift)
      SHIFT_18: round_base = ROUND_W'(1 << 17);
      SHIFT_28: round_base = ROUND_W'(1 << 27);
      SHIFT_29: round_base = ROUND_W'(1 << 28);
      SHIFT_30: round_base = ROUND_W'(1 << 29);
      default:  round_base = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (round_write) begin
      round_term_s5 <= round_base - ROUND_W'(round_down) + ROUND_W'($countones(round_negated));
    end
  end

  always_comb begin
    for (int lane = 0; lane < HOM_LANES; lane++) begin
      if (!product_enable[lane]) begin
        term[lane] = '0;
      end else if (product_negate[lane]) begin
        term[lane] = ~sum_t'($signed(product[lane]));
      end else begin
        term[lane] = sum_t'($signed(product[lane]));
      end
    end
    term[HOM_LANES] = sum_t'(round_term_s5);
  end

  function automatic sum_t csa_xor(sum_t first, sum_t second, sum_t third);
    return first ^ second ^ third;
  endfunction

  function automatic sum_t csa_majority(sum_t first, sum_t second, sum_t third);
    return ((first & second) | (first & third) | (second & third)) <<< 1;
  endfunction

  always_comb begin
    level1_sum   = csa_xor(term[0], term[1], term[2]);
    level1_carry = csa_majority(term[0], term[1], term[2]);
    level2_sum   = csa_xor(term[3], term[4], level1_sum);
    level2_carry = csa_majority(term[3], term[4], level1_sum);
    csa_sum      = csa_xor(level1_carry, level2_sum, level2_carry);
    csa_carry    = csa_majority(level1_carry, level2_sum, level2_carry);
  end

  always_ff @(posedge clk) begin
    if (product_write) begin
      csa_sum_s6   <= csa_sum;
      csa_carry_s6 <= csa_carry;
    end
  end

  // The stage 6 sums are kept unsigned and widened by concatenation, because
  // the synthesized netlist sign-extended a size cast of a part-select of a
  // signed register.
  always_ff @(posedge clk) begin
    if (ctl_q[STAGE_PRODUCT+1].write) begin
      low_s7 <= {1'b0, csa_sum_s6[SUM_LOW_W-1:0]} + {1'b0, csa_carry_s6[SUM_LOW_W-1:0]};
      high_sum_s7 <= csa_sum_s6[SUM_W-1:SUM_LOW_W];
      high_carry_s7 <= csa_carry_s6[SUM_W-1:SUM_LOW_W];
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_q[STAGE_PRODUCT+2].write) begin
      total_s8 <= {
        high_sum_s7 + high_carry_s7 + SUM_HIGH_W'(low_s7[SUM_LOW_W]), low_s7[SUM_LOW_W-1:0]
      };
    end
  end

  // ===========================================================================
  // Shift, saturate and write
  // ===========================================================================
  logic write_enable;
  hom_reg_e write_dest;
  hom_shift_e write_shift;
  sum_t shifted;
  word_t result;

  assign write_enable = ctl_q[STAGE_WRITE].write;
  assign write_dest   = ctl_q[STAGE_WRITE].dest;
  assign write_shift  = ctl_q[STAGE_WRITE].shift;

  always_comb begin
    case (write_shift)
      SHIFT_18: shifted = total_s8 >>> 18;
      SHIFT_28: shifted = total_s8 >>> 28;
      SHIFT_29: shifted = total_s8 >>> 29;
      SHIFT_30: shifted = total_s8 >>> 30;
      default:  shifted = total_s8;
    endcase
    if (shifted[SUM_W-1:WORD_W-1] == '0 || shifted[SUM_W-1:WORD_W-1] == '1) begin
      result = shifted[WORD_W-1:0];
    end else if (shifted[SUM_W-1]) begin
      result = {1'b1, {(WORD_W - 1) {1'b0}}};
    end else begin
      result = {1'b0, {(WORD_W - 1) {1'b1}}};
    end
  end

  always_ff @(posedge clk) begin
    if (write_enable) begin
      reg_q[write_dest] <= result;
    end
  end

  // ===========================================================================
  // First-band hold
  // ===========================================================================
  // A walker reports no slice from the frame start until it takes up its first
  // band, so until then an eye that renders the frame holds slice 0. An eye
  // that renders nothing never reports and is left out, to avoid a store that
  // waits for the rest of the frame. The levels are the ones the walker tests
  // at its own frame begin, and they change only at a frame start.
  logic [NUM_EYES-1:0] eye_render;
  logic [NUM_EYES-1:0] first_hold_q;
  logic [NUM_EYES-1:0] first_report;

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_render
    assign eye_render[eye] = eye_renders(
        regs_homography_frame_cfg.enable,
        regs_homography_mesh_valid[eye],
        regs_homography_eye_buf[eye].valid,
        regs_homography_frame_cfg.active_height
    );
  end

  assign first_report = first_hold_q & walk_homography_slice_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_hold_q <= '0;
    end else if (seq_homography_frame_start) begin
      first_hold_q <= '1;
    end else if (first_report != '0) begin
      first_hold_q <= first_hold_q & ~first_report;
    end
  end

  // ===========================================================================
  // Buffer store
  // ===========================================================================
  // A buffer is written only while its eye does not hold the slice the buffer
  // holds.
  logic buffer_select;
  logic [NUM_EYES-1:0][1:0] hbuf_valid_q;
  logic [NUM_EYES-1:0][1:0][SLICE_W-1:0] hbuf_slice_q;
  bat_hmat_t [NUM_EYES-1:0][1:0] hbuf_hmat_q;

  assign buffer_select = slice_q[0];

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_store
    logic walker_on_buffer;
    logic first_band_on_buffer;

    assign walker_on_buffer = walk_homography_slice_valid[eye]
                              && (walk_homography_slice[eye] == hbuf_slice_q[eye][buffer_select]);
    assign first_band_on_buffer = first_hold_q[eye] && !walk_homography_slice_valid[eye]
                                  && eye_render[eye] && (hbuf_slice_q[eye][buffer_select] == '0);
    assign store_now[eye] = (state_q == STATE_STORE) && store_pending_q[eye]
                            && !(hbuf_valid_q[eye][buffer_select]
                                 && (walker_on_buffer || first_band_on_buffer))
                            && !seq_homography_frame_start;

    for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hbuf_valid_q[eye][buffer] <= 1'b0;
          hbuf_slice_q[eye][buffer] <= '0;
        end else if (seq_homography_frame_start) begin
          hbuf_valid_q[eye][buffer] <= 1'b0;
        end else if (store_now[eye] && (buffer_select == 1'(buffer))) begin
          hbuf_valid_q[eye][buffer] <= 1'b1;
          hbuf_slice_q[eye][buffer] <= slice_q;
        end
      end

      always_ff @(posedge clk) begin
        if (store_now[eye] && (buffer_select == 1'(buffer))) begin
          for (int row = 0; row < 3; row++) begin
            for (int column = 0; column < 3; column++) begin
              hbuf_hmat_q[eye][buffer].m[row][column] <= reg_q[HMAT_REG[eye][row*3+column]];
            end
          end
        end
      end

      assign homography_units_hbuf[eye][buffer].valid = hbuf_valid_q[eye][buffer];
      assign homography_units_hbuf[eye][buffer].slice = hbuf_slice_q[eye][buffer];
      assign homography_units_hbuf[eye][buffer].hmat  = hbuf_hmat_q[eye][buffer];
    end
  end

endmodule
