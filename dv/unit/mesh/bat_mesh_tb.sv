// =============================================================================
// bat_mesh_tb.sv: harness top for the mesh streamer unit test
// =============================================================================

module bat_mesh_tb
  import bat_pkg::*;
#(
    parameter int MAX_WIDTH = 2880
) (
    input logic clk,
    input logic rst_n,

    // Frame values
    input logic [    XPOS_W-1:0] cfg_active_width,
    input logic [    LINE_W-1:0] cfg_active_height,
    input logic [AXI_ADDR_W-1:0] cfg_mesh_base,
    input logic [          23:0] cfg_mesh_stride,
    input logic [           1:0] cfg_mesh_cell,

    // Walker side
    input  logic                                          frame_start,
    input  logic                                          frame_run,
    input  logic [MESH_ROW_W-1:0]                         base_row,
    output logic [MESH_ROW_W-1:0]                         ready_rows,
    input  logic                                          rd_en,
    input  logic [MESH_ROW_W-1:0]                         rd_row,
    input  logic [MESH_COL_W-1:0]                         rd_col,
    output logic [           1:0][1:0][MESH_VERTEX_W-1:0] rd_vertex,
    output logic [           1:0][1:0]                    rd_vertex_valid,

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
    input  logic [ AXI_DATA_W-1:0] mesh_beat_data
);

  bat_frame_cfg_t frame_cfg;
  bat_mesh_cfg_t  mesh_cfg;
  bat_mesh_req_t  mesh_req;
  bat_mesh_beat_t mesh_beat;

  always_comb begin
    frame_cfg               = '0;
    frame_cfg.active_width  = cfg_active_width;
    frame_cfg.active_height = cfg_active_height;
    mesh_cfg.base           = cfg_mesh_base;
    mesh_cfg.stride         = cfg_mesh_stride;
    mesh_cfg.cell_log2_sel  = cfg_mesh_cell;
    mesh_beat.ring_slot     = mesh_beat_slot;
    mesh_beat.beat          = mesh_beat_index;
    mesh_beat.error         = mesh_beat_error;
    mesh_beat.data          = mesh_beat_data;
  end

  assign mesh_req_addr       = mesh_req.addr;
  assign mesh_req_len        = mesh_req.len;
  assign mesh_req_slot       = mesh_req.ring_slot;
  assign mesh_req_first_beat = mesh_req.first_beat;

  bat_mesh #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_mesh (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .frame_cfg                (frame_cfg),
      .mesh_cfg                 (mesh_cfg),
      .walk_mesh_frame_start    (frame_start),
      .walk_mesh_frame_run      (frame_run),
      .walk_mesh_base_row       (base_row),
      .mesh_walk_ready_rows     (ready_rows),
      .walk_mesh_rd_en          (rd_en),
      .walk_mesh_rd_row         (rd_row),
      .walk_mesh_rd_col         (rd_col),
      .mesh_walk_rd_vertex      (rd_vertex),
      .mesh_walk_rd_vertex_valid(rd_vertex_valid),
      .mesh_axi_req_valid       (mesh_req_valid),
      .axi_mesh_req_ready       (mesh_req_ready),
      .mesh_axi_req             (mesh_req),
      .axi_mesh_beat_valid      (mesh_beat_valid),
      .axi_mesh_beat            (mesh_beat)
  );

endmodule
