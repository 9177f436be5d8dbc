// =============================================================================
// bat_filter_chk.sv: filter handshake, read and bank checks
// =============================================================================

module bat_filter_chk
  import bat_pkg::*;
#(
    parameter  int PIX_PER_CLK = 2,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK)
) (
    input logic clk,
    input logic rst_n,
    input logic tag_filter_req_valid,
    input logic filter_tag_req_ready,
    input bat_request_t [PAIR_LANES-1:0] tag_filter_req,
    input logic filter_texstore_rd_en,
    input logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0] filter_texstore_rd_lane,
    input logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][SLOT_W-1:0]
        filter_texstore_rd_slot,
    input logic texstore_filter_rd_stall,
    input logic filter_rob_write_valid,
    input bat_rob_write_t [PAIR_LANES-1:0] filter_rob_write
);

  localparam int LATENCY = 8;
  localparam int META_W = 2 + 2 + BAND_W + 2 + XPAIR_W;

  logic                              pop;
  logic [PAIR_LANES-1:0][META_W-1:0] req_meta;
  logic [PAIR_LANES-1:0][META_W-1:0] write_meta;

  assign pop = tag_filter_req_valid && filter_tag_req_ready;

  for (genvar lane = 0; lane < PAIR_LANES; lane++) begin : g_meta
    assign req_meta[lane] = {
      tag_filter_req[lane].last_of_band,
      tag_filter_req[lane].empty,
      tag_filter_req[lane].pix_valid,
      tag_filter_req[lane].band,
      tag_filter_req[lane].line,
      tag_filter_req[lane].xpair
    };
    assign write_meta[lane] = {
      filter_rob_write[lane].last_of_band,
      filter_rob_write[lane].empty,
      filter_rob_write[lane].pix_valid,
      filter_rob_write[lane].band,
      filter_rob_write[lane].line,
      filter_rob_write[lane].xpair
    };
  end

  // ===========================================================================
  // Request handshake
  // ===========================================================================
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_filter_req_valid && !filter_tag_req_ready
      |=> tag_filter_req_valid && $stable(
      tag_filter_req
  ));

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !filter_tag_req_ready && !filter_rob_write_valid);

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !texstore_filter_rd_stall |-> filter_tag_req_ready);

  a_no_pop_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
    texstore_filter_rd_stall |-> !filter_tag_req_ready);

  // ===========================================================================
  // Texel store read in the pop cycle
  // ===========================================================================
  a_read_with_pop :
  assert property (@(posedge clk) disable iff (!rst_n) filter_texstore_rd_en == pop);

  // ===========================================================================
  // Fixed latency and order to the reorder buffer
  // ===========================================================================
  a_write_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> ##LATENCY filter_rob_write_valid);

  a_write_has_pop :
  assert property (@(posedge clk) disable iff (!rst_n) filter_rob_write_valid |-> $past(
      pop, LATENCY
  ) && write_meta == $past(
      req_meta, LATENCY
  ));

  // ===========================================================================
  // Footprint contract with the tag unit
  // ===========================================================================
  // Every needed texel's lane carries a slot, and two needed texels of one
  // channel that share a bank are the same texel.
  localparam int TEXELS = 4;
  localparam int PIXELS = lane_pixels(PIX_PER_CLK);
  localparam int SLOTS = PIXELS * TEXELS;

  for (genvar lane = 0; lane < PAIR_LANES; lane++) begin : g_lane
    for (genvar chan = 0; chan < NUM_CHANNELS; chan++) begin : g_chan
      logic [SLOTS-1:0]      needed;
      logic [SLOTS-1:0][3:0] texel_x;
      logic [SLOTS-1:0][3:0] texel_y;
      logic [SLOTS-1:0]      lane_ok;

      for (genvar index = 0; index < SLOTS; index++) begin : g_texel
        localparam int PIX = index / TEXELS;
        localparam int DX = index % 2;
        localparam int DY = (index % TEXELS) / 2;

        bat_samp_t samp;
        logic [1:0] tile_class;

        assign samp = tag_filter_req[lane].samp[PIX][chan];
        assign texel_x[index] = samp.x_low + 4'(DX);
        assign texel_y[index] = samp.y_low + 4'(DY);
        assign tile_class = texel_x[index][3:2] + {texel_y[index][2], 1'b0};
        assign needed[index] = ((PIXELS == 1) ? (tag_filter_req[lane].pix_valid != '0)
            : tag_filter_req[lane].pix_valid[PIX]) && !tag_filter_req[lane].empty
            && !samp.invalid && !samp.outside[index%TEXELS]
            && ((DX == 0) || samp.frac_x != '0) && ((DY == 0) || samp.frac_y != '0);
        assign lane_ok[index] = !needed[index]
            || tag_filter_req[lane].lane[chan*TAG_BANKS+int'(tile_class)].valid;
      end

      logic [TEXSTORE_BANKS-1:0] needed_banks;

      always_comb begin
        needed_banks = '0;
        for (int index = 0; index < SLOTS; index++) begin
          if (needed[index]) begin
            needed_banks[{texel_y[index][1:0], texel_x[index][1:0]}] = 1'b1;
          end
        end
      end

      // A lane is read exactly when one of its texels is needed
      a_lane_enable_needed :
      assert property (@(posedge clk) disable iff (!rst_n)
        pop |-> filter_texstore_rd_lane[lane][chan] == needed_banks);

      logic bank_conflict;

      always_comb begin
        bank_conflict = 1'b0;
        for (int first = 0; first < SLOTS; first++) begin
          for (int second = 0; second < SLOTS; second++) begin
            if (needed[first] && needed[second]
                && texel_x[first][1:0] == texel_x[second][1:0]
                && texel_y[first][1:0] == texel_y[second][1:0]
                && (texel_x[first] != texel_x[second] || texel_y[first] != texel_y[second])) begin
              bank_conflict = 1'b1;
            end
          end
        end
      end

      a_needed_lane_valid :
      assert property (@(posedge clk) disable iff (!rst_n) pop |-> &lane_ok);

      a_one_texel_per_bank :
      assert property (@(posedge clk) disable iff (!rst_n) pop |-> !bank_conflict);

      // With one pixel per clock the store has four banks per channel,
      // bank 2 (y mod 2) + (x mod 2), and each serves one texel per read
      if (PIX_PER_CLK == 1) begin : g_narrow
        for (genvar bank = 0; bank < 4; bank++) begin : g_bank
          logic [3:0] bank_lanes;

          for (genvar index = 0; index < 4; index++) begin : g_index
            localparam int X = bank % 2 + 2 * (index % 2);
            localparam int Y = bank / 2 + 2 * (index / 2);

            assign bank_lanes[index] = filter_texstore_rd_lane[lane][chan][4*Y+X];
          end

          a_one_lane_per_bank :
          assert property (@(posedge clk) disable iff (!rst_n) filter_texstore_rd_en |-> $onehot0(
              bank_lanes
          ));
        end
      end
    end

    // Slot 1 is not built with one pixel per clock
    if (PIXELS == 1) begin : g_one_pixel
      a_slot_one_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
        filter_rob_write_valid |-> filter_rob_write[lane].pixel[1] == '0);
    end
  end

endmodule

bind bat_filter bat_filter_chk #(
    .PIX_PER_CLK(PIX_PER_CLK)
) u_bat_filter_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .tag_filter_req_valid    (tag_filter_req_valid),
    .filter_tag_req_ready    (filter_tag_req_ready),
    .tag_filter_req          (tag_filter_req),
    .filter_texstore_rd_en   (filter_texstore_rd_en),
    .filter_texstore_rd_lane (filter_texstore_rd_lane),
    .filter_texstore_rd_slot (filter_texstore_rd_slot),
    .texstore_filter_rd_stall(texstore_filter_rd_stall),
    .filter_rob_write_valid  (filter_rob_write_valid),
    .filter_rob_write        (filter_rob_write)
);
