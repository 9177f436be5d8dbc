// =============================================================================
// bat_tag_map.sv: footprint mapper and pair splitter
// =============================================================================

module bat_tag_map
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter  int PIX_PER_CLK = 2,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK),
    localparam int LANE_PIXELS = lane_pixels(PIX_PER_CLK),
    localparam int REFS        = NUM_CHANNELS * PAIR_LANES
) (
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    input  logic           [   TEXEL_W-1:0]                                    buf_width,
    input  logic           [   TEXEL_W-1:0]                                    buf_height,
    input  logic                                                               pair_valid,
    output logic                                                               pair_ready,
    // Slot 1 is not read with one pixel per clock
    /* verilator lint_off UNUSEDSIGNAL */
    input  bat_pair_t      [PAIR_LANES-1:0]                                    pair,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                               mapped_valid,
    input  logic                                                               mapped_ready,
    output bat_tag_flags_t [PAIR_LANES-1:0]                                    mapped_flags,
    output bat_samp_t      [PAIR_LANES-1:0][LANE_PIXELS-1:0][NUM_CHANNELS-1:0] mapped_samp,
    output logic           [PAIR_LANES-1:0][  NUM_LANES-1:0]                   mapped_lane_use,
    output bat_tile_t      [PAIR_LANES-1:0][  NUM_LANES-1:0]                   mapped_lane_tile,
    output logic           [PAIR_LANES-1:0][  NUM_LANES-1:0]                   mapped_lane_same,
    output logic           [ TAG_BANKS-1:0][       REFS-1:0][        REFS-1:0] mapped_ref_equal,
    output logic                                                               step_stall,
    output logic                                                               busy
);

  localparam int EDGE_W = TEXEL_W + 1;
  localparam int NEAR_SPAN = 3;
  localparam int FAR_SPAN = 4;

  typedef logic signed [EDGE_W-1:0] edge_t;

  // Per pixel channel footprint after the bounds checks
  typedef struct packed {
    logic [TEXELS-1:0] fetch;
    logic [TILE_W-1:0] tile_x0;
    logic [TILE_W-1:0] tile_x1;
    logic [TILE_W-1:0] tile_y0;
    logic [TILE_W-1:0] tile_y1;
  } chan_foot_t;

  typedef bat_samp_t [LANE_PIXELS-1:0][NUM_CHANNELS-1:0] lane_samp_t;
  typedef chan_foot_t [LANE_PIXELS-1:0][NUM_CHANNELS-1:0] lane_foot_t;

  // ===========================================================================
  // Stage 1: group register
  // ===========================================================================
  logic pair_valid_s1;
  bat_pair_t [PAIR_LANES-1:0] pair_s1;
  logic accept_s1;
  logic accept_s2;

  assign accept_s1  = !pair_valid_s1 || accept_s2;
  assign pair_ready = accept_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_s1 <= 1'b0;
    end else if (accept_s1) begin
      pair_valid_s1 <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_s1 && pair_valid) begin
      pair_s1 <= pair;
    end
  end

  // ===========================================================================
  // Stage 1: texel positions, bounds and pair span of every pair lane
  // ===========================================================================
  edge_t width_edge;
  edge_t height_edge;
  edge_t width_last;
  edge_t height_last;

  assign width_edge  = edge_t'({1'b0, buf_width});
  assign height_edge = edge_t'({1'b0, buf_height});
  assign width_last  = width_edge - edge_t'(1);
  assign height_last = height_edge - edge_t'(1);

  bat_tag_flags_t [PAIR_LANES-1:0] flags_s1;
  lane_samp_t [PAIR_LANES-1:0] samp_s1;
  lane_foot_t [PAIR_LANES-1:0] foot_s1;
  logic [PAIR_LANES-1:0] split_s1;

  for (genvar pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin : g_lane
    bat_pair_t pair_lane_s1;
    lane_samp_t samp_lane_s1;
    lane_foot_t foot_lane_s1;
    logic [LANE_PIXELS-1:0][NUM_CHANNELS-1:0] chan_ok_s1;
    logic [LANE_PIXELS-1:0][NUM_CHANNELS-1:0] nonzero_x_s1;
    logic [LANE_PIXELS-1:0][NUM_CHANNELS-1:0] nonzero_y_s1;
    edge_t [LANE_PIXELS-1:0][NUM_CHANNELS-1:0] texel_x_s1;
    edge_t [LANE_PIXELS-1:0][NUM_CHANNELS-1:0] texel_y_s1;

    assign pair_lane_s1 = pair_s1[pair_lane];

    always_comb begin
      flags_s1[pair_lane].epoch = pair_lane_s1.epoch;
      flags_s1[pair_lane].frame_start = pair_lane_s1.frame_start;
      flags_s1[pair_lane].last_of_band = pair_lane_s1.last_of_band;
      flags_s1[pair_lane].empty = pair_lane_s1.empty;
      flags_s1[pair_lane].pix_valid = pair_lane_s1.pix_valid;
      flags_s1[pair_lane].band = pair_lane_s1.band;
      flags_s1[pair_lane].line = pair_lane_s1.line;
      flags_s1[pair_lane].xpair = pair_lane_s1.xpair;
    end

    // With one pixel per clock the pixel sits in slot 0 whichever its position
    always_comb begin
      for (int pix = 0; pix < LANE_PIXELS; pix++) begin
        for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
          logic outside_x0;
          logic outside_x1;
          logic outside_y0;
          logic outside_y1;
          logic pix_used;
          logic [TEXELS-1:0] nonzero;
          bat_chan_coord_t coord;

          coord = pair_lane_s1.pix[pix].chan[chan];
          pix_used = (LANE_PIXELS == 1) ? (pair_lane_s1.pix_valid != '0)
              : pair_lane_s1.pix_valid[pix];
          texel_x_s1[pix][chan] = edge_t'($signed(coord.u[COORD_W-1:COORD_FRAC]));
          texel_y_s1[pix][chan] = edge_t'($signed(coord.v[COORD_W-1:COORD_FRAC]));
          nonzero_x_s1[pix][chan] = (coord.u[COORD_FRAC-1:0] != '0);
          nonzero_y_s1[pix][chan] = (coord.v[COORD_FRAC-1:0] != '0);
          chan_ok_s1[pix][chan] = pix_used && !pair_lane_s1.empty && !coord.invalid;

          // Bounds
          outside_x0 = texel_x_s1[pix][chan][EDGE_W-1] || (texel_x_s1[pix][chan] >= width_edge);
          outside_x1 = (texel_x_s1[pix][chan] < edge_t'(-1))
              || (texel_x_s1[pix][chan] >= width_last);
          outside_y0 = texel_y_s1[pix][chan][EDGE_W-1] || (texel_y_s1[pix][chan] >= height_edge);
          outside_y1 = (texel_y_s1[pix][chan] < edge_t'(-1))
              || (texel_y_s1[pix][chan] >= height_last);

          nonzero = {
            nonzero_x_s1[pix][chan] && nonzero_y_s1[pix][chan],
            nonzero_y_s1[pix][chan],
            nonzero_x_s1[pix][chan],
            1'b1
          };

          samp_lane_s1[pix][chan].invalid = coord.invalid;
          samp_lane_s1[pix][chan].fade = coord.fade;
          samp_lane_s1[pix][chan].x_low = coord.u[COORD_FRAC+3:COORD_FRAC];
          samp_lane_s1[pix][chan].y_low = coord.v[COORD_FRAC+3:COORD_FRAC];
          samp_lane_s1[pix][chan].frac_x = coord.u[COORD_FRAC-1:0];
          samp_lane_s1[pix][chan].frac_y = coord.v[COORD_FRAC-1:0];
          samp_lane_s1[pix][chan].outside = {
            outside_x1 || outside_y1,
            outside_x0 || outside_y1,
            outside_x1 || outside_y0,
            outside_x0 || outside_y0
          };

          // Texels read from memory and their tiles
          foot_lane_s1[pix][chan].fetch = nonzero & ~samp_lane_s1[pix][chan].outside
              & {TEXELS{chan_ok_s1[pix][chan]}};
          foot_lane_s1[pix][chan].tile_x0 = coord.u[COORD_FRAC+2+:TILE_W];
          foot_lane_s1[pix][chan].tile_x1 = coord.u[COORD_FRAC+2+:TILE_W]
              + TILE_W'(coord.u[COORD_FRAC+:2] == 2'b11);
          foot_lane_s1[pix][chan].tile_y0 = coord.v[COORD_FRAC+2+:TILE_W];
          foot_lane_s1[pix][chan].tile_y1 = coord.v[COORD_FRAC+2+:TILE_W]
              + TILE_W'(coord.v[COORD_FRAC+:2] == 2'b11);
        end
      end
    end

    assign samp_s1[pair_lane] = samp_lane_s1;
    assign foot_s1[pair_lane] = foot_lane_s1;

    // Split when the nonzero-weight texels of both pixels span more than four
    if (LANE_PIXELS > 1) begin : g_split
      always_comb begin
        split_s1[pair_lane] = 1'b0;
        for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
          edge_t delta_x;
          edge_t delta_y;
          logic  wide_x;
          logic  wide_y;

          delta_x = texel_x_s1[1][chan] - texel_x_s1[0][chan];
          delta_y = texel_y_s1[1][chan] - texel_y_s1[0][chan];
          wide_x = (delta_x >= edge_t'(nonzero_x_s1[1][chan] ? NEAR_SPAN : FAR_SPAN))
              || (delta_x <= -edge_t'(nonzero_x_s1[0][chan] ? NEAR_SPAN : FAR_SPAN));
          wide_y = (delta_y >= edge_t'(nonzero_y_s1[1][chan] ? NEAR_SPAN : FAR_SPAN))
              || (delta_y <= -edge_t'(nonzero_y_s1[0][chan] ? NEAR_SPAN : FAR_SPAN));
          if (chan_ok_s1[0][chan] && chan_ok_s1[1][chan] && (wide_x || wide_y)) begin
            split_s1[pair_lane] = 1'b1;
          end
        end
      end
    end else begin : g_no_split
      assign split_s1[pair_lane] = 1'b0;
    end
  end

  // ===========================================================================
  // Stage 2: footprint register and splitter
  // ===========================================================================
  logic texel_valid_s2;
  logic [PAIR_LANES-1:0] split_s2;
  logic split_any_s2;
  logic second_s2;
  bat_tag_flags_t [PAIR_LANES-1:0] flags_s2;
  lane_samp_t [PAIR_LANES-1:0] samp_s2;
  lane_foot_t [PAIR_LANES-1:0] foot_s2;
  logic accept_s3;
  logic emit_s2;
  logic done_s2;

  assign split_any_s2 = (split_s2 != '0);
  assign emit_s2 = texel_valid_s2 && accept_s3;
  assign done_s2 = !split_any_s2 || second_s2;
  assign accept_s2 = !texel_valid_s2 || (accept_s3 && done_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      texel_valid_s2 <= 1'b0;
    end else if (accept_s2) begin
      texel_valid_s2 <= pair_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_s2 && pair_valid_s1) begin
      flags_s2 <= flags_s1;
      samp_s2  <= samp_s1;
      foot_s2  <= foot_s1;
      split_s2 <= split_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_s2 <= 1'b0;
    end else if (emit_s2) begin
      second_s2 <= split_any_s2 && !second_s2;
    end
  end

  // Every split pair lane counts once. The first request of the group counts
  // one, and the second counts the other when both lanes split.
  assign step_stall = emit_s2 && (second_s2 ? (PAIR_LANES > 1 && split_s2 == '1) : split_any_s2);

  // ===========================================================================
  // Stage 2: lane tiles of the request
  // ===========================================================================
  // The first request of a split group carries slot 0 of the split lanes and
  // both slots of the others, the second only slot 1 of the split lanes.
  typedef struct packed {
    bat_tag_flags_t [PAIR_LANES-1:0]           flags;
    logic [PAIR_LANES-1:0][NUM_LANES-1:0]      lane_use;
    bat_tile_t [PAIR_LANES-1:0][NUM_LANES-1:0] lane_tile;
    logic [PAIR_LANES-1:0][NUM_LANES-1:0]      lane_same;
    logic [TAG_BANKS-1:0][REFS-1:0][REFS-1:0]  ref_equal;
  } mapped_t;

  logic [PAIR_LANES-1:0][1:0] pix_mask_s2;
  mapped_t mapped_s2;
  mapped_t mapped_s3;

  always_comb begin
    for (int pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin
      if (!split_any_s2) begin
        pix_mask_s2[pair_lane] = 2'b11;
      end else if (split_s2[pair_lane]) begin
        pix_mask_s2[pair_lane] = second_s2 ? 2'b10 : 2'b01;
      end else begin
        pix_mask_s2[pair_lane] = second_s2 ? 2'b00 : 2'b11;
      end

      mapped_s2.flags[pair_lane] = flags_s2[pair_lane];
      mapped_s2.flags[pair_lane].frame_start = flags_s2[pair_lane].frame_start && !second_s2;
      mapped_s2.flags[pair_lane].last_of_band = flags_s2[pair_lane].last_of_band && done_s2;
      mapped_s2.flags[pair_lane].pix_valid = flags_s2[pair_lane].pix_valid & pix_mask_s2[pair_lane];
    end

    mapped_s2.lane_use  = '0;
    mapped_s2.lane_tile = '0;
    for (int pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        for (int pix = 0; pix < LANE_PIXELS; pix++) begin
          for (int texel = 0; texel < TEXELS; texel++) begin
            chan_foot_t foot;
            bat_tile_t tile;
            logic [1:0] tile_class;
            int lane;

            foot = foot_s2[pair_lane][pix][chan];
            tile.tx = texel[0] ? foot.tile_x1 : foot.tile_x0;
            tile.ty = texel[1] ? foot.tile_y1 : foot.tile_y0;
            tile_class = {tile.tx[1] ^ tile.ty[0], tile.tx[0]};
            lane = chan * TAG_BANKS + int'(tile_class);
            if (foot.fetch[texel] && (LANE_PIXELS == 1 || pix_mask_s2[pair_lane][pix])) begin
              mapped_s2.lane_use[pair_lane][lane]  = 1'b1;
              mapped_s2.lane_tile[pair_lane][lane] = mapped_s2.lane_tile[pair_lane][lane] | tile;
            end
          end
        end
      end
    end

    // Lane tiles against the previous request, which stage 3 still holds
    // whether or not it has been taken
    for (int pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        mapped_s2.lane_same[pair_lane][lane] =
            (mapped_s2.lane_tile[pair_lane][lane] == mapped_s3.lane_tile[pair_lane][lane]);
      end
    end

    // References of one bank asking for the same tile, index pair lane * 3 +
    // channel, only the pairs below the diagonal are built
    mapped_s2.ref_equal = '0;
    for (int bank = 0; bank < TAG_BANKS; bank++) begin
      for (int first = 0; first < REFS; first++) begin
        for (int second = first + 1; second < REFS; second++) begin
          mapped_s2.ref_equal[bank][first][second] =
              mapped_s2.lane_tile[first/NUM_CHANNELS][(first%NUM_CHANNELS)*TAG_BANKS+bank] ==
              mapped_s2.lane_tile[second/NUM_CHANNELS][(second%NUM_CHANNELS)*TAG_BANKS+bank];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 3: mapped request register
  // ===========================================================================
  logic mapped_valid_s3;
  lane_samp_t [PAIR_LANES-1:0] samp_s3;

  assign accept_s3 = !mapped_valid_s3 || mapped_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mapped_valid_s3 <= 1'b0;
    end else if (accept_s3) begin
      mapped_valid_s3 <= texel_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_s2) begin
      mapped_s3 <= mapped_s2;
      samp_s3   <= samp_s2;
    end
  end

  assign mapped_valid = mapped_valid_s3;
  assign mapped_flags = mapped_s3.flags;
  assign mapped_samp = samp_s3;
  assign mapped_lane_use = mapped_s3.lane_use;
  assign mapped_lane_tile = mapped_s3.lane_tile;
  assign mapped_lane_same = mapped_s3.lane_same;
  assign mapped_ref_equal = mapped_s3.ref_equal;
  assign busy = pair_valid_s1 || texel_valid_s2 || mapped_valid_s3;

endmodule
