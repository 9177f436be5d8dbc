// =============================================================================
// bat_axi_rd_tb.sv: AXI read master unit test top
// =============================================================================

module bat_axi_rd_tb
  import bat_pkg::*;
#(
    localparam int FILL_DATA_W = TILE_TEXELS * NUM_CHANNELS * LIN_W
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] dut_select,

    output logic                  axi_arvalid,
    input  logic                  axi_arready,
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [ AXI_LEN_W-1:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic [           3:0] axi_arcache,
    output logic [           2:0] axi_arprot,
    output logic                  axi_arlock,
    output logic [           3:0] axi_arqos,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,

    input logic [NUM_EYES-1:0][        1:0] eye_format,
    input logic [NUM_EYES-1:0][PIXEL_W-1:0] eye_border,

    input  logic [NUM_EYES-1:0]                 miss_valid,
    output logic [NUM_EYES-1:0]                 miss_ready,
    input  logic [NUM_EYES-1:0][AXI_ADDR_W-1:0] miss_addr,
    input  logic [NUM_EYES-1:0]                 miss_two_beats,
    input  logic [NUM_EYES-1:0][    SLOT_W-1:0] miss_slot,
    input  logic [NUM_EYES-1:0][    MISS_W-1:0] miss_seq,

    input  logic [NUM_EYES-1:0]                  mesh_valid,
    output logic [NUM_EYES-1:0]                  mesh_ready,
    input  logic [NUM_EYES-1:0][ AXI_ADDR_W-1:0] mesh_addr,
    input  logic [NUM_EYES-1:0][  AXI_LEN_W-1:0] mesh_len,
    input  logic [NUM_EYES-1:0][            1:0] mesh_ring_slot,
    input  logic [NUM_EYES-1:0][MESH_BEAT_W-1:0] mesh_first_beat,

    output logic [NUM_EYES-1:0]                  fill_valid,
    output logic [NUM_EYES-1:0][     SLOT_W-1:0] fill_slot,
    output logic [NUM_EYES-1:0][TILE_TEXELS-1:0] fill_mask,
    output logic [NUM_EYES-1:0][FILL_DATA_W-1:0] fill_data,
    output logic [NUM_EYES-1:0]                  done_valid,
    output logic [NUM_EYES-1:0][     SLOT_W-1:0] done_slot,
    output logic [NUM_EYES-1:0][     MISS_W-1:0] done_seq,
    output logic [NUM_EYES-1:0]                  done_error,
    output logic [NUM_EYES-1:0]                  beat_valid,
    output logic [NUM_EYES-1:0][            1:0] beat_ring_slot,
    output logic [NUM_EYES-1:0][MESH_BEAT_W-1:0] beat_index,
    output logic [NUM_EYES-1:0]                  beat_error,
    output logic [NUM_EYES-1:0][ AXI_DATA_W-1:0] beat_data,

    output logic [  NUM_EYES-1:0] event_texel_beat,
    output logic [  NUM_EYES-1:0] event_mesh_beat,
    output logic [  NUM_EYES-1:0] event_fill_error,
    output logic [  NUM_EYES-1:0] event_mesh_error,
    output logic                  error_valid,
    output logic [AXI_ADDR_W-1:0] error_addr
);

  localparam int VARIANTS = 3;
  localparam int OUTSTANDING_OF[VARIANTS] = '{512, 256, 64};

  // ===========================================================================
  // Request and configuration packing
  // ===========================================================================
  bat_eye_buf_t [NUM_EYES-1:0] eye_buf;
  bat_frame_cfg_t frame_cfg;
  bat_miss_t [NUM_EYES-1:0] miss;
  bat_mesh_req_t [NUM_EYES-1:0] mesh_req;

  always_comb begin
    frame_cfg = '0;
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      eye_buf[eye] = '0;
      eye_buf[eye].format = bat_format_e'(eye_format[eye]);
      frame_cfg.border_color[eye] = eye_border[eye];
      miss[eye].addr = miss_addr[eye];
      miss[eye].two_beats = miss_two_beats[eye];
      miss[eye].slot = miss_slot[eye];
      miss[eye].miss_seq = miss_seq[eye];
      mesh_req[eye].addr = mesh_addr[eye];
      mesh_req[eye].len = mesh_len[eye];
      mesh_req[eye].ring_slot = mesh_ring_slot[eye];
      mesh_req[eye].first_beat = mesh_first_beat[eye];
    end
  end

  // ===========================================================================
  // One design per tracker size, the idle ones held in reset
  // ===========================================================================
  logic                            arvalid_v         [VARIANTS];
  logic           [  AXI_ID_W-1:0] arid_v            [VARIANTS];
  logic           [AXI_ADDR_W-1:0] araddr_v          [VARIANTS];
  logic           [ AXI_LEN_W-1:0] arlen_v           [VARIANTS];
  logic           [           2:0] arsize_v          [VARIANTS];
  logic           [           1:0] arburst_v         [VARIANTS];
  logic           [           3:0] arcache_v         [VARIANTS];
  logic           [           2:0] arprot_v          [VARIANTS];
  logic                            arlock_v          [VARIANTS];
  logic           [           3:0] arqos_v           [VARIANTS];
  logic                            rready_v          [VARIANTS];
  logic           [  NUM_EYES-1:0] miss_ready_v      [VARIANTS];
  logic           [  NUM_EYES-1:0] mesh_ready_v      [VARIANTS];
  logic           [  NUM_EYES-1:0] fill_valid_v      [VARIANTS];
  bat_fill_t      [  NUM_EYES-1:0] fill_v            [VARIANTS];
  logic           [  NUM_EYES-1:0] done_valid_v      [VARIANTS];
  bat_fill_done_t [  NUM_EYES-1:0] done_v            [VARIANTS];
  logic           [  NUM_EYES-1:0] beat_valid_v      [VARIANTS];
  bat_mesh_beat_t [  NUM_EYES-1:0] beat_v            [VARIANTS];
  logic           [  NUM_EYES-1:0] event_texel_beat_v[VARIANTS];
  logic           [  NUM_EYES-1:0] event_mesh_beat_v [VARIANTS];
  logic           [  NUM_EYES-1:0] event_fill_error_v[VARIANTS];
  logic           [  NUM_EYES-1:0] event_mesh_error_v[VARIANTS];
  logic                            error_valid_v     [VARIANTS];
  logic           [AXI_ADDR_W-1:0] error_addr_v      [VARIANTS];

  for (genvar variant = 0; variant < VARIANTS; variant++) begin : g_variant
    logic variant_rst_n;

    assign variant_rst_n = rst_n && (dut_select == 2'(variant));

    bat_axi_rd #(
        .OUTSTANDING(OUTSTANDING_OF[variant])
    ) u_dut (
        .clk                      (clk),
        .rst_n                    (variant_rst_n),
        .axi_arvalid              (arvalid_v[variant]),
        .axi_arready              (axi_arready),
        .axi_arid                 (arid_v[variant]),
        .axi_araddr               (araddr_v[variant]),
        .axi_arlen                (arlen_v[variant]),
        .axi_arsize               (arsize_v[variant]),
        .axi_arburst              (arburst_v[variant]),
        .axi_arcache              (arcache_v[variant]),
        .axi_arprot               (arprot_v[variant]),
        .axi_arlock               (arlock_v[variant]),
        .axi_arqos                (arqos_v[variant]),
        .axi_rvalid               (axi_rvalid),
        .axi_rready               (rready_v[variant]),
        .axi_rid                  (axi_rid),
        .axi_rdata                (axi_rdata),
        .axi_rresp                (axi_rresp),
        .axi_rlast                (axi_rlast),
        .regs_axi_eye_buf         (eye_buf),
        .regs_axi_frame_cfg       (frame_cfg),
        .tag_axi_miss_valid       (miss_valid),
        .tag_axi_miss_ready       (miss_ready_v[variant]),
        .tag_axi_miss             (miss),
        .mesh_axi_req_valid       (mesh_valid),
        .mesh_axi_req_ready       (mesh_ready_v[variant]),
        .mesh_axi_req             (mesh_req),
        .axi_texstore_fill_valid  (fill_valid_v[variant]),
        .axi_texstore_fill        (fill_v[variant]),
        .axi_tag_fill_done_valid  (done_valid_v[variant]),
        .axi_tag_fill_done        (done_v[variant]),
        .axi_mesh_beat_valid      (beat_valid_v[variant]),
        .axi_mesh_beat            (beat_v[variant]),
        .axi_regs_texel_beat      (event_texel_beat_v[variant]),
        .axi_regs_mesh_beat       (event_mesh_beat_v[variant]),
        .axi_regs_fill_error      (event_fill_error_v[variant]),
        .axi_regs_mesh_error      (event_mesh_error_v[variant]),
        .axi_regs_fill_error_valid(error_valid_v[variant]),
        .axi_regs_fill_error_addr (error_addr_v[variant])
    );
  end

  // ===========================================================================
  // Selected design to the ports
  // ===========================================================================
  int selected;

  assign selected = (32'(dut_select) < VARIANTS) ? 32'(dut_select) : 0;

  always_comb begin
    axi_arvalid      = arvalid_v[selected];
    axi_arid         = arid_v[selected];
    axi_araddr       = araddr_v[selected];
    axi_arlen        = arlen_v[selected];
    axi_arsize       = arsize_v[selected];
    axi_arburst      = arburst_v[selected];
    axi_arcache      = arcache_v[selected];
    axi_arprot       = arprot_v[selected];
    axi_arlock       = arlock_v[selected];
    axi_arqos        = arqos_v[selected];
    axi_rready       = rready_v[selected];
    miss_ready       = miss_ready_v[selected];
    mesh_ready       = mesh_ready_v[selected];
    fill_valid       = fill_valid_v[selected];
    done_valid       = done_valid_v[selected];
    beat_valid       = beat_valid_v[selected];
    event_texel_beat = event_texel_beat_v[selected];
    event_mesh_beat  = event_mesh_beat_v[selected];
    event_fill_error = event_fill_error_v[selected];
    event_mesh_error = event_mesh_error_v[selected];
    error_valid      = error_valid_v[selected];
    error_addr       = error_addr_v[selected];
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      fill_slot[eye]      = fill_v[selected][eye].slot;
      fill_mask[eye]      = fill_v[selected][eye].texel_mask;
      done_slot[eye]      = done_v[selected][eye].slot;
      done_seq[eye]       = done_v[selected][eye].miss_seq;
      done_error[eye]     = done_v[selected][eye].error;
      beat_ring_slot[eye] = beat_v[selected][eye].ring_slot;
      beat_index[eye]     = beat_v[selected][eye].beat;
      beat_error[eye]     = beat_v[selected][eye].error;
      beat_data[eye]      = beat_v[selected][eye].data;
      // Texel t channel c at bits (3t + c) * 16, channel 0 red
      for (int texel = 0; texel < TILE_TEXELS; texel++) begin
        fill_data[eye][(3*texel+0)*LIN_W+:LIN_W] = fill_v[selected][eye].texel[texel].red;
        fill_data[eye][(3*texel+1)*LIN_W+:LIN_W] = fill_v[selected][eye].texel[texel].green;
        fill_data[eye][(3*texel+2)*LIN_W+:LIN_W] = fill_v[selected][eye].texel[texel].blue;
      end
    end
  end

endmodule
