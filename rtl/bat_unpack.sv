// =============================================================================
// bat_unpack.sv: read beat to 16-bit linear texels
// =============================================================================

module bat_unpack
  import bat_pkg::*;
(
    input  bat_format_e                    format,
    // Alpha bits that no format reads
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [ AXI_DATA_W-1:0] data,
    /* verilator lint_on UNUSEDSIGNAL */
    output bat_lin_rgb_t [TILE_TEXELS-1:0] texel
);

  localparam int WORD_W = 32;
  localparam int COLOR_W = 30;
  localparam int HALF_W = 16;
  localparam int HALF_COLOR_W = 3 * HALF_W;
  localparam int HALF_TEXEL_W = 4 * HALF_W;
  localparam int HALF_TEXELS = AXI_DATA_W / HALF_TEXEL_W;
  localparam int BYTE_W = 8;
  localparam int UNORM10_W = 10;
  localparam int EXP_W = 5;
  localparam int MANT_W = 10;
  localparam int EXP_MAX = (1 << EXP_W) - 1;
  localparam int EXP_SHIFT_DOWN = 8;
  localparam int EXP_SATURATE = 15;
  localparam logic [LIN_W-1:0] LIN_MAX = '1;

  // ===========================================================================
  // Component conversions
  // ===========================================================================
  function automatic logic [LIN_W-1:0] unorm8_to_lin(logic [BYTE_W-1:0] value);
    return {value, value};
  endfunction

  function automatic logic [LIN_W-1:0] unorm10_to_lin(logic [UNORM10_W-1:0] value);
    return {value, value[UNORM10_W-1-:LIN_W-UNORM10_W]};
  endfunction

  // Exponents 0 and 1 share one scale, so a denormal is a right shift by 8 of
  // its mantissa with the hidden bit clear.
  function automatic logic [LIN_W-1:0] half_to_lin(logic [HALF_W-1:0] value);
    logic              sign;
    logic [ EXP_W-1:0] exponent;
    logic [MANT_W-1:0] mantissa;
    logic [  MANT_W:0] significand;
    logic [  MANT_W:0] shifted_down;
    logic [  MANT_W:0] rounded;
    logic [ LIN_W-1:0] shifted_up;
    logic [ EXP_W-1:0] down_amount;
    logic [ EXP_W-1:0] up_amount;

    sign = value[HALF_W-1];
    exponent = value[HALF_W-2-:EXP_W];
    mantissa = value[MANT_W-1:0];
    significand = {(exponent != '0), mantissa};

    down_amount = (exponent == '0) ? EXP_W'(EXP_SHIFT_DOWN - 1) : EXP_W'(EXP_SHIFT_DOWN) - exponent;
    shifted_down = significand >> down_amount;
    rounded = (MANT_W + 1)'(shifted_down[MANT_W:1]) + (MANT_W + 1)'(shifted_down[0]);

    up_amount = exponent - EXP_W'(EXP_SHIFT_DOWN + 1);
    shifted_up = LIN_W'(significand) << up_amount;

    if (sign) begin
      return '0;
    end else if (exponent == EXP_W'(EXP_MAX)) begin
      return (mantissa == '0) ? LIN_MAX : '0;
    end else if (exponent <= EXP_W'(EXP_SHIFT_DOWN)) begin
      return LIN_W'(rounded);
    end else if (exponent >= EXP_W'(EXP_SATURATE)) begin
      return LIN_MAX;
    end else begin
      return shifted_up;
    end
  endfunction

  // ===========================================================================
  // Per texel
  // ===========================================================================
  for (genvar index = 0; index < TILE_TEXELS; index++) begin : g_texel
    logic [COLOR_W-1:0] word;
    logic [HALF_COLOR_W-1:0] half_texel;
    bat_lin_rgb_t unorm8;
    bat_lin_rgb_t srgb;
    bat_lin_rgb_t unorm10;
    bat_lin_rgb_t half;

    // Alpha bits are not read
    assign word = data[index*WORD_W+:COLOR_W];
    assign half_texel = data[(index%HALF_TEXELS)*HALF_TEXEL_W+:HALF_COLOR_W];

    // RGBA8
    assign unorm8.red = unorm8_to_lin(word[0*BYTE_W+:BYTE_W]);
    assign unorm8.green = unorm8_to_lin(word[1*BYTE_W+:BYTE_W]);
    assign unorm8.blue = unorm8_to_lin(word[2*BYTE_W+:BYTE_W]);

    bat_srgb_table u_srgb_red (
        .code  (word[0*BYTE_W+:BYTE_W]),
        .linear(srgb.red)
    );

    bat_srgb_table u_srgb_green (
        .code  (word[1*BYTE_W+:BYTE_W]),
        .linear(srgb.green)
    );

    bat_srgb_table u_srgb_blue (
        .code  (word[2*BYTE_W+:BYTE_W]),
        .linear(srgb.blue)
    );

    // RGB10A2
    assign unorm10.red = unorm10_to_lin(word[0*UNORM10_W+:UNORM10_W]);
    assign unorm10.green = unorm10_to_lin(word[1*UNORM10_W+:UNORM10_W]);
    assign unorm10.blue = unorm10_to_lin(word[2*UNORM10_W+:UNORM10_W]);

    // RGBA16F, both halves of the tile see the same eight texels of the beat
    assign half.red = half_to_lin(half_texel[0*HALF_W+:HALF_W]);
    assign half.green = half_to_lin(half_texel[1*HALF_W+:HALF_W]);
    assign half.blue = half_to_lin(half_texel[2*HALF_W+:HALF_W]);

    always_comb begin
      case (format)
        FMT_RGBA8_UNORM: texel[index] = unorm8;
        FMT_RGBA8_SRGB:  texel[index] = srgb;
        FMT_RGB10A2:     texel[index] = unorm10;
        default:         texel[index] = half;
      endcase
    end
  end

endmodule
