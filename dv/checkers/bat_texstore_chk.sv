// =============================================================================
// bat_texstore_chk.sv: texel store read-after-fill checks
// =============================================================================

module bat_texstore_chk
  import bat_pkg::*;
#(
    parameter int CACHE_LINES = 4096
) (
    input logic                                                         clk,
    input logic                                                         axi_texstore_fill_valid,
    input bat_fill_t                                                    axi_texstore_fill,
    input logic                                                         filter_texstore_rd_en,
    input logic      [NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][SLOT_W-1:0] filter_texstore_rd_slot,
    input logic      [NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][ LIN_W-1:0] texstore_filter_rd_data
);

  localparam int LANES = NUM_CHANNELS * TEXSTORE_BANKS;

  // ===========================================================================
  // Start of checking
  // ===========================================================================
  // Nothing has a defined value before the first reset edge, so the checks
  // start at the second rising clock edge.
  logic [1:0] edges_q = 2'b00;
  logic checks_on;

  always @(posedge clk) edges_q <= {edges_q[0], 1'b1};

  assign checks_on = edges_q[1];

  // ===========================================================================
  // Slot range
  // ===========================================================================
  a_controls_known :
  assert property (@(posedge clk) disable iff (!checks_on) !$isunknown(
      {axi_texstore_fill_valid, filter_texstore_rd_en}
  ));

  a_fill_slot_range :
  assert property (@(posedge clk) disable iff (!checks_on)
    axi_texstore_fill_valid |-> 32'(axi_texstore_fill.slot) < CACHE_LINES);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_range
    a_read_slot_range :
    assert property (@(posedge clk) disable iff (!checks_on)
      filter_texstore_rd_en |->
        32'(filter_texstore_rd_slot[lane/TEXSTORE_BANKS][lane%TEXSTORE_BANKS]) < CACHE_LINES);
  end

  // ===========================================================================
  // Shadow store
  // ===========================================================================
  // A read returns the data before a fill of the same slot in the same cycle,
  // so expected values are taken before the shadow is written.
  logic [LIN_W-1:0] shadow[NUM_CHANNELS][TEXSTORE_BANKS][CACHE_LINES];
  logic written[NUM_CHANNELS][TEXSTORE_BANKS][CACHE_LINES];
  logic [LANES-1:0] expect_known_q;
  logic [LANES-1:0][LIN_W-1:0] expect_data_q;
  logic read_pending_q;
  logic [LANES-1:0] lane_match;

  initial begin
    foreach (written[channel, bank, slot]) written[channel][bank][slot] = 1'b0;
    read_pending_q = 1'b0;
  end

  function automatic logic [LIN_W-1:0] channel_of(bat_lin_rgb_t texel, int channel);
    return (channel == 0) ? texel.red : (channel == 1) ? texel.green : texel.blue;
  endfunction

  always @(posedge clk) begin
    read_pending_q = filter_texstore_rd_en;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      for (int bank = 0; bank < TEXSTORE_BANKS; bank++) begin
        automatic int slot = 32'(filter_texstore_rd_slot[channel][bank]) % CACHE_LINES;
        expect_known_q[channel*TEXSTORE_BANKS+bank] = filter_texstore_rd_en &&
            written[channel][bank][slot];
        expect_data_q[channel*TEXSTORE_BANKS+bank] = shadow[channel][bank][slot];
      end
    end
    if (axi_texstore_fill_valid) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int bank = 0; bank < TEXSTORE_BANKS; bank++) begin
          if (axi_texstore_fill.texel_mask[bank]) begin
            automatic int slot = 32'(axi_texstore_fill.slot) % CACHE_LINES;
            shadow[channel][bank][slot]  = channel_of(axi_texstore_fill.texel[bank], channel);
            written[channel][bank][slot] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_match
    assign lane_match[lane] = !expect_known_q[lane] ||
        texstore_filter_rd_data[lane/TEXSTORE_BANKS][lane%TEXSTORE_BANKS] == expect_data_q[lane];
  end

  a_read_returns_last_fill :
  assert property (@(posedge clk) disable iff (!checks_on) read_pending_q |-> &lane_match);

endmodule

bind bat_texstore bat_texstore_chk #(
    .CACHE_LINES(CACHE_LINES)
) u_bat_texstore_chk (
    .clk                    (clk),
    .axi_texstore_fill_valid(axi_texstore_fill_valid),
    .axi_texstore_fill      (axi_texstore_fill),
    .filter_texstore_rd_en  (filter_texstore_rd_en),
    .filter_texstore_rd_slot(filter_texstore_rd_slot),
    .texstore_filter_rd_data(texstore_filter_rd_data)
);
