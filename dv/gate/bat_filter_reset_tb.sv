// =============================================================================
// bat_filter_reset_tb.sv: bat_filter netlist leaves reset with known flags
// =============================================================================

`timescale 1ns / 1ps

module bat_filter_reset_tb #(
    parameter int PIX_PER_CLK = 2
);
  import bat_pkg::*;

  localparam int PAIR_LANES = pair_lanes(PIX_PER_CLK);
  localparam int READ_PORTS = PAIR_LANES * NUM_CHANNELS * TEXSTORE_BANKS;

  logic clk;
  logic rst_n;
  bat_frame_cfg_t frame_cfg = '0;
  bat_request_t [PAIR_LANES-1:0] tag_filter_req = '0;
  logic filter_tag_req_ready;
  logic filter_texstore_rd_en;
  logic [READ_PORTS-1:0] filter_texstore_rd_lane;
  logic [READ_PORTS*SLOT_W-1:0] filter_texstore_rd_slot;
  logic [READ_PORTS*LIN_W-1:0] texstore_filter_rd_data = '0;
  logic filter_rob_write_valid;
  bat_rob_write_t [PAIR_LANES-1:0] filter_rob_write;
  logic [2:0] flags;

  bat_filter u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_filter_frame_cfg   (frame_cfg),
      .tag_filter_req_valid    (1'b0),
      .filter_tag_req_ready    (filter_tag_req_ready),
      .tag_filter_req          (tag_filter_req),
      .filter_texstore_rd_en   (filter_texstore_rd_en),
      .filter_texstore_rd_lane (filter_texstore_rd_lane),
      .filter_texstore_rd_slot (filter_texstore_rd_slot),
      .texstore_filter_rd_stall(1'b0),
      .texstore_filter_rd_data (texstore_filter_rd_data),
      .filter_rob_write_valid  (filter_rob_write_valid),
      .filter_rob_write        (filter_rob_write)
  );

  // Control outputs
  assign flags = {filter_tag_req_ready, filter_texstore_rd_en, filter_rob_write_valid};

  bat_gate_reset_check #(
      .WIDTH(3),
      .UNIT ("bat_filter")
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flags(flags)
  );

endmodule
