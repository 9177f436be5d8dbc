// =============================================================================
// bat_axi_rd_reset_tb.sv: bat_axi_rd netlist leaves reset with known flags
// =============================================================================

`timescale 1ns / 1ps

module bat_axi_rd_reset_tb #(
    parameter int OUTSTANDING = 512
);
  import bat_pkg::*;

  localparam int FLAGS_W = 3 + 9 * NUM_EYES;

  logic clk;
  logic rst_n;
  bat_eye_buf_t [NUM_EYES-1:0] regs_axi_eye_buf = '0;
  bat_frame_cfg_t regs_axi_frame_cfg = '0;
  bat_miss_t [NUM_EYES-1:0] tag_axi_miss = '0;
  bat_mesh_req_t [NUM_EYES-1:0] mesh_axi_req = '0;
  logic axi_arvalid;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_arlock;
  logic [3:0] axi_arqos;
  logic axi_rready;
  logic [NUM_EYES-1:0] tag_axi_miss_ready;
  logic [NUM_EYES-1:0] mesh_axi_req_ready;
  logic [NUM_EYES-1:0] axi_texstore_fill_valid;
  bat_fill_t [NUM_EYES-1:0] axi_texstore_fill;
  logic [NUM_EYES-1:0] axi_tag_fill_done_valid;
  bat_fill_done_t [NUM_EYES-1:0] axi_tag_fill_done;
  logic [NUM_EYES-1:0] axi_mesh_beat_valid;
  bat_mesh_beat_t [NUM_EYES-1:0] axi_mesh_beat;
  logic [NUM_EYES-1:0] axi_regs_texel_beat;
  logic [NUM_EYES-1:0] axi_regs_mesh_beat;
  logic [NUM_EYES-1:0] axi_regs_fill_error;
  logic [NUM_EYES-1:0] axi_regs_mesh_error;
  logic axi_regs_fill_error_valid;
  logic [AXI_ADDR_W-1:0] axi_regs_fill_error_addr;
  logic [FLAGS_W-1:0] flags;

  bat_axi_rd u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .axi_arvalid              (axi_arvalid),
      .axi_arready              (1'b0),
      .axi_arid                 (axi_arid),
      .axi_araddr               (axi_araddr),
      .axi_arlen                (axi_arlen),
      .axi_arsize               (axi_arsize),
      .axi_arburst              (axi_arburst),
      .axi_arcache              (axi_arcache),
      .axi_arprot               (axi_arprot),
      .axi_arlock               (axi_arlock),
      .axi_arqos                (axi_arqos),
      .axi_rvalid               (1'b0),
      .axi_rready               (axi_rready),
      .axi_rid                  ('0),
      .axi_rdata                ('0),
      .axi_rresp                ('0),
      .axi_rlast                (1'b0),
      .regs_axi_eye_buf         (regs_axi_eye_buf),
      .regs_axi_frame_cfg       (regs_axi_frame_cfg),
      .tag_axi_miss_valid       ('0),
      .tag_axi_miss_ready       (tag_axi_miss_ready),
      .tag_axi_miss             (tag_axi_miss),
      .mesh_axi_req_valid       ('0),
      .mesh_axi_req_ready       (mesh_axi_req_ready),
      .mesh_axi_req             (mesh_axi_req),
      .axi_texstore_fill_valid  (axi_texstore_fill_valid),
      .axi_texstore_fill        (axi_texstore_fill),
      .axi_tag_fill_done_valid  (axi_tag_fill_done_valid),
      .axi_tag_fill_done        (axi_tag_fill_done),
      .axi_mesh_beat_valid      (axi_mesh_beat_valid),
      .axi_mesh_beat            (axi_mesh_beat),
      .axi_regs_texel_beat      (axi_regs_texel_beat),
      .axi_regs_mesh_beat       (axi_regs_mesh_beat),
      .axi_regs_fill_error      (axi_regs_fill_error),
      .axi_regs_mesh_error      (axi_regs_mesh_error),
      .axi_regs_fill_error_valid(axi_regs_fill_error_valid),
      .axi_regs_fill_error_addr (axi_regs_fill_error_addr)
  );

  // Control outputs
  assign flags = {
    axi_arvalid,
    axi_rready,
    tag_axi_miss_ready,
    mesh_axi_req_ready,
    axi_texstore_fill_valid,
    axi_tag_fill_done_valid,
    axi_mesh_beat_valid,
    axi_regs_texel_beat,
    axi_regs_mesh_beat,
    axi_regs_fill_error,
    axi_regs_mesh_error,
    axi_regs_fill_error_valid
  };

  bat_gate_reset_check #(
      .WIDTH(FLAGS_W),
      .UNIT ("bat_axi_rd")
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flags(flags)
  );

endmodule
