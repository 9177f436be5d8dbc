// =============================================================================
// bat_tag_map.sv: footprint mapper and pair splitter
// =============================================================================

module bat_tag_map
  import bat_pkg::*;
  import bat_tag_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic            [TEXEL_W-1:0] buf_width,
    input  logic            [TEXEL_W-1:0] buf_height,
    input  logic                          pair_valid,
    output logic                          pair_ready,
    input  bat_pair_t                     pair,
    output logic                          mapped_valid,
    input  logic                          mapped_ready,
    output bat_tag_mapped_t               mapped,
    output logic                          step_stall,
    output logic                          busy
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

  // ===========================================================================
  // Stage 1: pair register
  // ===========================================================================
  logic pair_valid_s1;
  bat_pair_t pair_s1;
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
  // Stage 1: texel positions, bounds and pair span
  // ===========================================================================
  edge_t width_edge;
  edge_t height_edge;
  edge_t width_last;
  edge_t height_last;

  assign width_edge  = edge_t'({1'b0, buf_width});
  assign height_edge = edge_t'({1'b0, buf_height});
  assign width_last  = width_edge - edge_t'(1);
  assign height_last = height_edge - edge_t'(1);

  bat_samp_t [1:0][NUM_CHANNELS-1:0] samp_s1;
  chan_foot_t [1:0][NUM_CHANNELS-1:0] foot_s1;
  logic [1:0][NUM_CHANNELS-1:0] chan_ok_s1;
  logic [1:0][NUM_CHANNELS-1:0] nonzero_x_s1;
  logic [1:0][NUM_CHANNELS-1:0] nonzero_y_s1;
  edge_t [1:0][NUM_CHANNELS-1:0] texel_x_s1;
  edge_t [1:0][NUM_CHANNELS-1:0] texel_y_s1;
  logic split_s1;
  bat_tag_head_t head_s1;

  always_comb begin
    head_s1.epoch = pair_s1.epoch;
    head_s1.frame_start = pair_s1.frame_start;
    head_s1.last_of_band = pair_s1.last_of_band;
    head_s1.empty = pair_s1.empty;
    head_s1.pix_valid = pair_s1.pix_valid;
    head_s1.band = pair_s1.band;
    head_s1.line = pair_s1.line;
    head_s1.xpair = pair_s1.xpair;
    head_s1.samp = samp_s1;
  end

  always_comb begin
    for (int pix = 0; pix < 2; pix++) begin
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        logic outside_x0;
        logic outside_x1;
        logic outside_y0;
        logic outside_y1;
        logic [TEXELS-1:0] nonzero;
        bat_chan_coord_t coord;

        coord = pair_s1.pix[pix].chan[chan];
        texel_x_s1[pix][chan] = edge_t'($signed(coord.u[COORD_W-1:COORD_FRAC]));
        texel_y_s1[pix][chan] = edge_t'($signed(coord.v[COORD_W-1:COORD_FRAC]));
        nonzero_x_s1[pix][chan] = (coord.u[COORD_FRAC-1:0] != '0);
        nonzero_y_s1[pix][chan] = (coord.v[COORD_FRAC-1:0] != '0);
        chan_ok_s1[pix][chan] = pair_s1.pix_valid[pix] && !pair_s1.empty && !coord.invalid;

        // Bounds
        outside_x0 = texel_x_s1[pix][chan][EDGE_W-1] || (texel_x_s1[pix][chan] >= width_edge);
        outside_x1 = (texel_x_s1[pix][chan] < edge_t'(-1)) || (texel_x_s1[pix][chan] >= width_last);
        outside_y0 = texel_y_s1[pix][chan][EDGE_W-1] || (texel_y_s1[pix][chan] >= height_edge);
        outside_y1 = (texel_y_s1[pix][chan] < edge_t'(-1))
            || (texel_y_s1[pix][chan] >= height_last);

        nonzero = {
          nonzero_x_s1[pix][chan] && nonzero_y_s1[pix][chan],
          nonzero_y_s1[pix][chan],
          nonzero_x_s1[pix][chan],
          1'b1
        };

        samp_s1[pix][chan].invalid = coord.invalid;
        samp_s1[pix][chan].fade = coord.fade;
        samp_s1[pix][chan].x_low = coord.u[COORD_FRAC+3:COORD_FRAC];
        samp_s1[pix][chan].y_low = coord.v[COORD_FRAC+3:COORD_FRAC];
        samp_s1[pix][chan].frac_x = coord.u[COORD_FRAC-1:0];
        samp_s1[pix][chan].frac_y = coord.v[COORD_FRAC-1:0];
        samp_s1[pix][chan].outside = {
          outside_x1 || outside_y1,
          outside_x0 || outside_y1,
          outside_x1 || outside_y0,
          outside_x0 || outside_y0
        };

        // Texels read from memory and their tiles
        foot_s1[pix][chan].fetch = nonzero & ~samp_s1[pix][chan].outside
            & {TEXELS{chan_ok_s1[pix][chan]}};
        foot_s1[pix][chan].tile_x0 = coord.u[COORD_FRAC+2+:TILE_W];
        foot_s1[pix][chan].tile_x1 = coord.u[COORD_FRAC+2+:TILE_W]
            + TILE_W'(coord.u[COORD_FRAC+:2] == 2'b11);
        foot_s1[pix][chan].tile_y0 = coord.v[COORD_FRAC+2+:TILE_W];
        foot_s1[pix][chan].tile_y1 = coord.v[COORD_FRAC+2+:TILE_W]
            + TILE_W'(coord.v[COORD_FRAC+:2] == 2'b11);
      end
    end
  end

  // Split when the nonzero-weight texels of both pixels span more than four
  always_comb begin
    split_s1 = 1'b0;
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
        split_s1 = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Stage 2: footprint register and splitter
  // ===========================================================================
  logic texel_valid_s2;
  logic split_s2;
  logic second_s2;
  bat_tag_head_t head_s2;
  chan_foot_t [1:0][NUM_CHANNELS-1:0] foot_s2;
  logic accept_s3;
  logic emit_s2;
  logic done_s2;

  assign emit_s2   = texel_valid_s2 && accept_s3;
  assign done_s2   = !split_s2 || second_s2;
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
      head_s2  <= head_s1;
      foot_s2  <= foot_s1;
      split_s2 <= split_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_s2 <= 1'b0;
    end else if (emit_s2) begin
      second_s2 <= split_s2 && !second_s2;
    end
  end

  assign step_stall = emit_s2 && split_s2 && !second_s2;

  // ===========================================================================
  // Stage 2: lane tiles of the request
  // ===========================================================================
  logic [1:0] pix_mask_s2;
  bat_tag_mapped_t mapped_s2;

  always_comb begin
    pix_mask_s2 = split_s2 ? (second_s2 ? 2'b10 : 2'b01) : 2'b11;

    mapped_s2.head = head_s2;
    mapped_s2.head.frame_start = head_s2.frame_start && !second_s2;
    mapped_s2.head.last_of_band = head_s2.last_of_band && done_s2;
    mapped_s2.head.pix_valid = head_s2.pix_valid & pix_mask_s2;

    mapped_s2.lane_use = '0;
    mapped_s2.lane_tile = '0;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      for (int pix = 0; pix < 2; pix++) begin
        for (int texel = 0; texel < TEXELS; texel++) begin
          bat_tile_t tile;
          logic [1:0] tile_class;
          int lane;

          tile.tx = texel[0] ? foot_s2[pix][chan].tile_x1 : foot_s2[pix][chan].tile_x0;
          tile.ty = texel[1] ? foot_s2[pix][chan].tile_y1 : foot_s2[pix][chan].tile_y0;
          tile_class = {tile.tx[1] ^ tile.ty[0], tile.tx[0]};
          lane = chan * TAG_BANKS + int'(tile_class);
          if (foot_s2[pix][chan].fetch[texel] && pix_mask_s2[pix]) begin
            mapped_s2.lane_use[lane]  = 1'b1;
            mapped_s2.lane_tile[lane] = mapped_s2.lane_tile[lane] | tile;
          end
        end
      end
    end

    // Channels of one bank asking for the same tile
    for (int bank = 0; bank < TAG_BANKS; bank++) begin
      mapped_s2.chan_equal[bank][0] = mapped_s2.lane_tile[bank] ==
          mapped_s2.lane_tile[TAG_BANKS+bank];
      mapped_s2.chan_equal[bank][1] = mapped_s2.lane_tile[bank] ==
          mapped_s2.lane_tile[2*TAG_BANKS+bank];
      mapped_s2.chan_equal[bank][2] = mapped_s2.lane_tile[TAG_BANKS+bank] ==
          mapped_s2.lane_tile[2*TAG_BANKS+bank];
    end
  end

  // ===========================================================================
  // Stage 3: mapped request register
  // ===========================================================================
  logic mapped_valid_s3;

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
      mapped <= mapped_s2;
    end
  end

  assign mapped_valid = mapped_valid_s3;
  assign busy = pair_valid_s1 || texel_valid_s2 || mapped_valid_s3;

endmodule
