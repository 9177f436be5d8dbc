// =============================================================================
// bat_filter.sv: texel gather, bilinear filter and output rounding
// =============================================================================

module bat_filter
  import bat_pkg::*;
#(
    parameter  int EYE         = 0,
    parameter  int PIX_PER_CLK = 2,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK)
) (
    input logic clk,
    input logic rst_n,

    // Frame configuration, only this eye's border color is used
    /* verilator lint_off UNUSEDSIGNAL */
    input bat_frame_cfg_t regs_filter_frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Request queue
    input  logic                          tag_filter_req_valid,
    output logic                          filter_tag_req_ready,
    // Miss numbers, releases and lane valid flags belong to the tag unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  bat_request_t [PAIR_LANES-1:0] tag_filter_req,
    /* verilator lint_on UNUSEDSIGNAL */

    // Texel store read, data one cycle after the enable, no read in a stall
    output logic filter_texstore_rd_en,
    output logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0] filter_texstore_rd_lane,
    output logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][SLOT_W-1:0]
        filter_texstore_rd_slot,
    input logic texstore_filter_rd_stall,
    input logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][LIN_W-1:0]
        texstore_filter_rd_data,

    // Reorder buffer write, one record per pair lane
    output logic                            filter_rob_write_valid,
    output bat_rob_write_t [PAIR_LANES-1:0] filter_rob_write
);

  // ===========================================================================
  // Local types
  // ===========================================================================
  localparam int PIXELS = lane_pixels(PIX_PER_CLK);
  localparam int TEXELS = 4;  // footprint order 00, 10, 01, 11
  localparam int BANK_W = $clog2(TEXSTORE_BANKS);
  localparam int CLASS_W = $clog2(TAG_BANKS);
  localparam int WSUM_W = WEIGHT_W + 1;  // 256 - frac
  localparam int PROD_X_W = LIN_W + WEIGHT_W;  // texel times x weight
  localparam int ROW_W = LIN_W + WEIGHT_W;  // weighted row, below 2^24
  localparam int PROD_Y_W = ROW_W + WEIGHT_W;  // row times y weight, below 2^32
  localparam int FADED_W = LIN_W + FADE_W;
  localparam int UNITY = 1 << WEIGHT_W;

  localparam int FADE_SHIFT = 8;
  localparam int OUT_SHIFT = LIN_W - COMP_W;
  localparam int ROUND_F = 1 << (LIN_W - 1);
  localparam int ROUND_FADE = 1 << (FADE_SHIFT - 1);
  localparam int ROUND_OUT = 1 << (OUT_SHIFT - 1);
  localparam int SCALE_SHIFT = 10;  // g - g/1024 approximates g * 1023 / 1024

  if (PIX_PER_CLK != 1 && PIX_PER_CLK != 2 && PIX_PER_CLK != 4) begin : g_bad_rate
    $fatal(1, "bat_filter: PIX_PER_CLK must be 1, 2 or 4");
  end

  typedef struct packed {
    logic               epoch;
    logic               last_of_band;
    logic               empty;
    logic [1:0]         pix_valid;
    logic [BAND_W-1:0]  band;
    logic [1:0]         line;
    logic [XPAIR_W-1:0] xpair;
  } meta_t;

  typedef struct packed {
    logic                invalid;
    logic [FADE_W-1:0]   fade;
    logic [WEIGHT_W-1:0] frac_x;
    logic [WEIGHT_W-1:0] frac_y;
  } chan_ctl_t;

  // ===========================================================================
  // Stage valids
  // ===========================================================================
  localparam int STAGES = 8;

  logic [STAGES:1] valid_q;
  logic            fire_s0;
  logic            ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign filter_tag_req_ready = ready_q && !texstore_filter_rd_stall;
  assign fire_s0 = tag_filter_req_valid && filter_tag_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], fire_s0};
    end
  end

  // ===========================================================================
  // Border color
  // ===========================================================================
  logic [NUM_CHANNELS-1:0][COMP_W-1:0] border_comp;
  logic [NUM_CHANNELS-1:0][ LIN_W-1:0] border_lin;
  logic [NUM_CHANNELS-1:0][COMP_W-1:0] border_out;
  logic [NUM_CHANNELS-1:0][ LIN_W-1:0] border_lin_q;
  logic [NUM_CHANNELS-1:0][COMP_W-1:0] border_out_q;

  for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_border
    // Channel 0 is red in bits 29:20
    assign border_comp[chan] =
        regs_filter_frame_cfg.border_color[EYE][COMP_W*(NUM_CHANNELS-chan)-1-:COMP_W];
    assign border_lin[chan] = {border_comp[chan], border_comp[chan][COMP_W-1-:OUT_SHIFT]};

    // The output rounding returns every expanded border component unchanged
    assign border_out[chan] = border_comp[chan];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      border_lin_q <= '0;
      border_out_q <= '0;
    end else begin
      border_lin_q <= border_lin;
      border_out_q <= border_out;
    end
  end

  // ===========================================================================
  // Stage 0: bank and slot selection in the pop cycle
  // ===========================================================================
  // Each bank holds at most one needed texel of a channel because wider pairs
  // are split upstream, so the slot is an AND-OR over the needed texels.
  logic [PAIR_LANES-1:0][PIXELS-1:0][NUM_CHANNELS-1:0][TEXELS-1:0][BANK_W-1:0] bank_s0;
  logic [PAIR_LANES-1:0][PIXELS-1:0][NUM_CHANNELS-1:0][TEXELS-1:0]             needed_s0;
  logic [PAIR_LANES-1:0][PIXELS-1:0][NUM_CHANNELS-1:0][TEXELS-1:0][SLOT_W-1:0] texel_slot_s0;

  for (genvar lane = 0; lane < PAIR_LANES; lane++) begin : g_lane_s0
    for (genvar pix = 0; pix < PIXELS; pix++) begin : g_pix_s0
      for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_chan_s0
        // The fade is taken at stage 1
        /* verilator lint_off UNUSEDSIGNAL */
        bat_samp_t samp;
        /* verilator lint_on UNUSEDSIGNAL */
        logic      frac_x_nonzero;
        logic      frac_y_nonzero;
        logic      pixel_on;
        logic      pixel_used;

        assign samp = tag_filter_req[lane].samp[pix][chan];
        assign frac_x_nonzero = (samp.frac_x != '0);
        assign frac_y_nonzero = (samp.frac_y != '0);

        // With one pixel per clock slot 0 holds the even or the odd pixel
        assign pixel_on = (PIXELS == 1) ? (tag_filter_req[lane].pix_valid != '0)
            : tag_filter_req[lane].pix_valid[pix];
        assign pixel_used = pixel_on && !tag_filter_req[lane].empty && !samp.invalid;

        for (genvar texel = 0; texel < TEXELS; texel++) begin : g_texel_s0
          localparam int DX = texel % 2;
          localparam int DY = texel / 2;

          logic [        3:0] x_low;
          logic [        2:0] y_low;
          logic [CLASS_W-1:0] tile_class;
          logic               weight_nonzero;

          assign x_low = samp.x_low + 4'(DX);
          assign y_low = samp.y_low[2:0] + 3'(DY);
          assign tile_class = x_low[3:2] + {y_low[2], 1'b0};
          assign bank_s0[lane][pix][chan][texel] = {y_low[1:0], x_low[1:0]};
          assign weight_nonzero = ((DX == 0) || frac_x_nonzero) && ((DY == 0) || frac_y_nonzero);
          assign needed_s0[lane][pix][chan][texel] = weight_nonzero && pixel_used
              && !samp.outside[texel];
          assign texel_slot_s0[lane][pix][chan][texel] =
              tag_filter_req[lane].lane[chan*TAG_BANKS+int'(tile_class)].slot;
        end
      end
    end
  end

  always_comb begin
    filter_texstore_rd_lane = '0;
    filter_texstore_rd_slot = '0;
    for (int lane = 0; lane < PAIR_LANES; lane++) begin
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        for (int bank = 0; bank < TEXSTORE_BANKS; bank++) begin
          for (int pix = 0; pix < PIXELS; pix++) begin
            for (int texel = 0; texel < TEXELS; texel++) begin
              if (needed_s0[lane][pix][chan][texel]
                  && (bank_s0[lane][pix][chan][texel] == BANK_W'(bank))) begin
                filter_texstore_rd_lane[lane][chan][bank] = 1'b1;
                filter_texstore_rd_slot[lane][chan][bank] |= texel_slot_s0[lane][pix][chan][texel];
              end
            end
          end
        end
      end
    end
  end

  assign filter_texstore_rd_en = fire_s0;

  // ===========================================================================
  // Stage 1: request payload, texel store data arrives
  // ===========================================================================
  meta_t     [PAIR_LANES-1:0]                                                       meta_s1;
  chan_ctl_t [PAIR_LANES-1:0][PIXELS-1:0][NUM_CHANNELS-1:0]                         ctl_s1;
  logic      [PAIR_LANES-1:0][PIXELS-1:0][NUM_CHANNELS-1:0][TEXELS-1:0][BANK_W-1:0] bank_s1;
  logic      [PAIR_LANES-1:0][PIXELS-1:0][NUM_CHANNELS-1:0][TEXELS-1:0]             outside_s1;
  logic      [PAIR_LANES-1:0][PIXELS-1:0][NUM_CHANNELS-1:0][TEXELS-1:0]             needed_s1;

  always_ff @(posedge clk) begin
    if (fire_s0) begin
      for (int lane = 0; lane < PAIR_LANES; lane++) begin
        meta_s1[lane].epoch        <= tag_filter_req[lane].epoch;
        meta_s1[lane].last_of_band <= tag_filter_req[lane].last_of_band;
        meta_s1[lane].empty        <= tag_filter_req[lane].empty;
        meta_s1[lane].pix_valid    <= tag_filter_req[lane].pix_valid;
        meta_s1[lane].band         <= tag_filter_req[lane].band;
        meta_s1[lane].line         <= tag_filter_req[lane].line;
        meta_s1[lane].xpair        <= tag_filter_req[lane].xpair;
        for (int pix = 0; pix < PIXELS; pix++) begin
          for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
            ctl_s1[lane][pix][chan].invalid <= tag_filter_req[lane].samp[pix][chan].invalid;
            ctl_s1[lane][pix][chan].fade    <= tag_filter_req[lane].samp[pix][chan].fade;
            ctl_s1[lane][pix][chan].frac_x  <= tag_filter_req[lane].samp[pix][chan].frac_x;
            ctl_s1[lane][pix][chan].frac_y  <= tag_filter_req[lane].samp[pix][chan].frac_y;
            outside_s1[lane][pix][chan]     <= tag_filter_req[lane].samp[pix][chan].outside;
          end
        end
      end
      bank_s1   <= bank_s0;
      needed_s1 <= needed_s0;
    end
  end

  // Texel gather with border substitution. A texel that was not read is
  // forced to zero, because its lane returns an old or undefined word that a
  // zero weight would not clear in four-state simulation.
  logic [PAIR_LANES-1:0][PIXELS-1:0][NUM_CHANNELS-1:0][TEXELS-1:0][LIN_W-1:0] texel_s1;

  for (genvar lane = 0; lane < PAIR_LANES; lane++) begin : g_lane_s1
    for (genvar pix = 0; pix < PIXELS; pix++) begin : g_pix_s1
      for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_chan_s1
        for (genvar texel = 0; texel < TEXELS; texel++) begin : g_texel_s1
          assign texel_s1[lane][pix][chan][texel] =
              outside_s1[lane][pix][chan][texel] ? border_lin_q[chan]
              : !needed_s1[lane][pix][chan][texel] ? '0
              : texstore_filter_rd_data[lane][chan][bank_s1[lane][pix][chan][texel]];
        end
      end
    end
  end

  // ===========================================================================
  // Stages 2 to 7: arithmetic per pixel channel
  // ===========================================================================
  meta_t [PAIR_LANES-1:0] meta_s2;
  meta_t [PAIR_LANES-1:0] meta_s3;
  meta_t [PAIR_LANES-1:0] meta_s4;
  meta_t [PAIR_LANES-1:0] meta_s5;
  meta_t [PAIR_LANES-1:0] meta_s6;
  meta_t [PAIR_LANES-1:0] meta_s7;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      meta_s2 <= meta_s1;
    end
    if (valid_q[2]) begin
      meta_s3 <= meta_s2;
    end
    if (valid_q[3]) begin
      meta_s4 <= meta_s3;
    end
    if (valid_q[4]) begin
      meta_s5 <= meta_s4;
    end
    if (valid_q[5]) begin
      meta_s6 <= meta_s5;
    end
    if (valid_q[6]) begin
      meta_s7 <= meta_s6;
    end
  end

  logic [PAIR_LANES-1:0][PIXELS-1:0][NUM_CHANNELS-1:0][COMP_W-1:0] comp_s8;

  for (genvar lane = 0; lane < PAIR_LANES; lane++) begin : g_lane
    for (genvar pix = 0; pix < PIXELS; pix++) begin : g_pix
      for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_chan

        // Stage 2: texel times x weight
        logic      [TEXELS-1:0][   LIN_W-1:0] texel_s2;
        chan_ctl_t                            ctl_s2;
        logic      [TEXELS-1:0][PROD_X_W-1:0] prod_x_s3;
        chan_ctl_t                            ctl_s3;
        logic      [WSUM_W-1:0]               weight_x0_s2;
        logic      [WSUM_W-1:0]               weight_x1_s2;

        always_ff @(posedge clk) begin
          if (valid_q[1]) begin
            texel_s2 <= texel_s1[lane][pix][chan];
            ctl_s2   <= ctl_s1[lane][pix][chan];
          end
        end

        assign weight_x0_s2 = WSUM_W'(UNITY) - WSUM_W'(ctl_s2.frac_x);
        assign weight_x1_s2 = WSUM_W'(ctl_s2.frac_x);

        always_ff @(posedge clk) begin
          if (valid_q[2]) begin
            prod_x_s3[0] <= PROD_X_W'(texel_s2[0] * weight_x0_s2);
            prod_x_s3[1] <= PROD_X_W'(texel_s2[1] * weight_x1_s2);
            prod_x_s3[2] <= PROD_X_W'(texel_s2[2] * weight_x0_s2);
            prod_x_s3[3] <= PROD_X_W'(texel_s2[3] * weight_x1_s2);
            ctl_s3       <= ctl_s2;
          end
        end

        // Stage 3: top and bottom rows
        logic      [ROW_W-1:0] row_top_s4;
        logic      [ROW_W-1:0] row_bottom_s4;
        // The x weight is spent by stage 3
        /* verilator lint_off UNUSEDSIGNAL */
        chan_ctl_t             ctl_s4;
        /* verilator lint_on UNUSEDSIGNAL */

        always_ff @(posedge clk) begin
          if (valid_q[3]) begin
            row_top_s4    <= prod_x_s3[0] + prod_x_s3[1];
            row_bottom_s4 <= prod_x_s3[2] + prod_x_s3[3];
            ctl_s4        <= ctl_s3;
          end
        end

        // Stage 4: rows times y weight
        logic [  WSUM_W-1:0] weight_y0_s4;
        logic [  WSUM_W-1:0] weight_y1_s4;
        logic [PROD_Y_W-1:0] prod_top_s5;
        logic [PROD_Y_W-1:0] prod_bottom_s5;
        logic [  FADE_W-1:0] fade_s5;
        logic                invalid_s5;

        assign weight_y0_s4 = WSUM_W'(UNITY) - WSUM_W'(ctl_s4.frac_y);
        assign weight_y1_s4 = WSUM_W'(ctl_s4.frac_y);

        always_ff @(posedge clk) begin
          if (valid_q[4]) begin
            prod_top_s5    <= PROD_Y_W'(row_top_s4 * weight_y0_s4);
            prod_bottom_s5 <= PROD_Y_W'(row_bottom_s4 * weight_y1_s4);
            fade_s5        <= ctl_s4.fade;
            invalid_s5     <= ctl_s4.invalid;
          end
        end

        // Stage 5: vertical sum rounded to 16 bits
        logic [ LIN_W-1:0] linear_s6;
        logic [FADE_W-1:0] fade_s6;
        logic              invalid_s6;

        always_ff @(posedge clk) begin
          if (valid_q[5]) begin
            linear_s6  <= LIN_W'((prod_top_s5 + prod_bottom_s5 + PROD_Y_W'(ROUND_F)) >> LIN_W);
            fade_s6    <= fade_s5;
            invalid_s6 <= invalid_s5;
          end
        end

        // Stage 6: edge fade, rounded to 16 bits
        logic [LIN_W-1:0] faded_s7;
        logic             invalid_s7;

        always_ff @(posedge clk) begin
          if (valid_q[6]) begin
            faded_s7   <= LIN_W'((linear_s6 * fade_s6 + FADED_W'(ROUND_FADE)) >> FADE_SHIFT);
            invalid_s7 <= invalid_s6;
          end
        end

        // Stage 7: output rounding
        logic [COMP_W-1:0] comp_s7;

        assign comp_s7 = invalid_s7 ? border_out_q[chan]
          : COMP_W'((faded_s7 - (faded_s7 >> SCALE_SHIFT) + LIN_W'(ROUND_OUT)) >> OUT_SHIFT);

        always_ff @(posedge clk) begin
          if (valid_q[7]) begin
            comp_s8[lane][pix][chan] <= comp_s7;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 8: reorder buffer write
  // ===========================================================================
  meta_t [PAIR_LANES-1:0] meta_s8;

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      meta_s8 <= meta_s7;
    end
  end

  assign filter_rob_write_valid = valid_q[8];

  // Slot 1 is not built with one pixel per clock
  always_comb begin
    for (int lane = 0; lane < PAIR_LANES; lane++) begin
      filter_rob_write[lane].epoch        = meta_s8[lane].epoch;
      filter_rob_write[lane].last_of_band = meta_s8[lane].last_of_band;
      filter_rob_write[lane].empty        = meta_s8[lane].empty;
      filter_rob_write[lane].pix_valid    = meta_s8[lane].pix_valid;
      filter_rob_write[lane].band         = meta_s8[lane].band;
      filter_rob_write[lane].line         = meta_s8[lane].line;
      filter_rob_write[lane].xpair        = meta_s8[lane].xpair;
      filter_rob_write[lane].pixel        = '0;
      for (int pix = 0; pix < PIXELS; pix++) begin
        filter_rob_write[lane].pixel[pix] = {
          comp_s8[lane][pix][0], comp_s8[lane][pix][1], comp_s8[lane][pix][2]
        };
      end
    end
  end

endmodule
