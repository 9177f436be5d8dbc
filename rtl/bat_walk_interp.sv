// =============================================================================
// bat_walk_interp.sv: block setup, pixel group interpolation and pair FIFO
// =============================================================================

module bat_walk_interp
  import bat_pkg::*;
  import bat_walk_pkg::*;
#(
    parameter  int PIX_PER_CLK     = 2,
    parameter  int PAIR_FIFO_DEPTH = 16,
    localparam int PAIR_LANES      = pair_lanes(PIX_PER_CLK)
) (
    input logic clk,
    input logic rst_n,

    // Frame values, stable from frame_begin to the next one
    input logic               frame_begin,
    input logic [ GAIN_W-1:0] fade_gain,
    input logic [TEXEL_W-1:0] buf_width,
    input logic [TEXEL_W-1:0] buf_height,

    // Band control
    input  logic stop,
    output logic busy,

    // Corner columns
    input  logic             column_valid,
    output logic             column_ready,
    input  bat_walk_column_t column,

    // Pixel groups
    output logic                       pair_valid,
    input  logic                       pair_ready,
    output bat_pair_t [PAIR_LANES-1:0] pair,

    // Band ends, one pulse as each band's last group enters the pair queue
    output logic band_end,
    output logic band_end_epoch
);

  localparam int PIXELS = PIX_PER_CLK;
  localparam int LANE_PIXELS = lane_pixels(PIX_PER_CLK);
  localparam int PIXELS_LOG2 = $clog2(PIXELS);
  localparam int HALVES = (PIXELS > 1) ? 2 : 1;  // tops of even and odd pixels
  localparam int GROUP_COLUMNS = BLOCK_WIDTH / PIXELS;
  localparam int GROUP_COLUMN_W = $clog2(GROUP_COLUMNS);
  localparam int SETUP_STAGES = 2;
  localparam int SETUP_LANES = NUM_CHANNELS * AXES;
  localparam int SETUP_LANE_W = $clog2(SETUP_LANES);
  localparam int CREDIT_W = $clog2(PAIR_FIFO_DEPTH + 1);
  localparam int BLOCK_W = XPAIR_W - 3;

  if (PIX_PER_CLK != 1 && PIX_PER_CLK != 2 && PIX_PER_CLK != 4) begin : g_bad_rate
    $fatal(1, "bat_walk_interp: PIX_PER_CLK must be 1, 2 or 4");
  end

  typedef bat_walk_lane_t lane_t;
  typedef logic signed [DIST_W-1:0] dist_t;
  typedef bat_walk_coord_t coord_t;

  // Next block, [pixel][channel][axis] or [channel][axis]
  typedef struct packed {
    logic [BAND_TAG_W-1:0]                          band;
    logic [BLOCK_W-1:0]                             block;
    logic                                           last;
    logic [NUM_CHANNELS-1:0]                        invalid;
    lane_t [PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] top;
    lane_t [PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] step;
    lane_t [NUM_CHANNELS-1:0][AXES-1:0]             top_stride;
    lane_t [NUM_CHANNELS-1:0][AXES-1:0]             step_stride;
  } block_setup_t;

  typedef struct packed {
    logic                      frame_start;
    logic                      last_of_band;
    logic                      empty;
    logic [BAND_TAG_W-1:0]     band;
    logic [1:0]                line;
    logic [BLOCK_W-1:0]        block;
    logic [GROUP_COLUMN_W-1:0] column;
    logic [NUM_CHANNELS-1:0]   invalid;
  } group_tag_t;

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
  // The setup reads the head one channel axis per clock and pops it with the
  // last one. Data registers take enables without the stop term, which keeps
  // the stop input's fan-out to the control flops. What they load in a stop
  // cycle is never read.
  logic                                             left_valid_q;
  bat_corner_t [ CORNER_ROWS-1:0][NUM_CHANNELS-1:0] left_q;
  logic        [     BLOCK_W-1:0]                   left_block_q;
  logic                                             setup_active_q;
  logic        [SETUP_LANE_W-1:0]                   setup_lane_q;
  logic        [  SETUP_STAGES:1]                   setup_valid_q;
  logic                                             bank_valid_q;
  logic                                             bank_load;
  logic                                             bank_take;
  logic                                             setup_take;
  logic                                             setup_feed;
  logic                                             setup_lane_last;
  logic                                             setup_pop;
  logic                                             left_load;

  assign left_load = column_valid && column.first && !stop;
  assign setup_take = column_valid && !column.first && left_valid_q
                   && (setup_active_q || (!bank_valid_q && (setup_valid_q == '0)));
  assign setup_feed = setup_take && !stop;
  assign setup_lane_last = (setup_lane_q == SETUP_LANE_W'(SETUP_LANES - 1));
  assign setup_pop = setup_feed && setup_lane_last;
  assign column_ready = left_load || setup_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_valid_q <= 1'b0;
    end else if (stop) begin
      left_valid_q <= 1'b0;
    end else if (left_load) begin
      left_valid_q <= 1'b1;
    end else if (setup_pop) begin
      left_valid_q <= !column.last;
    end
  end

  always_ff @(posedge clk) begin
    if ((column_valid && column.first) || (setup_take && setup_lane_last)) begin
      left_q <= column.corner;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_block_q <= '0;
    end else if (left_load) begin
      left_block_q <= '0;
    end else if (setup_pop) begin
      left_block_q <= left_block_q + BLOCK_W'(1);
    end
  end

  // Channel axis sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_active_q <= 1'b0;
      setup_lane_q   <= '0;
    end else if (stop || setup_pop) begin
      setup_active_q <= 1'b0;
      setup_lane_q   <= '0;
    end else if (setup_feed) begin
      setup_active_q <= 1'b1;
      setup_lane_q   <= setup_lane_q + SETUP_LANE_W'(1);
    end
  end

  // ===========================================================================
  // Block setup
  // ===========================================================================
  // Per channel and axis, with corners c00, c10 (top) and c01, c11 (bottom):
  // top(a) = 16 c00 + a (c10 - c00) and step(a) = bottom(a) - top(a), so the
  // pixel at column a and line j is 4 top(a) + j step(a). One channel axis
  // goes through the setup per clock, because a block takes at least 16
  // clocks to run and the setup of the next one only has to finish by then.
  lane_t                                             corner00_s1;
  lane_t                                             top_diff_s1;
  lane_t                                             bottom_diff_s1;
  lane_t                                             down_diff_s1;
  lane_t                                             top_diff_s2;
  lane_t                                             skew_s2;
  lane_t        [      HALVES-1:0]                   top_half_s2;
  lane_t                                             step_base_s2;
  lane_t        [      PIXELS-1:0]                   top_s2;
  lane_t        [      PIXELS-1:0]                   step_s2;
  logic         [  SETUP_STAGES:1][SETUP_LANE_W-1:0] setup_lane_index_q;
  logic         [NUM_CHANNELS-1:0]                   start_invalid;
  block_setup_t                                      bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid_q <= '0;
    end else if (stop) begin
      setup_valid_q <= '0;
    end else begin
      setup_valid_q <= {setup_valid_q[SETUP_STAGES-1:1], setup_feed};
    end
  end

  // Corner coordinates of the channel axis in turn, [row] of the left and
  // right column
  lane_t [CORNER_ROWS-1:0][SETUP_LANES-1:0] left_lanes;
  lane_t [CORNER_ROWS-1:0][SETUP_LANES-1:0] right_lanes;
  lane_t [CORNER_ROWS-1:0]                  left_coord;
  lane_t [CORNER_ROWS-1:0]                  right_coord;

  always_comb begin
    for (int row = 0; row < CORNER_ROWS; row++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        left_lanes[row][AXES*channel]    = lane_t'(left_q[row][channel].u);
        left_lanes[row][AXES*channel+1]  = lane_t'(left_q[row][channel].v);
        right_lanes[row][AXES*channel]   = lane_t'(column.corner[row][channel].u);
        right_lanes[row][AXES*channel+1] = lane_t'(column.corner[row][channel].v);
      end
      left_coord[row]  = left_lanes[row][setup_lane_q];
      right_coord[row] = right_lanes[row][setup_lane_q];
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
    if (setup_take) begin
      corner00_s1           <= left_coord[0];
      top_diff_s1           <= right_coord[0] - left_coord[0];
      bottom_diff_s1        <= right_coord[1] - left_coord[1];
      down_diff_s1          <= left_coord[1] - left_coord[0];
      setup_lane_index_q[1] <= setup_lane_q;
    end
  end

  // Stage 2: tops of pixels 0 and 1, skew and the step of pixel 0
  always_ff @(posedge clk) begin
    if (setup_valid_q[1]) begin
      skew_s2        <= bottom_diff_s1 - top_diff_s1;
      top_half_s2[0] <= corner00_s1 <<< 4;
      if (HALVES > 1) begin
        top_half_s2[HALVES-1] <= (corner00_s1 <<< 4) + top_diff_s1;
      end
      step_base_s2          <= down_diff_s1 <<< 4;
      top_diff_s2           <= top_diff_s1;
      setup_lane_index_q[2] <= setup_lane_index_q[1];
    end
  end

  // Pixel tops and steps
  // The step of pixel 3 in a four-pixel group sums three operands, the only
  // setup sum that does.
  always_comb begin
    for (int pixel = 0; pixel < PIXELS; pixel++) begin
      if (pixel == 3) begin
        top_s2[pixel]  = top_half_s2[HALVES-1] + (top_diff_s2 <<< 1);
        step_s2[pixel] = step_base_s2 + skew_s2 + (skew_s2 <<< 1);
      end else if (pixel == 2) begin
        top_s2[pixel]  = top_half_s2[0] + (top_diff_s2 <<< 1);
        step_s2[pixel] = step_base_s2 + (skew_s2 <<< 1);
      end else if (pixel == 1) begin
        top_s2[pixel]  = top_half_s2[HALVES-1];
        step_s2[pixel] = step_base_s2 + skew_s2;
      end else begin
        top_s2[pixel]  = top_half_s2[0];
        step_s2[pixel] = step_base_s2;
      end
    end
  end

  // Next block bank, filled one channel axis per clock
  always_ff @(posedge clk) begin
    if (setup_take && (setup_lane_q == '0)) begin
      bank_q.band    <= column.band;
      bank_q.block   <= left_block_q;
      bank_q.last    <= column.last;
      bank_q.invalid <= start_invalid;
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      for (int axis = 0; axis < AXES; axis++) begin
        if (setup_valid_q[2]
            && (setup_lane_index_q[2] == SETUP_LANE_W'(AXES * channel + axis))) begin
          for (int pixel = 0; pixel < PIXELS; pixel++) begin
            bank_q.top[pixel][channel][axis]  <= top_s2[pixel];
            bank_q.step[pixel][channel][axis] <= step_s2[pixel];
          end
          bank_q.top_stride[channel][axis]  <= top_diff_s2 <<< PIXELS_LOG2;
          bank_q.step_stride[channel][axis] <= skew_s2 <<< PIXELS_LOG2;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid_q <= 1'b0;
    end else if (stop) begin
      bank_valid_q <= 1'b0;
    end else if (setup_valid_q[SETUP_STAGES]
                 && (setup_lane_index_q[SETUP_STAGES] == SETUP_LANE_W'(SETUP_LANES - 1))) begin
      bank_valid_q <= 1'b1;
    end else if (bank_load) begin
      bank_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Group runner
  // ===========================================================================
  // Groups go down each group column over the four lines, then to the next
  // group column, which keeps a lane's footprint in the same tiles for longer.
  logic                                                   run_valid_q;
  logic  [GROUP_COLUMN_W-1:0]                             group_column_q;
  logic  [               1:0]                             line_q;
  logic  [    BAND_TAG_W-1:0]                             run_band_q;
  logic  [       BLOCK_W-1:0]                             run_block_q;
  logic                                                   run_last_q;
  logic  [  NUM_CHANNELS-1:0]                             run_invalid_q;
  lane_t [        PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] acc_q;
  lane_t [        PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] top_q;
  lane_t [        PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] step_q;
  lane_t [        PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] top_next;
  lane_t [        PIXELS-1:0][NUM_CHANNELS-1:0][AXES-1:0] step_next;
  lane_t [  NUM_CHANNELS-1:0][        AXES-1:0]           top_stride_q;
  lane_t [  NUM_CHANNELS-1:0][        AXES-1:0]           step_stride_q;
  logic  [      CREDIT_W-1:0]                             credit_q;
  logic                                                   credit_ok;
  logic                                                   advance;
  logic                                                   block_end;
  logic                                                   column_end;
  logic                                                   marker_pending_q;
  logic                                                   band_open_q;
  logic                                                   pair_pop;
  logic  [      OUT_STAGES:1]                             out_valid_q;

  assign credit_ok = (credit_q != '0);
  assign advance = run_valid_q && credit_ok;
  assign issue = advance && !stop;
  assign marker_issue = marker_pending_q && credit_ok && !issue;
  assign column_end = (line_q == 2'(BAND_LINES - 1));
  assign block_end = column_end && (group_column_q == GROUP_COLUMN_W'(GROUP_COLUMNS - 1));
  assign bank_take = bank_valid_q && (!run_valid_q || (advance && block_end));
  assign bank_load = bank_take && !stop;
  // Groups already in the output stages still use this frame's fade values
  assign busy = marker_pending_q || (out_valid_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q    <= 1'b0;
      group_column_q <= '0;
      line_q         <= '0;
    end else if (stop) begin
      run_valid_q    <= 1'b0;
      group_column_q <= '0;
      line_q         <= '0;
    end else if (bank_load) begin
      run_valid_q    <= 1'b1;
      group_column_q <= '0;
      line_q         <= '0;
    end else if (issue) begin
      run_valid_q    <= !block_end;
      group_column_q <= column_end ? group_column_q + GROUP_COLUMN_W'(1) : group_column_q;
      line_q         <= line_q + 2'd1;
    end
  end

  // The top and step of the next group column, one stride on
  always_comb begin
    for (int pixel = 0; pixel < PIXELS; pixel++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int axis = 0; axis < AXES; axis++) begin
          top_next[pixel][channel][axis] = top_q[pixel][channel][axis]
                                         + top_stride_q[channel][axis];
          step_next[pixel][channel][axis] = step_q[pixel][channel][axis]
                                          + step_stride_q[channel][axis];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bank_take) begin
      run_band_q    <= bank_q.band;
      run_block_q   <= bank_q.block;
      run_last_q    <= bank_q.last;
      run_invalid_q <= bank_q.invalid;
      top_q         <= bank_q.top;
      step_q        <= bank_q.step;
      top_stride_q  <= bank_q.top_stride;
      step_stride_q <= bank_q.step_stride;
      for (int pixel = 0; pixel < PIXELS; pixel++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          for (int axis = 0; axis < AXES; axis++) begin
            acc_q[pixel][channel][axis] <= bank_q.top[pixel][channel][axis] <<< 2;
          end
        end
      end
    end else if (advance) begin
      for (int pixel = 0; pixel < PIXELS; pixel++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          for (int axis = 0; axis < AXES; axis++) begin
            if (column_end) begin
              acc_q[pixel][channel][axis]  <= top_next[pixel][channel][axis] <<< 2;
              top_q[pixel][channel][axis]  <= top_next[pixel][channel][axis];
              step_q[pixel][channel][axis] <= step_next[pixel][channel][axis];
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

  // A stop inside a band sends one empty last group so the tag unit closes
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
  // Output stages
  // ===========================================================================
  group_tag_t issue_tag;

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
    issue_tag.block        = marker_issue ? '0 : run_block_q;
    issue_tag.column       = marker_issue ? '0 : group_column_q;
    issue_tag.invalid      = marker_issue ? '0 : run_invalid_q;
  end

  // Every group issued leaves through the pair queue, so a band's work is
  // counted from here, its last group included.
  assign band_end       = (issue || marker_issue) && issue_tag.last_of_band;
  assign band_end_epoch = issue_tag.band[BAND_W];

  coord_t [PIXELS-1:0][NUM_CHANNELS-1:0][  AXES-1:0] out_coord;
  logic   [PIXELS-1:0][NUM_CHANNELS-1:0][FADE_W-1:0] out_fade;

  for (genvar pixel = 0; pixel < PIXELS; pixel++) begin : g_pixel_out
    bat_walk_fade u_fade (
        .clk         (clk),
        .gain        (gain_q),
        .width_limit (width_limit_q),
        .height_limit(height_limit_q),
        .load        (advance || marker_issue),
        .clear       (marker_issue),
        .stage_valid (out_valid_q[OUT_STAGES-1:1]),
        .acc         (acc_q[pixel]),
        .coord       (out_coord[pixel]),
        .fade        (out_fade[pixel])
    );
  end

  // ===========================================================================
  // Pair queue
  // ===========================================================================
  // Each group writes its tag to the queue at issue and its coordinates one
  // clock later, and becomes visible with its fade at the last output stage.
  // The credit counter keeps the queue from overflowing, and the count is
  // read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(PAIR_FIFO_DEPTH+1)-1:0]                               fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  group_tag_t                                                               head_tag;
  coord_t     [                   PIXELS-1:0][NUM_CHANNELS-1:0][  AXES-1:0] head_coord;
  logic       [                   PIXELS-1:0][NUM_CHANNELS-1:0][FADE_W-1:0] head_fade;

  bat_walk_pair_queue #(
      .TAG_BITS  ($bits(group_tag_t)),
      .COORD_BITS($bits(out_coord)),
      .FADE_BITS ($bits(out_fade)),
      .DEPTH     (PAIR_FIFO_DEPTH)
  ) u_pair_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .tag_write  (issue || marker_issue),
      .tag_data   (issue_tag),
      .coord_write(out_valid_q[1]),
      .coord_data (out_coord),
      .push_valid (out_valid_q[OUT_STAGES]),
      .fade_data  (out_fade),
      .pop_valid  (pair_valid),
      .pop_ready  (pair_ready),
      .pop_tag    (head_tag),
      .pop_coord  (head_coord),
      .pop_fade   (head_fade),
      .count      (fifo_count)
  );

  assign pair_pop = pair_valid && pair_ready;

  // ===========================================================================
  // Lane records
  // ===========================================================================
  // Lane g of a four-pixel group holds pixels 2g and 2g + 1 with xpair
  // 2 column + g. A one-pixel group fills slot 0 only, and its pix_valid
  // tells the even pixel of the pair from the odd one. A marker carries no
  // fade.
  logic [XPAIR_W-1:0] group_xpair;
  logic [        1:0] group_pix_valid;

  if (PIXELS == 1) begin : g_one_pixel
    assign group_xpair = {head_tag.block, head_tag.column[GROUP_COLUMN_W-1:1]};
    assign group_pix_valid = head_tag.empty ? 2'b00 : head_tag.column[0] ? 2'b10 : 2'b01;
  end else begin : g_pairs
    assign group_xpair = XPAIR_W'({head_tag.block, head_tag.column}) << (PAIR_LANES - 1);
    assign group_pix_valid = head_tag.empty ? 2'b00 : 2'b11;
  end

  always_comb begin
    for (int lane = 0; lane < PAIR_LANES; lane++) begin
      pair[lane]              = '0;
      pair[lane].frame_start  = head_tag.frame_start;
      pair[lane].last_of_band = head_tag.last_of_band;
      pair[lane].empty        = head_tag.empty;
      pair[lane].pix_valid    = group_pix_valid;
      pair[lane].band         = head_tag.band[BAND_W-1:0];
      pair[lane].epoch        = head_tag.band[BAND_W];
      pair[lane].line         = head_tag.line;
      pair[lane].xpair        = group_xpair | XPAIR_W'(lane);
      for (int slot = 0; slot < LANE_PIXELS; slot++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          pair[lane].pix[slot].chan[channel].invalid = head_tag.invalid[channel];
          pair[lane].pix[slot].chan[channel].fade =
              head_tag.empty ? '0 : head_fade[LANE_PIXELS*lane+slot][channel];
          pair[lane].pix[slot].chan[channel].u = head_coord[LANE_PIXELS*lane+slot][channel][0];
          pair[lane].pix[slot].chan[channel].v = head_coord[LANE_PIXELS*lane+slot][channel][1];
        end
      end
    end
  end

endmodule
