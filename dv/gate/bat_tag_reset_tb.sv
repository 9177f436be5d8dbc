// =============================================================================
// bat_tag_reset_tb.sv: bat_tag netlist leaves reset with known flags
// =============================================================================

`timescale 1ns / 1ps

module bat_tag_reset_tb #(
    parameter int CACHE_LINES = 8192,
    parameter int REQ_DEPTH   = 1024,
    parameter int PIX_PER_CLK = 2
);
  import bat_pkg::*;

  localparam int PAIR_LANES = pair_lanes(PIX_PER_CLK);

  logic clk;
  logic rst_n;
  bat_eye_buf_t regs_tag_buf = '0;
  bat_pair_t [PAIR_LANES-1:0] walk_tag_pair = '0;
  bat_fill_done_t axi_tag_fill_done = '0;
  logic tag_walk_ready;
  logic tag_axi_miss_valid;
  bat_miss_t tag_axi_miss;
  logic tag_filter_req_valid;
  bat_request_t [PAIR_LANES-1:0] tag_filter_req;
  logic tag_regs_step_stall;
  logic tag_regs_tag_stall;
  logic [4:0] flags;

  bat_tag u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_tag_buf           (regs_tag_buf),
      .regs_tag_buf_changed   (1'b0),
      .walk_tag_valid         (1'b0),
      .tag_walk_ready         (tag_walk_ready),
      .walk_tag_pair          (walk_tag_pair),
      .tag_axi_miss_valid     (tag_axi_miss_valid),
      .axi_tag_miss_ready     (1'b0),
      .tag_axi_miss           (tag_axi_miss),
      .axi_tag_fill_done_valid(1'b0),
      .axi_tag_fill_done      (axi_tag_fill_done),
      .tag_filter_req_valid   (tag_filter_req_valid),
      .filter_tag_req_ready   (1'b0),
      .tag_filter_req         (tag_filter_req),
      .tag_regs_step_stall    (tag_regs_step_stall),
      .tag_regs_tag_stall     (tag_regs_tag_stall)
  );

  // Control outputs
  assign flags = {
    tag_walk_ready,
    tag_axi_miss_valid,
    tag_filter_req_valid,
    tag_regs_step_stall,
    tag_regs_tag_stall
  };

  bat_gate_reset_check #(
      .WIDTH(5),
      .UNIT ("bat_tag")
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flags(flags)
  );

endmodule
