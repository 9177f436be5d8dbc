// =============================================================================
// bat_recip.sv: pipelined reciprocal with two Newton steps
// =============================================================================

module bat_recip
  import bat_pkg::*;
#(
    parameter int LATENCY = 15
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  logic [23:0] in_wm,
    output logic [29:0] out_recip
);

  localparam int WM_W = 24;
  localparam int SEED_W = 16;
  localparam int E1_W = 20;
  localparam int Y1_W = 24;
  localparam int E2_W = 30;
  localparam int Y2_W = 30;
  localparam int P1_W = WM_W + SEED_W;
  localparam int P2_W = SEED_W + E1_W;
  localparam int P3_W = WM_W + Y1_W;
  localparam int P4_W = Y1_W + E2_W;

  // Stage numbers count cycles after the input
  localparam int STAGE_E1 = 1 + MUL_LATENCY;
  localparam int STAGE_Y1 = STAGE_E1 + 1 + MUL_LATENCY;
  localparam int STAGE_E2 = STAGE_Y1 + MUL_LATENCY;
  localparam int STAGE_Y2 = STAGE_E2 + 1 + MUL_LATENCY;

  if (LATENCY != STAGE_Y2) begin : g_bad_latency
    $fatal(1, "bat_recip: the pipeline has a fixed latency of %0d", STAGE_Y2);
  end

  // ===========================================================================
  // Valid tracking
  // ===========================================================================
  logic [LATENCY:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], in_valid};
    end
  end

  // ===========================================================================
  // Seed
  // ===========================================================================
  logic [SEED_W-1:0] seed_lookup;
  logic [  WM_W-1:0] wm_s1;
  logic [SEED_W-1:0] y0_s1;

  bat_recip_seed u_seed (
      .index(in_wm[22:15]),
      .seed (seed_lookup)
  );

  always_ff @(posedge clk) begin
    if (in_valid) begin
      wm_s1 <= in_wm;
      y0_s1 <= seed_lookup;
    end
  end

  // ===========================================================================
  // First Newton step
  // ===========================================================================
  logic [P1_W-1:0] wm_y0_product;
  logic [WM_W-1:0] wm_delay_q[STAGE_E1+1:2];
  logic [SEED_W-1:0] y0_delay_q[STAGE_E1+1:2];
  logic [E1_W-1:0] e1_s5;
  logic mul1_en;

  assign mul1_en = |valid_q[STAGE_E1-1:1];

  bat_mul #(
      .A_W     (WM_W),
      .B_W     (SEED_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_mul_wm_y0 (
      .clk    (clk),
      .en     (mul1_en),
      .a      (wm_s1),
      .b      (y0_s1),
      .product(wm_y0_product)
  );

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      wm_delay_q[2] <= wm_s1;
      y0_delay_q[2] <= y0_s1;
    end
    for (int stage = 3; stage <= STAGE_E1 + 1; stage++) begin
      if (valid_q[stage-1]) begin
        wm_delay_q[stage] <= wm_delay_q[stage-1];
        y0_delay_q[stage] <= y0_delay_q[stage-1];
      end
    end
  end

  // The difference 2^40 - Wm*y0 is always positive, so its top bits are
  // 2^20 minus the product's top bits, one less when its low bits are nonzero.
  always_ff @(posedge clk) begin
    if (valid_q[STAGE_E1]) begin
      e1_s5 <= E1_W'((E1_W + 1)'(1 << E1_W) - (E1_W + 1)'(wm_y0_product[P1_W-1:E1_W])
                     - (E1_W + 1)'(|wm_y0_product[E1_W-1:0]));
    end
  end

  // The shift drops the low product bits, and the top bit is zero because y1
  // stays below 2^24 for every input.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [P2_W-1:0] y0_e1_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Y1_W-1:0] y1;
  logic mul2_en;

  assign mul2_en = |valid_q[STAGE_Y1-1:STAGE_E1+1];

  bat_mul #(
      .A_W     (SEED_W),
      .B_W     (E1_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_mul_y0_e1 (
      .clk    (clk),
      .en     (mul2_en),
      .a      (y0_delay_q[STAGE_E1+1]),
      .b      (e1_s5),
      .product(y0_e1_product)
  );

  assign y1 = y0_e1_product[Y1_W+10:11];

  // ===========================================================================
  // Second Newton step
  // ===========================================================================
  logic [WM_W-1:0] wm_late_q[STAGE_Y1:STAGE_E1+2];
  logic [Y1_W-1:0] y1_delay_q[STAGE_E2+1:STAGE_Y1+1];
  logic [P3_W-1:0] wm_y1_product;
  logic [E2_W-1:0] e2_s12;
  logic mul3_en;

  always_ff @(posedge clk) begin
    if (valid_q[STAGE_E1+1]) begin
      wm_late_q[STAGE_E1+2] <= wm_delay_q[STAGE_E1+1];
    end
    for (int stage = STAGE_E1 + 3; stage <= STAGE_Y1; stage++) begin
      if (valid_q[stage-1]) begin
        wm_late_q[stage] <= wm_late_q[stage-1];
      end
    end
  end

  assign mul3_en = |valid_q[STAGE_E2-1:STAGE_Y1];

  bat_mul #(
      .A_W     (WM_W),
      .B_W     (Y1_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_mul_wm_y1 (
      .clk    (clk),
      .en     (mul3_en),
      .a      (wm_late_q[STAGE_Y1]),
      .b      (y1),
      .product(wm_y1_product)
  );

  always_ff @(posedge clk) begin
    if (valid_q[STAGE_Y1]) begin
      y1_delay_q[STAGE_Y1+1] <= y1;
    end
    for (int stage = STAGE_Y1 + 2; stage <= STAGE_E2 + 1; stage++) begin
      if (valid_q[stage-1]) begin
        y1_delay_q[stage] <= y1_delay_q[stage-1];
      end
    end
  end

  // Same form as the first step, 2^48 - Wm*y1 shifted by 18
  always_ff @(posedge clk) begin
    if (valid_q[STAGE_E2]) begin
      e2_s12 <= E2_W'((E2_W + 1)'(1 << E2_W) - (E2_W + 1)'(wm_y1_product[P3_W-1:18])
                      - (E2_W + 1)'(|wm_y1_product[17:0]));
    end
  end

  // The result stays below 2^30, so the top product bit is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [P4_W-1:0] y1_e2_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic mul4_en;

  assign mul4_en = |valid_q[STAGE_Y2-1:STAGE_E2+1];

  bat_mul #(
      .A_W     (Y1_W),
      .B_W     (E2_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_mul_y1_e2 (
      .clk    (clk),
      .en     (mul4_en),
      .a      (y1_delay_q[STAGE_E2+1]),
      .b      (e2_s12),
      .product(y1_e2_product)
  );

  assign out_recip = y1_e2_product[Y2_W+22:23];

endmodule
