// =============================================================================
// bat_walk_interp.sv: block setup, pixel interpolation and edge fade
// =============================================================================

module bat_walk_interp
  import bat_pkg::*;
  import bat_walk_pkg::*;
#(
    parameter int PAIR_FIFO_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Frame values, stable from frame_begin to the next one
    input logic               frame_begin,
    input logic [       19:0] fade_gain,
    input logic [TEXEL_W-1:0] buf_width,
    input logic [TEXEL_W-1:0] buf_height,

    // Band control
    input  logic stop,
    output logic busy,
    output logic band_done,

    // Corner columns
    input  logic             column_valid,
    output logic             column_ready,
    input  bat_walk_column_t column,

    // Pixel pairs
    output logic      pair_valid,
    input  logic      pair_ready,
    output bat_pair_t pair
);

  localparam int PIXELS = 2;
  localparam int AXES = 2;
  localparam int PAIR_COLUMNS = BLOCK_WIDTH / PIXELS;
  localparam int SETUP_STAGES = 3;
  localparam int OUT_STAGES = 8;
  localparam int DIST_W = COORD_W + 1;
  localparam int GAIN_W = 20;
  localparam int PRODUCT_W = DIST_W + GAIN_W;
  localparam int CREDIT_W = $clog2(PAIR_FIFO_DEPTH + 1);
  localparam int BLOCK_W = XPAIR_W - 3;
  localparam logic [FADE_W-1:0] FADE_UNITY = FADE_W'(256);
  localparam int ROUNDED_W = LANE_W - 9;

  typedef logic signed [LANE_W-1:0] lane_t;
  typedef logic signed [DIST_W-1:0] dist_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;
  typedef logic signed [COORD_W-1:0] coord_t;
  typedef coord_t [PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] pair_coord_t;

  localparam rounded_t COORD_MAX = rounded_t'((1 <<< (COORD_W - 1)) - 1);
  localparam rounded_t COORD_MIN = rounded_t'(-(1 <<< (COORD_W - 1)));

  // Block constants, [channel][axis] or [pixel][channel][axis]
  typedef struct packed {
    logic [BAND_TAG_W-1:0]                          band;
    logic [BLOCK_W-1:0]                             block;
    logic                                           last;
    logic [NUM_CHANNELS-1:0]                        invalid;
    lane_t [PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] acc;
    lane_t [PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] step;
    lane_t [PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] step_next;
    lane_t [PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] top_next;
    lane_t [NUM_CHANNELS-1:0][AXES-1:0]             top_stride;
    lane_t [NUM_CHANNELS-1:0][AXES-1:0]             step_stride;
  } block_setup_t;

  typedef struct packed {
    logic                    frame_start;
    logic                    last_of_band;
    logic                    empty;
    logic [BAND_TAG_W-1:0]   band;
    logic [1:0]              line;
    logic [XPAIR_W-1:0]      xpair;
    logic [NUM_CHANNELS-1:0] invalid;
  } pair_tag_t;

  // ===========================================================================
  // Frame values
  // ===========================================================================
  logic               frame_first_q;
  logic  [GAIN_W-1:0] gain_q;
  dist_t              width_limit_q;
  dist_t              height_limit_q;
  logic               issue;
  logic               marker_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q         <= '0;
      width_limit_q  <= '0;
      height_limit_q <= '0;
    end else if (frame_begin) begin
      gain_q         <= fade_gain;
      width_limit_q  <= (dist_t'(buf_width) - dist_t'(1)) <<< COORD_FRAC;
      height_limit_q <= (dist_t'(buf_height) - dist_t'(1)) <<< COORD_FRAC;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_first_q <= 1'b0;
    end else if (frame_begin) begin
      frame_first_q <= 1'b1;
    end else if (issue) begin
      frame_first_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Column intake
  // ===========================================================================
  // The left column of the next block waits here, and the FIFO head is its
  // right column. A band's first column only becomes the waiting left one.
  logic                                            left_valid_q;
  bat_corner_t [CORNER_ROWS-1:0][NUM_CHANNELS-1:0] left_q;
  logic        [    BLOCK_W-1:0]                   left_block_q;
  logic        [ SETUP_STAGES:1]                   setup_valid_q;
  logic                                            bank_valid_q;
  logic                                            bank_load;
  logic                                            setup_start;
  logic                                            left_load;

  assign left_load = column_valid && column.first && !stop;
  assign setup_start = column_valid && !column.first && left_valid_q && !bank_valid_q
                    && (setup_valid_q == '0) && !stop;
  assign column_ready = left_load || setup_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_valid_q <= 1'b0;
    end else if (stop) begin
      left_valid_q <= 1'b0;
    end else if (left_load) begin
      left_valid_q <= 1'b1;
    end else if (setup_start) begin
      left_valid_q <= !column.last;
    end
  end

  always_ff @(posedge clk) begin
    if (left_load || setup_start) begin
      left_q <= column.corner;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_block_q <= '0;
    end else if (left_load) begin
      left_block_q <= '0;
    end else if (setup_start) begin
      left_block_q <= left_block_q + BLOCK_W'(1);
    end
  end

  // ===========================================================================
  // Block setup
  // ===========================================================================
  // Per channel and axis, with corners c00, c10 (top) and c01, c11 (bottom):
  // top(a) = 16 c00 + a (c10 - c00) and step(a) = bottom(a) - top(a), so the
  // pixel at column a and line j is 4 top(a) + j step(a).
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] corner00_s1;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] top_diff_s1;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] bottom_diff_s1;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] down_diff_s1;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] top_diff_s2;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] skew_s2;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] top0_s2;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] top1_s2;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] step0_s2;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] top0_s3;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] top1_s3;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] step0_s3;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] step1_s3;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] top0_next_s3;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] top1_next_s3;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] step0_next_s3;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] top_stride_s3;
  lane_t [NUM_CHANNELS-1:0][AXES-1:0] step_stride_s3;
  logic [SETUP_STAGES:1][BAND_TAG_W-1:0] setup_band_q;
  logic [SETUP_STAGES:1][BLOCK_W-1:0] setup_block_q;
  logic [SETUP_STAGES:1] setup_last_q;
  logic [SETUP_STAGES:1][NUM_CHANNELS-1:0] setup_invalid_q;
  logic [NUM_CHANNELS-1:0] start_invalid;
  block_setup_t bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid_q <= '0;
    end else if (stop) begin
      setup_valid_q <= '0;
    end else begin
      setup_valid_q <= {setup_valid_q[SETUP_STAGES-1:1], setup_start};
    end
  end

  // Corner coordinates per channel and axis, [row] of the left and right column
  lane_t [CORNER_ROWS-1:0][NUM_CHANNELS-1:0][AXES-1:0] left_coord;
  lane_t [CORNER_ROWS-1:0][NUM_CHANNELS-1:0][AXES-1:0] right_coord;

  always_comb begin
    for (int row = 0; row < CORNER_ROWS; row++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        left_coord[row][channel][0]  = lane_t'(left_q[row][channel].u);
        left_coord[row][channel][1]  = lane_t'(left_q[row][channel].v);
        right_coord[row][channel][0] = lane_t'(column.corner[row][channel].u);
        right_coord[row][channel][1] = lane_t'(column.corner[row][channel].v);
      end
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      start_invalid[channel] = !(left_q[0][channel].valid_point
                              && left_q[1][channel].valid_point
                              && column.corner[0][channel].valid_point
                              && column.corner[1][channel].valid_point);
    end
  end

  // Stage 1: corner differences
  always_ff @(posedge clk) begin
    if (setup_start) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int axis = 0; axis < AXES; axis++) begin
          corner00_s1[channel][axis] <= left_coord[0][channel][axis];
          top_diff_s1[channel][axis] <= right_coord[0][channel][axis]
                                      - left_coord[0][channel][axis];
          bottom_diff_s1[channel][axis] <= right_coord[1][channel][axis]
                                         - left_coord[1][channel][axis];
          down_diff_s1[channel][axis] <= left_coord[1][channel][axis]
                                       - left_coord[0][channel][axis];
        end
      end
      setup_band_q[1]    <= column.band;
      setup_block_q[1]   <= left_block_q;
      setup_last_q[1]    <= column.last;
      setup_invalid_q[1] <= start_invalid;
    end
  end

  // Stage 2: pixel 0 and 1 tops, skew
  always_ff @(posedge clk) begin
    if (setup_valid_q[1]) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int axis = 0; axis < AXES; axis++) begin
          skew_s2[channel][axis] <= bottom_diff_s1[channel][axis] - top_diff_s1[channel][axis];
          top0_s2[channel][axis] <= corner00_s1[channel][axis] <<< 4;
          top1_s2[channel][axis] <= (corner00_s1[channel][axis] <<< 4) + top_diff_s1[channel][axis];
          step0_s2[channel][axis] <= down_diff_s1[channel][axis] <<< 4;
          top_diff_s2[channel][axis] <= top_diff_s1[channel][axis];
        end
      end
      setup_band_q[2]    <= setup_band_q[1];
      setup_block_q[2]   <= setup_block_q[1];
      setup_last_q[2]    <= setup_last_q[1];
      setup_invalid_q[2] <= setup_invalid_q[1];
    end
  end

  // Stage 3: pixel 1 step and the values one pair column on
  always_ff @(posedge clk) begin
    if (setup_valid_q[2]) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int axis = 0; axis < AXES; axis++) begin
          top0_s3[channel][axis] <= top0_s2[channel][axis];
          top1_s3[channel][axis] <= top1_s2[channel][axis];
          step0_s3[channel][axis] <= step0_s2[channel][axis];
          step1_s3[channel][axis] <= step0_s2[channel][axis] + skew_s2[channel][axis];
          top0_next_s3[channel][axis] <= top0_s2[channel][axis] + (top_diff_s2[channel][axis] <<< 1);
          top1_next_s3[channel][axis] <= top1_s2[channel][axis] + (top_diff_s2[channel][axis] <<< 1);
          step0_next_s3[channel][axis] <= step0_s2[channel][axis] + (skew_s2[channel][axis] <<< 1);
          top_stride_s3[channel][axis] <= top_diff_s2[channel][axis] <<< 1;
          step_stride_s3[channel][axis] <= skew_s2[channel][axis] <<< 1;
        end
      end
      setup_band_q[3]    <= setup_band_q[2];
      setup_block_q[3]   <= setup_block_q[2];
      setup_last_q[3]    <= setup_last_q[2];
      setup_invalid_q[3] <= setup_invalid_q[2];
    end
  end

  // Stage 4: next block bank
  always_ff @(posedge clk) begin
    if (setup_valid_q[3]) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int axis = 0; axis < AXES; axis++) begin
          bank_q.acc[0][channel][axis] <= top0_s3[channel][axis] <<< 2;
          bank_q.acc[1][channel][axis] <= top1_s3[channel][axis] <<< 2;
          bank_q.step[0][channel][axis] <= step0_s3[channel][axis];
          bank_q.step[1][channel][axis] <= step1_s3[channel][axis];
          bank_q.step_next[0][channel][axis] <= step0_next_s3[channel][axis];
          bank_q.step_next[1][channel][axis] <= step1_s3[channel][axis]
                                              + step_stride_s3[channel][axis];
          bank_q.top_next[0][channel][axis] <= top0_next_s3[channel][axis];
          bank_q.top_next[1][channel][axis] <= top1_next_s3[channel][axis];
          bank_q.top_stride[channel][axis] <= top_stride_s3[channel][axis];
          bank_q.step_stride[channel][axis] <= step_stride_s3[channel][axis];
        end
      end
      bank_q.band    <= setup_band_q[3];
      bank_q.block   <= setup_block_q[3];
      bank_q.last    <= setup_last_q[3];
      bank_q.invalid <= setup_invalid_q[3];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid_q <= 1'b0;
    end else if (stop) begin
      bank_valid_q <= 1'b0;
    end else if (setup_valid_q[SETUP_STAGES]) begin
      bank_valid_q <= 1'b1;
    end else if (bank_load) begin
      bank_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Pair runner
  // ===========================================================================
  // Pairs go down each pair column over the four lines, then to the next pair
  // column, which keeps a lane's footprint in the same tiles for longer.
  logic                                                 run_valid_q;
  logic  [             2:0]                             pair_column_q;
  logic  [             1:0]                             line_q;
  logic  [  BAND_TAG_W-1:0]                             run_band_q;
  logic  [     BLOCK_W-1:0]                             run_block_q;
  logic                                                 run_last_q;
  logic  [NUM_CHANNELS-1:0]                             run_invalid_q;
  lane_t [      PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] acc_q;
  lane_t [      PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] step_q;
  lane_t [      PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] step_next_q;
  lane_t [      PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] top_next_q;
  lane_t [NUM_CHANNELS-1:0][        AXES-1:0]           top_stride_q;
  lane_t [NUM_CHANNELS-1:0][        AXES-1:0]           step_stride_q;
  logic  [    CREDIT_W-1:0]                             credit_q;
  logic                                                 credit_ok;
  logic                                                 block_end;
  logic                                                 column_end;
  logic                                                 marker_pending_q;
  logic                                                 band_open_q;
  logic                                                 pair_pop;
  logic  [    OUT_STAGES:1]                             out_valid_q;

  assign credit_ok = (credit_q != '0);
  assign issue = run_valid_q && credit_ok && !stop;
  assign marker_issue = marker_pending_q && credit_ok && !issue;
  assign column_end = (line_q == 2'd3);
  assign block_end = column_end && (pair_column_q == 3'(PAIR_COLUMNS - 1));
  assign bank_load = bank_valid_q && !stop && (!run_valid_q || (issue && block_end));
  assign band_done = issue && block_end && run_last_q;
  // Pairs already in the output stages still use this frame's fade values
  assign busy = marker_pending_q || (out_valid_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q   <= 1'b0;
      pair_column_q <= '0;
      line_q        <= '0;
    end else if (stop) begin
      run_valid_q   <= 1'b0;
      pair_column_q <= '0;
      line_q        <= '0;
    end else if (bank_load) begin
      run_valid_q   <= 1'b1;
      pair_column_q <= '0;
      line_q        <= '0;
    end else if (issue) begin
      run_valid_q   <= !block_end;
      pair_column_q <= column_end ? pair_column_q + 3'd1 : pair_column_q;
      line_q        <= line_q + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (bank_load) begin
      run_band_q    <= bank_q.band;
      run_block_q   <= bank_q.block;
      run_last_q    <= bank_q.last;
      run_invalid_q <= bank_q.invalid;
      acc_q         <= bank_q.acc;
      step_q        <= bank_q.step;
      step_next_q   <= bank_q.step_next;
      top_next_q    <= bank_q.top_next;
      top_stride_q  <= bank_q.top_stride;
      step_stride_q <= bank_q.step_stride;
    end else if (issue) begin
      for (int pixel = 0; pixel < PIXELS; pixel++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          for (int axis = 0; axis < AXES; axis++) begin
            if (column_end) begin
              acc_q[pixel][channel][axis] <= top_next_q[pixel][channel][axis] <<< 2;
              step_q[pixel][channel][axis] <= step_next_q[pixel][channel][axis];
              top_next_q[pixel][channel][axis] <= top_next_q[pixel][channel][axis]
                                                + top_stride_q[channel][axis];
              step_next_q[pixel][channel][axis] <= step_next_q[pixel][channel][axis]
                                                 + step_stride_q[channel][axis];
            end else begin
              acc_q[pixel][channel][axis] <= acc_q[pixel][channel][axis]
                                           + step_q[pixel][channel][axis];
            end
          end
        end
      end
    end
  end

  // Band markers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_open_q <= 1'b0;
    end else if (stop) begin
      band_open_q <= 1'b0;
    end else if (issue) begin
      band_open_q <= !(block_end && run_last_q);
    end
  end

  logic [BAND_TAG_W-1:0] open_band_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_band_q <= '0;
    end else if (issue) begin
      open_band_q <= run_band_q;
    end
  end

  // A stop inside a band sends one empty last pair so the tag unit closes
  // every open lane run and returns its references.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_pending_q <= 1'b0;
    end else if (stop) begin
      marker_pending_q <= band_open_q || (marker_pending_q && !marker_issue);
    end else if (marker_issue) begin
      marker_pending_q <= 1'b0;
    end
  end

  // Pair FIFO credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_W'(PAIR_FIFO_DEPTH);
    end else if ((issue || marker_issue) != pair_pop) begin
      credit_q <= pair_pop ? credit_q + CREDIT_W'(1) : credit_q - CREDIT_W'(1);
    end
  end

  // ===========================================================================
  // Output stage 1: coordinates
  // ===========================================================================
  pair_tag_t [OUT_STAGES:1] out_tag_q;
  pair_tag_t issue_tag;
  pair_coord_t coord_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= {out_valid_q[OUT_STAGES-1:1], issue || marker_issue};
    end
  end

  always_comb begin
    issue_tag.frame_start  = frame_first_q && issue;
    issue_tag.last_of_band = marker_issue || (block_end && run_last_q);
    issue_tag.empty        = marker_issue;
    issue_tag.band         = marker_issue ? open_band_q : run_band_q;
    issue_tag.line         = marker_issue ? 2'd0 : line_q;
    issue_tag.xpair        = marker_issue ? '0 : {run_block_q, pair_column_q};
    issue_tag.invalid      = marker_issue ? '0 : run_invalid_q;
  end

  always_ff @(posedge clk) begin
    if (issue || marker_issue) begin
      out_tag_q[1] <= issue_tag;
    end
    for (int stage = 2; stage <= OUT_STAGES; stage++) begin
      if (out_valid_q[stage-1]) begin
        out_tag_q[stage] <= out_tag_q[stage-1];
      end
    end
  end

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

  always_ff @(posedge clk) begin
    if (issue || marker_issue) begin
      for (int pixel = 0; pixel < PIXELS; pixel++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          for (int axis = 0; axis < AXES; axis++) begin
            coord_s1[pixel][channel][axis] <= marker_issue ? '0 :
                round_coord(acc_q[pixel][channel][axis]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Output stages 2 to 4: distance to the buffer edge
  // ===========================================================================
  // Packed, so that synthesis keeps the coordinate delay line in flops
  // instead of inferring one wide memory from it.
  pair_coord_t [OUT_STAGES:2] coord_q;
  dist_t edge_s2[PIXELS][NUM_CHANNELS][4];
  dist_t edge_s3[PIXELS][NUM_CHANNELS][2];
  dist_t dist_s4[PIXELS][NUM_CHANNELS];

  always_ff @(posedge clk) begin
    if (out_valid_q[1]) begin
      coord_q[2] <= coord_s1;
      for (int pixel = 0; pixel < PIXELS; pixel++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          edge_s2[pixel][channel][0] <= dist_t'(coord_s1[pixel][channel][0]);
          edge_s2[pixel][channel][1] <= dist_t'(coord_s1[pixel][channel][1]);
          edge_s2[pixel][channel][2] <= width_limit_q - dist_t'(coord_s1[pixel][channel][0]);
          edge_s2[pixel][channel][3] <= height_limit_q - dist_t'(coord_s1[pixel][channel][1]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid_q[2]) begin
      coord_q[3] <= coord_q[2];
      for (int pixel = 0; pixel < PIXELS; pixel++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          edge_s3[pixel][channel][0] <= (edge_s2[pixel][channel][1] < edge_s2[pixel][channel][0]) ?
              edge_s2[pixel][channel][1] : edge_s2[pixel][channel][0];
          edge_s3[pixel][channel][1] <= (edge_s2[pixel][channel][3] < edge_s2[pixel][channel][2]) ?
              edge_s2[pixel][channel][3] : edge_s2[pixel][channel][2];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid_q[3]) begin
      coord_q[4] <= coord_q[3];
      for (int pixel = 0; pixel < PIXELS; pixel++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          dist_s4[pixel][channel] <= (edge_s3[pixel][channel][1] < edge_s3[pixel][channel][0]) ?
              edge_s3[pixel][channel][1] : edge_s3[pixel][channel][0];
        end
      end
    end
  end

  // ===========================================================================
  // Output stages 5 to 8: fade gain
  // ===========================================================================
  logic [PRODUCT_W-1:0] product_s7[PIXELS][NUM_CHANNELS];
  logic [FADE_W-1:0] fade_s8[PIXELS][NUM_CHANNELS];

  for (genvar pixel = 0; pixel < PIXELS; pixel++) begin : g_fade_pixel
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_fade_channel
      bat_mul #(
          .A_W     (DIST_W),
          .B_W     (GAIN_W),
          .A_SIGNED(1'b1),
          .B_SIGNED(1'b0)
      ) u_fade_mul (
          .clk    (clk),
          .en     (1'b1),
          .a      (dist_s4[pixel][channel]),
          .b      (gain_q),
          .product(product_s7[pixel][channel])
      );
    end
  end

  for (genvar stage = 5; stage <= OUT_STAGES; stage++) begin : g_coord_delay
    always_ff @(posedge clk) begin
      if (out_valid_q[stage-1]) begin
        coord_q[stage] <= coord_q[stage-1];
      end
    end
  end

  // fade = min(256, max(0, fl(dist G, 16))), unity when the gain is zero
  always_ff @(posedge clk) begin
    if (out_valid_q[OUT_STAGES-1]) begin
      for (int pixel = 0; pixel < PIXELS; pixel++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          if (gain_q == '0) begin
            fade_s8[pixel][channel] <= FADE_UNITY;
          end else if (product_s7[pixel][channel][PRODUCT_W-1]) begin
            fade_s8[pixel][channel] <= '0;
          end else if (product_s7[pixel][channel][PRODUCT_W-2:16+8] != '0) begin
            fade_s8[pixel][channel] <= FADE_UNITY;
          end else begin
            fade_s8[pixel][channel] <= FADE_W'(product_s7[pixel][channel][16+:8]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Pair FIFO
  // ===========================================================================
  bat_pair_t out_pair;

  // The credit counter keeps the FIFO from overflowing, the ready flag and the
  // count are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_push_ready;
  logic [$clog2(PAIR_FIFO_DEPTH+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    out_pair              = '0;
    out_pair.frame_start  = out_tag_q[OUT_STAGES].frame_start;
    out_pair.last_of_band = out_tag_q[OUT_STAGES].last_of_band;
    out_pair.empty        = out_tag_q[OUT_STAGES].empty;
    out_pair.pix_valid    = out_tag_q[OUT_STAGES].empty ? 2'b00 : 2'b11;
    out_pair.band         = out_tag_q[OUT_STAGES].band[BAND_W-1:0];
    out_pair.epoch        = out_tag_q[OUT_STAGES].band[BAND_W];
    out_pair.line         = out_tag_q[OUT_STAGES].line;
    out_pair.xpair        = out_tag_q[OUT_STAGES].xpair;
    if (!out_tag_q[OUT_STAGES].empty) begin
      for (int pixel = 0; pixel < PIXELS; pixel++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          out_pair.pix[pixel].chan[channel].invalid = out_tag_q[OUT_STAGES].invalid[channel];
          out_pair.pix[pixel].chan[channel].fade = fade_s8[pixel][channel];
          out_pair.pix[pixel].chan[channel].u = coord_q[OUT_STAGES][pixel][channel][0];
          out_pair.pix[pixel].chan[channel].v = coord_q[OUT_STAGES][pixel][channel][1];
        end
      end
    end
  end

  bat_fifo #(
      .WIDTH($bits(bat_pair_t)),
      .DEPTH(PAIR_FIFO_DEPTH)
  ) u_pair_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_valid_q[OUT_STAGES]),
      .push_ready(fifo_push_ready),
      .push_data (out_pair),
      .pop_valid (pair_valid),
      .pop_ready (pair_ready),
      .pop_data  (pair),
      .count     (fifo_count)
  );

  assign pair_pop = pair_valid && pair_ready;

endmodule
