// =============================================================================
// bat_walk_reset_tb.sv: bat_walk netlist leaves reset with known flags
// =============================================================================

`timescale 1ns / 1ps

module bat_walk_reset_tb #(
    parameter int MAX_WIDTH   = 2880,
    parameter int PIX_PER_CLK = 2
);
  import bat_pkg::*;

  localparam int PAIR_LANES = pair_lanes(PIX_PER_CLK);

  logic clk;
  logic rst_n;
  bat_frame_cfg_t frame_cfg = '0;
  bat_mesh_cfg_t mesh_cfg = '0;
  bat_eye_buf_t eye_buf = '0;
  bat_hbuf_t [1:0] homography_walk_hbuf = '0;
  bat_corner_t vxform_walk_corner = '0;
  logic walk_rob_band_start;
  logic [BAND_W-1:0] walk_rob_band;
  logic [SLICE_W-1:0] walk_homography_slice;
  logic walk_homography_slice_valid;
  logic walk_mesh_frame_start;
  logic walk_mesh_frame_run;
  logic [MESH_ROW_W-1:0] walk_mesh_base_row;
  logic walk_mesh_rd_en;
  logic [MESH_ROW_W-1:0] walk_mesh_rd_row;
  logic [MESH_COL_W-1:0] walk_mesh_rd_col;
  logic walk_vxform_corner_req_valid;
  bat_corner_req_t walk_vxform_corner_req;
  logic walk_tag_valid;
  bat_pair_t [PAIR_LANES-1:0] walk_tag_pair;
  logic walk_regs_idle;
  logic [7:0] flags;

  bat_walk u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_walk_frame_cfg         (frame_cfg),
      .regs_walk_mesh_cfg          (mesh_cfg),
      .regs_walk_mesh_valid        (1'b0),
      .regs_walk_eye_buf           (eye_buf),
      .seq_walk_frame_start        (1'b0),
      .seq_walk_early_vsync        (1'b0),
      .walk_rob_band_start         (walk_rob_band_start),
      .walk_rob_band               (walk_rob_band),
      .rob_walk_buf_free           (1'b0),
      .rob_walk_abandon            (1'b0),
      .rob_walk_abandon_band       ('0),
      .rob_walk_abandon_keep       (1'b0),
      .homography_walk_hbuf        (homography_walk_hbuf),
      .walk_homography_slice       (walk_homography_slice),
      .walk_homography_slice_valid (walk_homography_slice_valid),
      .walk_mesh_frame_start       (walk_mesh_frame_start),
      .walk_mesh_frame_run         (walk_mesh_frame_run),
      .walk_mesh_base_row          (walk_mesh_base_row),
      .mesh_walk_ready_rows        ('0),
      .walk_mesh_rd_en             (walk_mesh_rd_en),
      .walk_mesh_rd_row            (walk_mesh_rd_row),
      .walk_mesh_rd_col            (walk_mesh_rd_col),
      .mesh_walk_rd_vertex         ('0),
      .mesh_walk_rd_vertex_valid   ('0),
      .walk_vxform_corner_req_valid(walk_vxform_corner_req_valid),
      .vxform_walk_corner_req_ready(1'b0),
      .walk_vxform_corner_req      (walk_vxform_corner_req),
      .vxform_walk_corner_valid    (1'b0),
      .vxform_walk_corner          (vxform_walk_corner),
      .walk_tag_valid              (walk_tag_valid),
      .tag_walk_ready              (1'b0),
      .walk_tag_pair               (walk_tag_pair),
      .filter_walk_write_valid     (1'b0),
      .filter_walk_write_last      (1'b0),
      .filter_walk_write_epoch     (1'b0),
      .walk_regs_idle              (walk_regs_idle)
  );

  // Control outputs
  assign flags = {
    walk_rob_band_start,
    walk_homography_slice_valid,
    walk_mesh_frame_start,
    walk_mesh_frame_run,
    walk_mesh_rd_en,
    walk_vxform_corner_req_valid,
    walk_tag_valid,
    walk_regs_idle
  };

  bat_gate_reset_check #(
      .WIDTH(8),
      .UNIT ("bat_walk")
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flags(flags)
  );

endmodule
