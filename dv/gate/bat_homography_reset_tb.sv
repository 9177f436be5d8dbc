// =============================================================================
// bat_homography_reset_tb.sv: bat_homography netlist leaves reset with known flags
// =============================================================================

`timescale 1ns / 1ps

module bat_homography_reset_tb;
  import bat_pkg::*;

  logic                               clk;
  logic                               rst_n;
  bat_pose_t                          latched_pose = '0;
  bat_pose_t                          render_pose = '0;
  bat_slice_cfg_t                     slice_cfg = '0;
  logic                               homography_seq_busy;
  bat_hbuf_t      [NUM_EYES-1:0][1:0] homography_units_hbuf;
  logic           [         4:0]      flags;

  bat_homography u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .seq_homography_start        (1'b0),
      .seq_homography_slice        ('0),
      .seq_homography_frame_start  (1'b0),
      .homography_seq_busy         (homography_seq_busy),
      .regs_homography_latched_pose(latched_pose),
      .regs_homography_render_pose (render_pose),
      .regs_homography_slice_cfg   (slice_cfg),
      .walk_homography_slice       ('0),
      .walk_homography_slice_valid ('0),
      .homography_units_hbuf       (homography_units_hbuf)
  );

  // Control outputs
  assign flags = {
    homography_seq_busy,
    homography_units_hbuf[1][1].valid,
    homography_units_hbuf[1][0].valid,
    homography_units_hbuf[0][1].valid,
    homography_units_hbuf[0][0].valid
  };

  bat_gate_reset_check #(
      .WIDTH(5),
      .UNIT ("bat_homography")
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flags(flags)
  );

endmodule
