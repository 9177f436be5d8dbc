// =============================================================================
// bat_texstore_reset_tb.sv: bat_texstore netlist leaves reset with known flags
// =============================================================================

`timescale 1ns / 1ps

module bat_texstore_reset_tb #(
    parameter int CACHE_LINES = 8192,
    parameter int PIX_PER_CLK = 2
);
  import bat_pkg::*;

  localparam int PAIR_LANES = pair_lanes(PIX_PER_CLK);
  localparam int READ_PORTS = PAIR_LANES * NUM_CHANNELS * TEXSTORE_BANKS;

  logic clk;
  logic rst_n;
  bat_fill_t axi_texstore_fill = '0;
  bat_fill_done_t axi_texstore_fill_done = '0;
  logic texstore_tag_fill_done_valid;
  bat_fill_done_t texstore_tag_fill_done;
  logic texstore_filter_rd_stall;
  logic [READ_PORTS*LIN_W-1:0] texstore_filter_rd_data;
  logic [1:0] flags;

  bat_texstore u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .axi_texstore_fill_valid     (1'b0),
      .axi_texstore_fill           (axi_texstore_fill),
      .axi_texstore_fill_done_valid(1'b0),
      .axi_texstore_fill_done      (axi_texstore_fill_done),
      .texstore_tag_fill_done_valid(texstore_tag_fill_done_valid),
      .texstore_tag_fill_done      (texstore_tag_fill_done),
      .filter_texstore_rd_en       (1'b0),
      .filter_texstore_rd_lane     ('0),
      .filter_texstore_rd_slot     ('0),
      .texstore_filter_rd_stall    (texstore_filter_rd_stall),
      .texstore_filter_rd_data     (texstore_filter_rd_data)
  );

  // Control outputs
  assign flags = {texstore_tag_fill_done_valid, texstore_filter_rd_stall};

  bat_gate_reset_check #(
      .WIDTH(2),
      .UNIT ("bat_texstore")
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flags(flags)
  );

endmodule
