// =============================================================================
// bat_mul.sv: three-stage pipelined multiplier up to 34x34
// =============================================================================

module bat_mul #(
    parameter int A_W      = 16,
    parameter int B_W      = 16,
    parameter bit A_SIGNED = 1'b1,
    parameter bit B_SIGNED = 1'b1
) (
    input  logic               clk,
    input  logic               en,
    input  logic [    A_W-1:0] a,
    input  logic [    B_W-1:0] b,
    output logic [A_W+B_W-1:0] product
);

  localparam int PROD_W = A_W + B_W;
  localparam int PART_W = 17;
  localparam int PART_EXT_W = PART_W + 1;
  localparam int PP_W = 2 * PART_EXT_W;
  localparam int MAX_OPERAND_W = 2 * PART_W;

  typedef logic signed [PART_EXT_W-1:0] part_t;
  typedef logic signed [PP_W-1:0] partial_t;
  typedef logic signed [PROD_W-1:0] wide_t;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if (A_W < 1 || A_W > MAX_OPERAND_W || B_W < 1 || B_W > MAX_OPERAND_W) begin : g_bad_width
    $fatal(1, "bat_mul: operand widths must be 1 to 34 bits");
  end
  if (bat_pkg::MUL_LATENCY != 3) begin : g_bad_latency
    $fatal(1, "bat_mul: pipeline is built for a latency of 3");
  end

  // ===========================================================================
  // Operand split
  // ===========================================================================
  // An operand wider than 17 bits is cut into an unsigned low part and a high
  // part that carries the sign, so every partial product stays 17x17.
  part_t a_low;
  part_t a_high;
  part_t b_low;
  part_t b_high;

  if (A_W > PART_W) begin : g_a_split
    assign a_low = part_t'({1'b0, a[PART_W-1:0]});
    assign a_high = part_t'({{(PART_EXT_W - A_W + PART_W) {A_SIGNED & a[A_W-1]}}, a[A_W-1:PART_W]});
  end else begin : g_a_single
    assign a_low  = part_t'({{(PART_EXT_W - A_W) {A_SIGNED & a[A_W-1]}}, a});
    assign a_high = '0;
  end

  if (B_W > PART_W) begin : g_b_split
    assign b_low = part_t'({1'b0, b[PART_W-1:0]});
    assign b_high = part_t'({{(PART_EXT_W - B_W + PART_W) {B_SIGNED & b[B_W-1]}}, b[B_W-1:PART_W]});
  end else begin : g_b_single
    assign b_low  = part_t'({{(PART_EXT_W - B_W) {B_SIGNED & b[B_W-1]}}, b});
    assign b_high = '0;
  end

  // ===========================================================================
  // Stage 1: partial products
  // ===========================================================================
  partial_t pp_low_low_s1;
  partial_t pp_low_high_s1;
  partial_t pp_high_low_s1;
  partial_t pp_high_high_s1;

  always_ff @(posedge clk) begin
    if (en) begin
      pp_low_low_s1   <= a_low * b_low;
      pp_low_high_s1  <= a_low * b_high;
      pp_high_low_s1  <= a_high * b_low;
      pp_high_high_s1 <= a_high * b_high;
    end
  end

  // ===========================================================================
  // Stage 2: pair sums
  // ===========================================================================
  // Sums are kept modulo 2^PROD_W, which holds the exact product for every
  // signedness combination.
  wide_t pair_low_s2;
  wide_t pair_high_s2;

  always_ff @(posedge clk) begin
    if (en) begin
      pair_low_s2  <= wide_t'(pp_low_low_s1) + (wide_t'(pp_low_high_s1) <<< PART_W);
      pair_high_s2 <= wide_t'(pp_high_low_s1) + (wide_t'(pp_high_high_s1) <<< PART_W);
    end
  end

  // ===========================================================================
  // Stage 3: final sum
  // ===========================================================================
  wide_t product_s3;

  always_ff @(posedge clk) begin
    if (en) begin
      product_s3 <= pair_low_s2 + (pair_high_s2 <<< PART_W);
    end
  end

  assign product = product_s3;

endmodule
