// =============================================================================
// bat_unpack_cov.sv: half-float unpack cover points
// =============================================================================

// Bound into the read master, because the unpack itself has no clock
module bat_unpack_cov
  import bat_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         texel_beat_s2,
    input bat_format_e                  unpack_format_s2,
    input logic        [AXI_DATA_W-1:0] beat_data_s2
);

  localparam int HALF_W = 16;
  localparam int HALF_TEXEL_W = 4 * HALF_W;
  localparam int HALF_TEXELS = AXI_DATA_W / HALF_TEXEL_W;
  localparam int EXP_W = 5;
  localparam int MANT_W = 10;

  // ===========================================================================
  // Half-float classes
  // ===========================================================================
  localparam int NEGATIVE = 0;
  localparam int INFINITE = 1;
  localparam int NOT_A_NUMBER = 2;
  localparam int SHIFTED_DOWN = 3;
  localparam int SCALED_UP = 4;
  localparam int SATURATED = 5;

  function automatic logic in_class(logic [HALF_W-1:0] value, int kind);
    logic sign;
    logic [EXP_W-1:0] exponent;
    logic mantissa_zero;
    sign = value[HALF_W-1];
    exponent = value[HALF_W-2-:EXP_W];
    mantissa_zero = (value[MANT_W-1:0] == '0);
    case (kind)
      NEGATIVE: return sign;
      INFINITE: return !sign && (exponent == '1) && mantissa_zero;
      NOT_A_NUMBER: return !sign && (exponent == '1) && !mantissa_zero;
      SHIFTED_DOWN: return !sign && (exponent <= EXP_W'(8));
      SCALED_UP: return !sign && (exponent > EXP_W'(8)) && (exponent < EXP_W'(15));
      default: return !sign && (exponent >= EXP_W'(15)) && (exponent != '1);
    endcase
  endfunction

  function automatic logic any_half(logic [AXI_DATA_W-1:0] data, int kind);
    logic found;
    found = 1'b0;
    for (int texel = 0; texel < HALF_TEXELS; texel++) begin
      for (int color = 0; color < 3; color++) begin
        if (in_class(data[texel*HALF_TEXEL_W+color*HALF_W+:HALF_W], kind)) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  c_half_negative :
  cover property (@(posedge clk) disable iff (!rst_n)
    texel_beat_s2 && (unpack_format_s2 == FMT_RGBA16F) && any_half(
      beat_data_s2, NEGATIVE
  ));

  c_half_infinite :
  cover property (@(posedge clk) disable iff (!rst_n)
    texel_beat_s2 && (unpack_format_s2 == FMT_RGBA16F) && any_half(
      beat_data_s2, INFINITE
  ));

  c_half_not_a_number :
  cover property (@(posedge clk) disable iff (!rst_n)
    texel_beat_s2 && (unpack_format_s2 == FMT_RGBA16F) && any_half(
      beat_data_s2, NOT_A_NUMBER
  ));

  c_half_shifted_down :
  cover property (@(posedge clk) disable iff (!rst_n)
    texel_beat_s2 && (unpack_format_s2 == FMT_RGBA16F) && any_half(
      beat_data_s2, SHIFTED_DOWN
  ));

  c_half_scaled_up :
  cover property (@(posedge clk) disable iff (!rst_n)
    texel_beat_s2 && (unpack_format_s2 == FMT_RGBA16F) && any_half(
      beat_data_s2, SCALED_UP
  ));

  c_half_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
    texel_beat_s2 && (unpack_format_s2 == FMT_RGBA16F) && any_half(
      beat_data_s2, SATURATED
  ));

endmodule

bind bat_axi_rd bat_unpack_cov u_bat_unpack_cov (.*);
