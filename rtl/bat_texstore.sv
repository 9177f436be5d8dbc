// =============================================================================
// bat_texstore.sv: per-eye texel store, three channel slices
// =============================================================================

module bat_texstore
  import bat_pkg::*;
#(
    parameter int CACHE_LINES = 4096
) (
    input logic clk,

    // Slot bits above the cache size are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                         axi_texstore_fill_valid,
    input bat_fill_t                                                    axi_texstore_fill,
    input logic                                                         filter_texstore_rd_en,
    input logic      [NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][SLOT_W-1:0] filter_texstore_rd_slot,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read data, one cycle after the read enable
    output logic [NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][LIN_W-1:0] texstore_filter_rd_data
);

  localparam int ADDR_W = $clog2(CACHE_LINES);
  localparam int CHANNEL_RED = 0;
  localparam int CHANNEL_GREEN = 1;

  if (CACHE_LINES != (1 << ADDR_W) || ADDR_W > SLOT_W) begin : g_bad_lines
    $fatal(1, "bat_texstore: CACHE_LINES must be a power of two within the slot width");
  end

  function automatic logic [LIN_W-1:0] channel_of(bat_lin_rgb_t texel, int channel);
    if (channel == CHANNEL_RED) begin
      return texel.red;
    end else if (channel == CHANNEL_GREEN) begin
      return texel.green;
    end else begin
      return texel.blue;
    end
  endfunction

  // ===========================================================================
  // Channel slices
  // ===========================================================================
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
    for (genvar bank = 0; bank < TEXSTORE_BANKS; bank++) begin : g_bank
      logic bank_wr_en;

      assign bank_wr_en = axi_texstore_fill_valid && axi_texstore_fill.texel_mask[bank];

      bat_ram_1r1w #(
          .DEPTH (CACHE_LINES),
          .WIDTH (LIN_W),
          .MASK_W(1)
      ) u_bank (
          .clk    (clk),
          .wr_en  (bank_wr_en),
          .wr_addr(axi_texstore_fill.slot[ADDR_W-1:0]),
          .wr_mask(1'b1),
          .wr_data(channel_of(axi_texstore_fill.texel[bank], channel)),
          .rd_en  (filter_texstore_rd_en),
          .rd_addr(filter_texstore_rd_slot[channel][bank][ADDR_W-1:0]),
          .rd_data(texstore_filter_rd_data[channel][bank])
      );
    end
  end

endmodule
