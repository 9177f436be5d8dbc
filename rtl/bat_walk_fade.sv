// =============================================================================
// bat_walk_fade.sv: pixel coordinate rounding and edge fade
// =============================================================================

module bat_walk_fade
  import bat_pkg::*;
  import bat_walk_pkg::*;
(
    input logic clk,

    // Frame values
    input logic        [GAIN_W-1:0] gain,
    input logic signed [DIST_W-1:0] width_limit,
    input logic signed [DIST_W-1:0] height_limit,

    // Stage enables, stage 1 loads the accumulators and the later stages follow
    input logic                                        load,
    input logic                                        clear,
    input logic           [  OUT_STAGES-1:1]           stage_valid,
    input bat_walk_lane_t [NUM_CHANNELS-1:0][AXES-1:0] acc,

    // Coordinates at stage 1, fade at the last stage
    output bat_walk_coord_t [NUM_CHANNELS-1:0][  AXES-1:0] coord,
    output logic            [NUM_CHANNELS-1:0][FADE_W-1:0] fade
);

  localparam int PRODUCT_W = DIST_W + GAIN_W;
  localparam int MUL_STAGE = OUT_STAGES - 1 - MUL_LATENCY;
  localparam int ROUNDED_W = LANE_W - 9;
  localparam logic [FADE_W-1:0] FADE_UNITY = FADE_W'(256);

  typedef bat_walk_lane_t lane_t;
  typedef logic signed [DIST_W-1:0] dist_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;
  typedef bat_walk_coord_t [NUM_CHANNELS-1:0][AXES-1:0] pixel_coord_t;

  localparam rounded_t COORD_MAX = rounded_t'((1 <<< (COORD_W - 1)) - 1);
  localparam rounded_t COORD_MIN = rounded_t'(-(1 <<< (COORD_W - 1)));

  // ===========================================================================
  // Stage 1: coordinates
  // ===========================================================================
  // rs(P, 10), held to the signed 24-bit range
  function automatic logic signed [COORD_W-1:0] round_coord(lane_t value);
    rounded_t rounded;
    rounded = rounded_t'((value + lane_t'(512)) >>> 10);
    if (rounded > COORD_MAX) begin
      return COORD_MAX[COORD_W-1:0];
    end else if (rounded < COORD_MIN) begin
      return COORD_MIN[COORD_W-1:0];
    end
    return rounded[COORD_W-1:0];
  endfunction

  pixel_coord_t coord_s1;

  always_ff @(posedge clk) begin
    if (load) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int axis = 0; axis < AXES; axis++) begin
          coord_s1[channel][axis] <= clear ? '0 : round_coord(acc[channel][axis]);
        end
      end
    end
  end

  // ===========================================================================
  // Stages 2 to 4: distance to the buffer edge
  // ===========================================================================
  dist_t edge_s2[NUM_CHANNELS] [4];
  dist_t edge_s3[NUM_CHANNELS] [2];
  dist_t dist_s4[NUM_CHANNELS];

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        edge_s2[channel][0] <= dist_t'(coord_s1[channel][0]);
        edge_s2[channel][1] <= dist_t'(coord_s1[channel][1]);
        edge_s2[channel][2] <= width_limit - dist_t'(coord_s1[channel][0]);
        edge_s2[channel][3] <= height_limit - dist_t'(coord_s1[channel][1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        edge_s3[channel][0] <= (edge_s2[channel][1] < edge_s2[channel][0]) ?
            edge_s2[channel][1] : edge_s2[channel][0];
        edge_s3[channel][1] <= (edge_s2[channel][3] < edge_s2[channel][2]) ?
            edge_s2[channel][3] : edge_s2[channel][2];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        dist_s4[channel] <= (edge_s3[channel][1] < edge_s3[channel][0]) ?
            edge_s3[channel][1] : edge_s3[channel][0];
      end
    end
  end

  // ===========================================================================
  // Stages 5 to 8: fade gain
  // ===========================================================================
  logic [PRODUCT_W-1:0] product_s7  [NUM_CHANNELS];
  logic                 fade_mul_en;

  assign fade_mul_en = |stage_valid[OUT_STAGES-2:MUL_STAGE];

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_fade_channel
    bat_mul #(
        .A_W     (DIST_W),
        .B_W     (GAIN_W),
        .A_SIGNED(1'b1),
        .B_SIGNED(1'b0)
    ) u_fade_mul (
        .clk    (clk),
        .en     (fade_mul_en),
        .a      (dist_s4[channel]),
        .b      (gain),
        .product(product_s7[channel])
    );
  end

  // fade = min(256, max(0, fl(dist G, 16))), unity when the gain is zero
  always_ff @(posedge clk) begin
    if (stage_valid[OUT_STAGES-1]) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (gain == '0) begin
          fade[channel] <= FADE_UNITY;
        end else if (product_s7[channel][PRODUCT_W-1]) begin
          fade[channel] <= '0;
        end else if (product_s7[channel][PRODUCT_W-2:16+8] != '0) begin
          fade[channel] <= FADE_UNITY;
        end else begin
          fade[channel] <= FADE_W'(product_s7[channel][16+:8]);
        end
      end
    end
  end

  assign coord = coord_s1;

endmodule
