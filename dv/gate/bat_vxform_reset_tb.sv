// =============================================================================
// bat_vxform_reset_tb.sv: bat_vxform netlist leaves reset with known flags
// =============================================================================

`timescale 1ns / 1ps

module bat_vxform_reset_tb;
  import bat_pkg::*;

  logic                                  clk;
  logic                                  rst_n;
  bat_hbuf_t       [  NUM_EYES-1:0][1:0] hbuf = '0;
  bat_corner_req_t [  NUM_EYES-1:0]      corner_req = '0;
  logic            [  NUM_EYES-1:0]      vxform_walk_corner_req_ready;
  logic            [  NUM_EYES-1:0]      vxform_walk_corner_valid;
  bat_corner_t     [  NUM_EYES-1:0]      vxform_walk_corner;
  logic            [2*NUM_EYES-1:0]      flags;

  bat_vxform u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .homography_vxform_hbuf      (hbuf),
      .walk_vxform_corner_req_valid('0),
      .vxform_walk_corner_req_ready(vxform_walk_corner_req_ready),
      .walk_vxform_corner_req      (corner_req),
      .vxform_walk_corner_valid    (vxform_walk_corner_valid),
      .vxform_walk_corner          (vxform_walk_corner)
  );

  // Control outputs
  assign flags = {vxform_walk_corner_req_ready, vxform_walk_corner_valid};

  bat_gate_reset_check #(
      .WIDTH(2 * NUM_EYES),
      .UNIT ("bat_vxform")
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flags(flags)
  );

endmodule
