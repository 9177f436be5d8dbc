// =============================================================================
// bat_walk_tb.sv: harness top for the walker and mesh unit test
// =============================================================================

`ifndef BAT_WALK_PIX_PER_CLK
`define BAT_WALK_PIX_PER_CLK 2
`endif

module bat_walk_tb
  import bat_pkg::*;
#(
    parameter  int MAX_WIDTH   = 2880,
    parameter  int PIX_PER_CLK = `BAT_WALK_PIX_PER_CLK,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK)
) (
    input logic clk,
    input logic rst_n,

    // Frame values
    input logic                  cfg_enable,
    input logic [    XPOS_W-1:0] cfg_active_width,
    input logic [    LINE_W-1:0] cfg_active_height,
    input logic [           7:0] cfg_slice_lines,
    input logic [          19:0] cfg_fade_gain,
    input logic [AXI_ADDR_W-1:0] cfg_mesh_base,
    input logic [          23:0] cfg_mesh_stride,
    input logic [           1:0] cfg_mesh_cell,
    input logic                  cfg_mesh_valid,
    input logic                  cfg_buf_valid,
    input logic [   TEXEL_W-1:0] cfg_buf_width,
    input logic [   TEXEL_W-1:0] cfg_buf_height,

    // Sequencer
    input logic seq_frame_start,
    input logic seq_early_vsync,

    // Reorder buffer
    output logic              rob_band_start,
    output logic [BAND_W-1:0] rob_band,
    input  logic              rob_buf_free,
    input  logic              rob_abandon,
    input  logic [BAND_W-1:0] rob_abandon_band,
    input  logic              rob_abandon_keep,

    // Homography buffers, entry (row, column) at bits 32 (3 row + column)
    input  logic [        1:0]               hbuf_valid,
    input  logic [        1:0][ SLICE_W-1:0] hbuf_slice,
    input  logic [        1:0][9*HMAT_W-1:0] hbuf_matrix,
    output logic [SLICE_W-1:0]               slice_used,
    output logic                             slice_used_valid,

    // Corner transform
    output logic                vx_req_valid,
    input  logic                vx_req_ready,
    output logic                vx_req_hsel,
    output logic [         1:0] vx_req_channel,
    output logic                vx_req_dir_valid,
    output logic [  IDIR_W-1:0] vx_req_dir_x,
    output logic [  IDIR_W-1:0] vx_req_dir_y,
    input  logic                vx_res_valid,
    input  logic                vx_res_point_valid,
    input  logic [CORNER_W-1:0] vx_res_u,
    input  logic [CORNER_W-1:0] vx_res_v,

    // Mesh fetch
    output logic                   mesh_req_valid,
    input  logic                   mesh_req_ready,
    output logic [ AXI_ADDR_W-1:0] mesh_req_addr,
    output logic [  AXI_LEN_W-1:0] mesh_req_len,
    output logic [            1:0] mesh_req_slot,
    output logic [MESH_BEAT_W-1:0] mesh_req_first_beat,
    input  logic                   mesh_beat_valid,
    input  logic [            1:0] mesh_beat_slot,
    input  logic [MESH_BEAT_W-1:0] mesh_beat_index,
    input  logic                   mesh_beat_error,
    input  logic [ AXI_DATA_W-1:0] mesh_beat_data,

    // Pixel groups as lanes, unbuilt lanes read zero, channel c of slot s
    // at bits 58 (3 s + c) of the lane's field
    output logic [               2:0]                               pix_per_clk,
    output logic                                                    pair_valid,
    input  logic                                                    pair_ready,
    output logic [MAX_PAIR_LANES-1:0]                               pair_frame_start,
    output logic [MAX_PAIR_LANES-1:0]                               pair_last_of_band,
    output logic [MAX_PAIR_LANES-1:0]                               pair_empty,
    output logic [MAX_PAIR_LANES-1:0][                         1:0] pair_pix_valid,
    output logic [MAX_PAIR_LANES-1:0][                  BAND_W-1:0] pair_band,
    output logic [MAX_PAIR_LANES-1:0][                         1:0] pair_line,
    output logic [MAX_PAIR_LANES-1:0][                 XPAIR_W-1:0] pair_xpair,
    output logic [MAX_PAIR_LANES-1:0][2*$bits(bat_pix_coord_t)-1:0] pair_pix,

    // Filter writes of the groups, lane 0 fields
    input logic filter_write_valid,
    input logic filter_write_last,
    input logic filter_write_epoch,

    // Events
    output logic walk_idle,
    output logic frame_run,
    output logic pair_epoch
);

  bat_frame_cfg_t frame_cfg;
  bat_mesh_cfg_t mesh_cfg;
  bat_eye_buf_t eye_buf;
  bat_hbuf_t [1:0] hbuf;
  bat_corner_req_t corner_req;
  bat_corner_t corner;
  bat_mesh_req_t mesh_req;
  bat_mesh_beat_t mesh_beat;
  bat_pair_t [PAIR_LANES-1:0] pair;

  // ===========================================================================
  // Port packing
  // ===========================================================================
  always_comb begin
    frame_cfg               = '0;
    frame_cfg.enable        = cfg_enable;
    frame_cfg.active_width  = cfg_active_width;
    frame_cfg.active_height = cfg_active_height;
    frame_cfg.slice_lines   = cfg_slice_lines;
    frame_cfg.fade_gain[0]  = cfg_fade_gain;
    frame_cfg.fade_gain[1]  = ~cfg_fade_gain;
    mesh_cfg.base           = cfg_mesh_base;
    mesh_cfg.stride         = cfg_mesh_stride;
    mesh_cfg.cell_log2_sel  = cfg_mesh_cell;
    eye_buf                 = '0;
    eye_buf.valid           = cfg_buf_valid;
    eye_buf.width           = cfg_buf_width;
    eye_buf.height          = cfg_buf_height;
    for (int index = 0; index < 2; index++) begin
      hbuf[index].valid = hbuf_valid[index];
      hbuf[index].slice = hbuf_slice[index];
      for (int row = 0; row < 3; row++) begin
        for (int col = 0; col < 3; col++) begin
          hbuf[index].hmat.m[row][col] = hbuf_matrix[index][(3*row+col)*HMAT_W+:HMAT_W];
        end
      end
    end
    corner.valid_point  = vx_res_point_valid;
    corner.u            = vx_res_u;
    corner.v            = vx_res_v;
    mesh_beat.ring_slot = mesh_beat_slot;
    mesh_beat.beat      = mesh_beat_index;
    mesh_beat.error     = mesh_beat_error;
    mesh_beat.data      = mesh_beat_data;
  end

  assign vx_req_hsel         = corner_req.hsel;
  assign vx_req_channel      = corner_req.channel;
  assign vx_req_dir_valid    = corner_req.dir_valid;
  assign vx_req_dir_x        = corner_req.dir_x;
  assign vx_req_dir_y        = corner_req.dir_y;
  assign mesh_req_addr       = mesh_req.addr;
  assign mesh_req_len        = mesh_req.len;
  assign mesh_req_slot       = mesh_req.ring_slot;
  assign mesh_req_first_beat = mesh_req.first_beat;
  assign pix_per_clk         = 3'(PIX_PER_CLK);

  always_comb begin
    pair_frame_start  = '0;
    pair_last_of_band = '0;
    pair_empty        = '0;
    pair_pix_valid    = '0;
    pair_band         = '0;
    pair_line         = '0;
    pair_xpair        = '0;
    pair_pix          = '0;
    for (int lane = 0; lane < PAIR_LANES; lane++) begin
      pair_frame_start[lane]  = pair[lane].frame_start;
      pair_last_of_band[lane] = pair[lane].last_of_band;
      pair_empty[lane]        = pair[lane].empty;
      pair_pix_valid[lane]    = pair[lane].pix_valid;
      pair_band[lane]         = pair[lane].band;
      pair_line[lane]         = pair[lane].line;
      pair_xpair[lane]        = pair[lane].xpair;
      pair_pix[lane]          = pair[lane].pix;
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================
  logic                                          walk_mesh_frame_start;
  logic                                          walk_mesh_frame_run;
  logic [MESH_ROW_W-1:0]                         walk_mesh_base_row;
  logic [MESH_ROW_W-1:0]                         mesh_walk_ready_rows;
  logic                                          walk_mesh_rd_en;
  logic [MESH_ROW_W-1:0]                         walk_mesh_rd_row;
  logic [MESH_COL_W-1:0]                         walk_mesh_rd_col;
  logic [           1:0][1:0][MESH_VERTEX_W-1:0] mesh_walk_rd_vertex;
  logic [           1:0][1:0]                    mesh_walk_rd_vertex_valid;

  assign frame_run  = walk_mesh_frame_run;
  assign pair_epoch = pair[0].epoch;

  bat_mesh #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_mesh (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .frame_cfg                (frame_cfg),
      .mesh_cfg                 (mesh_cfg),
      .walk_mesh_frame_start    (walk_mesh_frame_start),
      .walk_mesh_frame_run      (walk_mesh_frame_run),
      .walk_mesh_base_row       (walk_mesh_base_row),
      .mesh_walk_ready_rows     (mesh_walk_ready_rows),
      .walk_mesh_rd_en          (walk_mesh_rd_en),
      .walk_mesh_rd_row         (walk_mesh_rd_row),
      .walk_mesh_rd_col         (walk_mesh_rd_col),
      .mesh_walk_rd_vertex      (mesh_walk_rd_vertex),
      .mesh_walk_rd_vertex_valid(mesh_walk_rd_vertex_valid),
      .mesh_axi_req_valid       (mesh_req_valid),
      .axi_mesh_req_ready       (mesh_req_ready),
      .mesh_axi_req             (mesh_req),
      .axi_mesh_beat_valid      (mesh_beat_valid),
      .axi_mesh_beat            (mesh_beat)
  );

  bat_walk #(
      .EYE        (0),
      .MAX_WIDTH  (MAX_WIDTH),
      .PIX_PER_CLK(PIX_PER_CLK)
  ) u_walk (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_walk_frame_cfg         (frame_cfg),
      .regs_walk_mesh_cfg          (mesh_cfg),
      .regs_walk_mesh_valid        (cfg_mesh_valid),
      .regs_walk_eye_buf           (eye_buf),
      .seq_walk_frame_start        (seq_frame_start),
      .seq_walk_early_vsync        (seq_early_vsync),
      .walk_rob_band_start         (rob_band_start),
      .walk_rob_band               (rob_band),
      .rob_walk_buf_free           (rob_buf_free),
      .rob_walk_abandon            (rob_abandon),
      .rob_walk_abandon_band       (rob_abandon_band),
      .rob_walk_abandon_keep       (rob_abandon_keep),
      .homography_walk_hbuf        (hbuf),
      .walk_homography_slice       (slice_used),
      .walk_homography_slice_valid (slice_used_valid),
      .walk_mesh_frame_start       (walk_mesh_frame_start),
      .walk_mesh_frame_run         (walk_mesh_frame_run),
      .walk_mesh_base_row          (walk_mesh_base_row),
      .mesh_walk_ready_rows        (mesh_walk_ready_rows),
      .walk_mesh_rd_en             (walk_mesh_rd_en),
      .walk_mesh_rd_row            (walk_mesh_rd_row),
      .walk_mesh_rd_col            (walk_mesh_rd_col),
      .mesh_walk_rd_vertex         (mesh_walk_rd_vertex),
      .mesh_walk_rd_vertex_valid   (mesh_walk_rd_vertex_valid),
      .walk_vxform_corner_req_valid(vx_req_valid),
      .vxform_walk_corner_req_ready(vx_req_ready),
      .walk_vxform_corner_req      (corner_req),
      .vxform_walk_corner_valid    (vx_res_valid),
      .vxform_walk_corner          (corner),
      .walk_tag_valid              (pair_valid),
      .tag_walk_ready              (pair_ready),
      .walk_tag_pair               (pair),
      .filter_walk_write_valid     (filter_write_valid),
      .filter_walk_write_last      (filter_write_last),
      .filter_walk_write_epoch     (filter_write_epoch),
      .walk_regs_idle              (walk_idle)
  );

endmodule
