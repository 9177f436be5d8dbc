// =============================================================================
// bat_vxform.sv: shared corner projection pipeline
// =============================================================================

module bat_vxform
  import bat_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Homography buffers, [eye][slice mod 2]
    input bat_hbuf_t [NUM_EYES-1:0][1:0] homography_vxform_hbuf,

    // Corner requests per eye
    input  logic            [NUM_EYES-1:0] walk_vxform_corner_req_valid,
    output logic            [NUM_EYES-1:0] vxform_walk_corner_req_ready,
    input  bat_corner_req_t [NUM_EYES-1:0] walk_vxform_corner_req,

    // Corner results per eye, in request order
    output logic        [NUM_EYES-1:0] vxform_walk_corner_valid,
    output bat_corner_t [NUM_EYES-1:0] vxform_walk_corner
);

  // ===========================================================================
  // Widths and stages
  // ===========================================================================
  localparam int SUM_W = 54;  // X, Y and W sums
  localparam int SUM_LOW_W = 27;
  localparam int SUM_HIGH_W = SUM_W - SUM_LOW_W;
  localparam int PROD_W = HMAT_W + IDIR_W;
  localparam int ROUNDED_W = SUM_W - 16;
  localparam int WM_W = 24;
  localparam int RECIP_W = 30;
  localparam int COORD_PROD_W = HMAT_W + RECIP_W;
  localparam int SHIFTED_W = 33;
  localparam int W_MIN_EXP = 40;
  localparam int W_MAX_EXP = 48;
  localparam int RECIP_LATENCY = 15;
  localparam logic signed [ROUNDED_W-1:0] NUMER_MAX = ROUNDED_W'((64'sd1 <<< (HMAT_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] NUMER_MIN = ROUNDED_W'(-(64'sd1 <<< (HMAT_W - 1)));
  localparam logic signed [SHIFTED_W-1:0] CORNER_MAX = SHIFTED_W'((64'sd1 <<< (CORNER_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] CORNER_MIN = SHIFTED_W'(-(64'sd1 <<< (CORNER_W - 1)));

  // Stage numbers count cycles after the request is taken
  localparam int STAGE_MUL = 2;
  localparam int STAGE_CSA = STAGE_MUL + MUL_LATENCY + 1;
  localparam int STAGE_SUM = STAGE_CSA + 2;
  localparam int STAGE_NORM = STAGE_SUM + 1;
  localparam int STAGE_SAT = STAGE_NORM + 1;
  localparam int STAGE_RECIP = STAGE_NORM + RECIP_LATENCY;
  localparam int STAGE_COORD = STAGE_RECIP + MUL_LATENCY;
  localparam int STAGE_SHIFT = STAGE_COORD + 1;
  localparam int STAGE_ROUND = STAGE_SHIFT + 1;
  localparam int STAGE_OUT = STAGE_ROUND + 1;

  // Cycles from the request handshake to the result push
  localparam int LATENCY = STAGE_OUT;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // ===========================================================================
  // Valid and eye tracking
  // ===========================================================================
  logic [LATENCY:1] valid_q;
  logic [LATENCY:1] eye_q;
  logic [NUM_EYES-1:0] grant;
  logic take;
  logic take_eye;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      eye_q   <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], take};
      eye_q   <= {eye_q[LATENCY-1:1], take_eye};
    end
  end

  // ===========================================================================
  // Round-robin arbitration
  // ===========================================================================
  logic priority_eye_q;

  assign grant[0] = walk_vxform_corner_req_valid[0]
                    && (!walk_vxform_corner_req_valid[1] || !priority_eye_q);
  assign grant[1] = walk_vxform_corner_req_valid[1]
                    && (!walk_vxform_corner_req_valid[0] || priority_eye_q);
  assign take = |grant;
  assign take_eye = grant[1];
  assign vxform_walk_corner_req_ready = grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_eye_q <= 1'b0;
    end else if (take) begin
      priority_eye_q <= !take_eye;
    end
  end

  // ===========================================================================
  // Request and matrix select
  // ===========================================================================
  logic req_hsel_s1;
  logic req_dir_valid_s1;
  logic signed [IDIR_W-1:0] req_dir_x_s1;
  logic signed [IDIR_W-1:0] req_dir_y_s1;
  bat_hmat_t hmat_s2;
  logic signed [IDIR_W-1:0] dir_x_s2;
  logic signed [IDIR_W-1:0] dir_y_s2;
  logic dir_valid_s2;

  always_ff @(posedge clk) begin
    if (take) begin
      req_hsel_s1      <= walk_vxform_corner_req[take_eye].hsel;
      req_dir_valid_s1 <= walk_vxform_corner_req[take_eye].dir_valid;
      req_dir_x_s1     <= walk_vxform_corner_req[take_eye].dir_x;
      req_dir_y_s1     <= walk_vxform_corner_req[take_eye].dir_y;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      hmat_s2      <= homography_vxform_hbuf[eye_q[1]][req_hsel_s1].hmat;
      dir_x_s2     <= req_dir_x_s1;
      dir_y_s2     <= req_dir_y_s1;
      dir_valid_s2 <= req_dir_valid_s1;
    end
  end

  // ===========================================================================
  // Row products
  // ===========================================================================
  logic mul_en;
  prod_t [2:0] col0_product;
  prod_t [2:0] col1_product;
  logic signed [2:0][HMAT_W-1:0] offset_delay_q[STAGE_CSA-1:STAGE_MUL+1];
  logic dir_valid_delay_q[STAGE_CSA-1:STAGE_MUL+1];

  assign mul_en = |valid_q[STAGE_CSA-2:STAGE_MUL];

  for (genvar row = 0; row < 3; row++) begin : g_row_mul
    bat_mul #(
        .A_W(HMAT_W),
        .B_W(IDIR_W)
    ) u_mul_col0 (
        .clk    (clk),
        .en     (mul_en),
        .a      (hmat_s2.m[row][0]),
        .b      (dir_x_s2),
        .product(col0_product[row])
    );

    bat_mul #(
        .A_W(HMAT_W),
        .B_W(IDIR_W)
    ) u_mul_col1 (
        .clk    (clk),
        .en     (mul_en),
        .a      (hmat_s2.m[row][1]),
        .b      (dir_y_s2),
        .product(col1_product[row])
    );
  end

  always_ff @(posedge clk) begin
    if (valid_q[STAGE_MUL]) begin
      for (int row = 0; row < 3; row++) begin
        offset_delay_q[STAGE_MUL+1][row] <= hmat_s2.m[row][2];
      end
      dir_valid_delay_q[STAGE_MUL+1] <= dir_valid_s2;
    end
    for (int stage = STAGE_MUL + 2; stage < STAGE_CSA; stage++) begin
      if (valid_q[stage-1]) begin
        offset_delay_q[stage]    <= offset_delay_q[stage-1];
        dir_valid_delay_q[stage] <= dir_valid_delay_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Row sums
  // ===========================================================================
  // Each sum of three terms goes through a carry-save stage and a split
  // carry-propagate add, so no stage holds an add wider than 28 bits.
  logic [2:0][SUM_W-1:0] csa_sum_s6;
  logic [2:0][SUM_W-1:0] csa_carry_s6;
  logic [2:0][SUM_LOW_W:0] low_s7;
  logic [2:0][SUM_HIGH_W-1:0] high_sum_s7;
  logic [2:0][SUM_HIGH_W-1:0] high_carry_s7;
  sum_t [2:0] row_sum_s8;
  logic dir_valid_s6;
  logic dir_valid_s7;
  logic dir_valid_s8;

  always_ff @(posedge clk) begin
    if (valid_q[STAGE_CSA-1]) begin
      for (int row = 0; row < 3; row++) begin
        csa_sum_s6[row] <= sum_t'($signed(
            col0_product[row]
        )) ^ sum_t'($signed(
            col1_product[row]
        )) ^ (sum_t'($signed(
            offset_delay_q[STAGE_CSA-1][row]
        )) <<< 16);
        csa_carry_s6[row] <= ((sum_t'($signed(
            col0_product[row]
        )) & sum_t'($signed(
            col1_product[row]
        ))) | (sum_t'($signed(
            col0_product[row]
        )) & (sum_t'($signed(
            offset_delay_q[STAGE_CSA-1][row]
        )) <<< 16)) | (sum_t'($signed(
            col1_product[row]
        )) & (sum_t'($signed(
            offset_delay_q[STAGE_CSA-1][row]
        )) <<< 16))) <<< 1;
      end
      dir_valid_s6 <= dir_valid_delay_q[STAGE_CSA-1];
    end
  end

  // The stage 6 sums are kept unsigned and widened by concatenation, because
  // the synthesized netlist sign-extended a size cast of a part-select of a
  // signed register.
  always_ff @(posedge clk) begin
    if (valid_q[STAGE_CSA]) begin
      for (int row = 0; row < 3; row++) begin
        low_s7[row] <= {1'b0, csa_sum_s6[row][SUM_LOW_W-1:0]}
                       + {1'b0, csa_carry_s6[row][SUM_LOW_W-1:0]};
        high_sum_s7[row] <= csa_sum_s6[row][SUM_W-1:SUM_LOW_W];
        high_carry_s7[row] <= csa_carry_s6[row][SUM_W-1:SUM_LOW_W];
      end
      dir_valid_s7 <= dir_valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[STAGE_CSA+1]) begin
      for (int row = 0; row < 3; row++) begin
        row_sum_s8[row] <= {
          high_sum_s7[row] + high_carry_s7[row] + SUM_HIGH_W'(low_s7[row][SUM_LOW_W]),
          low_s7[row][SUM_LOW_W-1:0]
        };
      end
      dir_valid_s8 <= dir_valid_s7;
    end
  end

  // ===========================================================================
  // Validity, normalisation and rounding
  // ===========================================================================
  sum_t w_sum;
  logic w_above_min;
  logic w_below_max;
  logic [2:0] norm_shift;
  logic [WM_W-1:0] wm;
  logic valid_point_s9;
  logic [2:0] norm_shift_s9;
  logic [WM_W-1:0] wm_s9;
  logic signed [1:0][ROUNDED_W-1:0] rounded_s9;

  assign w_sum = row_sum_s8[2];

  // 2^40 < W < 2^48: nonnegative, nothing above bit 47, and more than bit 40
  // alone within bits 47 to 0
  assign w_below_max = (w_sum[SUM_W-1:W_MAX_EXP] == '0);
  assign w_above_min = (w_sum[W_MAX_EXP-1:W_MIN_EXP+1] != '0)
                       || (w_sum[W_MIN_EXP] && (w_sum[W_MIN_EXP-1:0] != '0));

  always_comb begin
    norm_shift = 3'd7;
    for (int bit_index = W_MIN_EXP; bit_index < W_MAX_EXP; bit_index++) begin
      if (w_sum[bit_index]) begin
        norm_shift = 3'(W_MAX_EXP - 1 - bit_index);
      end
    end
  end

  always_comb begin
    wm = '0;
    for (int shift = 0; shift < 8; shift++) begin
      if (norm_shift == 3'(shift)) begin
        wm = w_sum[W_MAX_EXP-1-shift-:WM_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[STAGE_SUM]) begin
      valid_point_s9 <= dir_valid_s8 && w_above_min && w_below_max;
      norm_shift_s9  <= norm_shift;
      wm_s9          <= wm;
      // The round bit is widened by concatenation, because the synthesized
      // netlist sign-extended a size cast of a bit of a signed register.
      for (int row = 0; row < 2; row++) begin
        rounded_s9[row] <= row_sum_s8[row][SUM_W-1:16]
                           + {{(ROUNDED_W - 1) {1'b0}}, row_sum_s8[row][15]};
      end
    end
  end

  // ===========================================================================
  // Reciprocal
  // ===========================================================================
  logic [RECIP_W-1:0] recip;

  bat_recip #(
      .LATENCY(RECIP_LATENCY)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[STAGE_NORM]),
      .in_wm    (wm_s9),
      .out_recip(recip)
  );

  // ===========================================================================
  // Saturated numerators, held until the reciprocal is ready
  // ===========================================================================
  localparam int HOLD_FIRST = STAGE_SAT;
  localparam int HOLD_LAST = STAGE_RECIP;

  logic signed [1:0][HMAT_W-1:0] numer_q[HOLD_LAST:HOLD_FIRST];
  logic [2:0] shift_hold_q[STAGE_SHIFT:HOLD_FIRST];
  logic valid_point_hold_q[STAGE_OUT-1:HOLD_FIRST];

  function automatic logic signed [HMAT_W-1:0] sat_rounded(logic signed [ROUNDED_W-1:0] value);
    if (value > NUMER_MAX) begin
      return {1'b0, {(HMAT_W - 1) {1'b1}}};
    end else if (value < NUMER_MIN) begin
      return {1'b1, {(HMAT_W - 1) {1'b0}}};
    end
    return value[HMAT_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[STAGE_NORM]) begin
      for (int row = 0; row < 2; row++) begin
        numer_q[HOLD_FIRST][row] <= sat_rounded(rounded_s9[row]);
      end
      shift_hold_q[HOLD_FIRST] <= norm_shift_s9;
      valid_point_hold_q[HOLD_FIRST] <= valid_point_s9;
    end
    for (int stage = HOLD_FIRST + 1; stage <= HOLD_LAST; stage++) begin
      if (valid_q[stage-1]) begin
        numer_q[stage] <= numer_q[stage-1];
      end
    end
    for (int stage = HOLD_FIRST + 1; stage <= STAGE_SHIFT; stage++) begin
      if (valid_q[stage-1]) begin
        shift_hold_q[stage] <= shift_hold_q[stage-1];
      end
    end
    for (int stage = HOLD_FIRST + 1; stage < STAGE_OUT; stage++) begin
      if (valid_q[stage-1]) begin
        valid_point_hold_q[stage] <= valid_point_hold_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Coordinate products
  // ===========================================================================
  logic coord_mul_en;
  logic signed [1:0][COORD_PROD_W-1:0] coord_product;

  assign coord_mul_en = |valid_q[STAGE_COORD-1:STAGE_RECIP];

  for (genvar row = 0; row < 2; row++) begin : g_coord_mul
    bat_mul #(
        .A_W     (HMAT_W),
        .B_W     (RECIP_W),
        .A_SIGNED(1'b1),
        .B_SIGNED(1'b0)
    ) u_mul_coord (
        .clk    (clk),
        .en     (coord_mul_en),
        .a      (numer_q[HOLD_LAST][row]),
        .b      (recip),
        .product(coord_product[row])
    );
  end

  // ===========================================================================
  // Final rounding and saturation
  // ===========================================================================
  // The product is shifted right by 37 - s, that is 30 to 37 bits
  logic signed [1:0][SHIFTED_W-1:0] shifted;
  logic [1:0] round_bit;
  logic signed [1:0][SHIFTED_W-1:0] shifted_s28;
  logic [1:0] round_bit_s28;
  logic signed [1:0][SHIFTED_W-1:0] rounded_s29;
  bat_corner_t corner_s30;

  always_comb begin
    shifted   = '0;
    round_bit = '0;
    for (int row = 0; row < 2; row++) begin
      for (int shift = 0; shift < 8; shift++) begin
        if (shift_hold_q[STAGE_COORD] == 3'(shift)) begin
          shifted[row]   = SHIFTED_W'($signed(coord_product[row]) >>> (37 - shift));
          round_bit[row] = coord_product[row][36-shift];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[STAGE_COORD]) begin
      shifted_s28   <= shifted;
      round_bit_s28 <= round_bit;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[STAGE_SHIFT]) begin
      for (int row = 0; row < 2; row++) begin
        rounded_s29[row] <= shifted_s28[row] + SHIFTED_W'(round_bit_s28[row]);
      end
    end
  end

  function automatic logic signed [CORNER_W-1:0] sat_corner(logic signed [SHIFTED_W-1:0] value);
    if (value > CORNER_MAX) begin
      return {1'b0, {(CORNER_W - 1) {1'b1}}};
    end else if (value < CORNER_MIN) begin
      return {1'b1, {(CORNER_W - 1) {1'b0}}};
    end
    return value[CORNER_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[STAGE_ROUND]) begin
      corner_s30.valid_point <= valid_point_hold_q[STAGE_ROUND];
      corner_s30.u <= valid_point_hold_q[STAGE_ROUND] ? sat_corner(rounded_s29[0]) : '0;
      corner_s30.v <= valid_point_hold_q[STAGE_ROUND] ? sat_corner(rounded_s29[1]) : '0;
    end
  end

  // ===========================================================================
  // Result push
  // ===========================================================================
  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_push
    assign vxform_walk_corner_valid[eye] = valid_q[STAGE_OUT] && (eye_q[STAGE_OUT] == 1'(eye));
    assign vxform_walk_corner[eye] = corner_s30;
  end

endmodule
