// =============================================================================
// bat_mesh_reset_tb.sv: bat_mesh netlist leaves reset with known flags
// =============================================================================

`timescale 1ns / 1ps

module bat_mesh_reset_tb;
  import bat_pkg::*;

  logic                                                    clk;
  logic                                                    rst_n;
  bat_frame_cfg_t                                          frame_cfg = '0;
  bat_mesh_cfg_t                                           mesh_cfg = '0;
  bat_mesh_beat_t                                          axi_mesh_beat = '0;
  logic           [MESH_ROW_W-1:0]                         mesh_walk_ready_rows;
  logic           [           1:0][1:0][MESH_VERTEX_W-1:0] mesh_walk_rd_vertex;
  logic           [           1:0][1:0]                    mesh_walk_rd_vertex_valid;
  logic                                                    mesh_axi_req_valid;
  bat_mesh_req_t                                           mesh_axi_req;
  logic           [MESH_ROW_W+4:0]                         flags;

  bat_mesh u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .frame_cfg                (frame_cfg),
      .mesh_cfg                 (mesh_cfg),
      .walk_mesh_frame_start    (1'b0),
      .walk_mesh_frame_run      (1'b0),
      .walk_mesh_base_row       ('0),
      .mesh_walk_ready_rows     (mesh_walk_ready_rows),
      .walk_mesh_rd_en          (1'b0),
      .walk_mesh_rd_row         ('0),
      .walk_mesh_rd_col         ('0),
      .mesh_walk_rd_vertex      (mesh_walk_rd_vertex),
      .mesh_walk_rd_vertex_valid(mesh_walk_rd_vertex_valid),
      .mesh_axi_req_valid       (mesh_axi_req_valid),
      .axi_mesh_req_ready       (1'b1),
      .mesh_axi_req             (mesh_axi_req),
      .axi_mesh_beat_valid      (1'b0),
      .axi_mesh_beat            (axi_mesh_beat)
  );

  // Control outputs
  assign flags = {mesh_walk_ready_rows, mesh_walk_rd_vertex_valid, mesh_axi_req_valid};

  bat_gate_reset_check #(
      .WIDTH(MESH_ROW_W + 5),
      .UNIT ("bat_mesh")
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flags(flags)
  );

endmodule
