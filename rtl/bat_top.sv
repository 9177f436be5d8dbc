// =============================================================================
// bat_top.sv: Belfort-ATW dual-eye reprojection engine
// =============================================================================

module bat_top
  import bat_pkg::*;
#(
    parameter int PIX_PER_CLK = 2,
    parameter int MAX_WIDTH   = 2880,
    parameter int OUTSTANDING = 512,
    parameter int CACHE_LINES = 8192,
    parameter int REQ_DEPTH   = 1024
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // AXI4 read master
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

    // Left-eye video stream
    output logic [PIXEL_W*PIX_PER_CLK-1:0] vid0_tdata,
    output logic                           vid0_tvalid,
    input  logic                           vid0_tready,
    output logic                           vid0_tuser,
    output logic                           vid0_tlast,

    // Right-eye video stream
    output logic [PIXEL_W*PIX_PER_CLK-1:0] vid1_tdata,
    output logic                           vid1_tvalid,
    input  logic                           vid1_tready,
    output logic                           vid1_tuser,
    output logic                           vid1_tlast,

    // Display controller
    input logic disp_vsync,
    input logic disp_line_start,

    output logic irq
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_n_sync;

  bat_reset_sync #(
      .STAGES(3)
  ) u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // ===========================================================================
  // Shared interfaces
  // ===========================================================================
  bat_frame_cfg_t                                            regs_frame_cfg;
  bat_slice_cfg_t                                            regs_slice_cfg;
  bat_mesh_cfg_t   [  NUM_EYES-1:0]                          regs_mesh_cfg;
  logic            [  NUM_EYES-1:0]                          regs_mesh_valid;
  bat_eye_buf_t    [  NUM_EYES-1:0]                          regs_eye_buf;
  logic                                                      regs_buffer_changed;
  bat_pose_t                                                 regs_latched_pose;
  bat_pose_t                                                 regs_render_pose;
  // The time base is read through APB only
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [    TIME_W-1:0]                          regs_time;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                                      seq_regs_latch;
  logic                                                      seq_regs_timing_error;
  logic                                                      seq_regs_latch_cycles_valid;
  logic            [   CYCLE_W-1:0]                          seq_regs_latch_cycles;
  logic            [   CYCLE_W-1:0]                          seq_regs_line_period;
  logic                                                      seq_units_frame_start;
  logic                                                      seq_units_early_vsync;
  logic                                                      seq_units_line_start;
  logic            [    LINE_W-1:0]                          seq_units_line;
  // The formatter marks the first active line from the line number itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                      seq_units_line_first;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                                      homography_seq_busy;
  logic                                                      seq_homography_start;
  logic            [   SLICE_W-1:0]                          seq_homography_slice;
  bat_hbuf_t       [  NUM_EYES-1:0][                    1:0] homography_units_hbuf;
  logic            [  NUM_EYES-1:0][            SLICE_W-1:0] walk_homography_slice;
  logic            [  NUM_EYES-1:0]                          walk_homography_slice_valid;

  logic            [  NUM_EYES-1:0]                          walk_vxform_corner_req_valid;
  logic            [  NUM_EYES-1:0]                          vxform_walk_corner_req_ready;
  bat_corner_req_t [  NUM_EYES-1:0]                          walk_vxform_corner_req;
  logic            [  NUM_EYES-1:0]                          vxform_walk_corner_valid;
  bat_corner_t     [  NUM_EYES-1:0]                          vxform_walk_corner;

  logic            [  NUM_EYES-1:0]                          tag_axi_miss_valid;
  logic            [  NUM_EYES-1:0]                          axi_tag_miss_ready;
  bat_miss_t       [  NUM_EYES-1:0]                          tag_axi_miss;
  logic            [  NUM_EYES-1:0]                          mesh_axi_req_valid;
  logic            [  NUM_EYES-1:0]                          axi_mesh_req_ready;
  bat_mesh_req_t   [  NUM_EYES-1:0]                          mesh_axi_req;
  logic            [  NUM_EYES-1:0]                          axi_texstore_fill_valid;
  bat_fill_t       [  NUM_EYES-1:0]                          axi_texstore_fill;
  logic            [  NUM_EYES-1:0]                          axi_tag_fill_done_valid;
  bat_fill_done_t  [  NUM_EYES-1:0]                          axi_tag_fill_done;
  logic            [  NUM_EYES-1:0]                          axi_mesh_beat_valid;
  bat_mesh_beat_t  [  NUM_EYES-1:0]                          axi_mesh_beat;
  logic            [  NUM_EYES-1:0]                          axi_regs_texel_beat;
  logic            [  NUM_EYES-1:0]                          axi_regs_mesh_beat;
  logic            [  NUM_EYES-1:0]                          axi_regs_fill_error;
  logic            [  NUM_EYES-1:0]                          axi_regs_mesh_error;
  logic                                                      axi_regs_fill_error_valid;
  logic            [AXI_ADDR_W-1:0]                          axi_regs_fill_error_addr;

  bat_eye_events_t [  NUM_EYES-1:0]                          eye_regs_events;
  logic            [  NUM_EYES-1:0]                          rob_regs_timing_error;
  // LATCH_LAST is measured on the left-eye stream only
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [  NUM_EYES-1:0]                          rob_seq_first_beat;
  logic            [  NUM_EYES-1:0][             LINE_W-1:0] rob_seq_first_beat_line;
  /* verilator lint_on UNUSEDSIGNAL */

  logic            [  NUM_EYES-1:0][PIXEL_W*PIX_PER_CLK-1:0] vid_tdata;
  logic            [  NUM_EYES-1:0]                          vid_tvalid;
  logic            [  NUM_EYES-1:0]                          vid_tready;
  logic            [  NUM_EYES-1:0]                          vid_tuser;
  logic            [  NUM_EYES-1:0]                          vid_tlast;

  // ===========================================================================
  // Register bank
  // ===========================================================================
  bat_regs u_regs (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .apb_psel                   (apb_psel),
      .apb_penable                (apb_penable),
      .apb_pwrite                 (apb_pwrite),
      .apb_paddr                  (apb_paddr),
      .apb_pwdata                 (apb_pwdata),
      .apb_pstrb                  (apb_pstrb),
      .apb_pprot                  (apb_pprot),
      .apb_prdata                 (apb_prdata),
      .apb_pready                 (apb_pready),
      .apb_pslverr                (apb_pslverr),
      .seq_regs_frame_start       (seq_units_frame_start),
      .seq_regs_latch             (seq_regs_latch),
      .seq_regs_timing_error      (seq_regs_timing_error),
      .seq_regs_frame_restart     (seq_units_early_vsync),
      .seq_regs_latch_cycles_valid(seq_regs_latch_cycles_valid),
      .seq_regs_latch_cycles      (seq_regs_latch_cycles),
      .seq_regs_line_period       (seq_regs_line_period),
      .eye_regs_events            (eye_regs_events),
      .rob_regs_timing_error      (rob_regs_timing_error),
      .axi_regs_mesh_beat         (|axi_regs_mesh_beat),
      .axi_regs_mesh_error        (|axi_regs_mesh_error),
      .axi_regs_fill_error_valid  (axi_regs_fill_error_valid),
      .axi_regs_fill_error_addr   (axi_regs_fill_error_addr),
      .regs_frame_cfg             (regs_frame_cfg),
      .regs_slice_cfg             (regs_slice_cfg),
      .regs_mesh_cfg              (regs_mesh_cfg),
      .regs_mesh_valid            (regs_mesh_valid),
      .regs_eye_buf               (regs_eye_buf),
      .regs_buffer_changed        (regs_buffer_changed),
      .regs_latched_pose          (regs_latched_pose),
      .regs_render_pose           (regs_render_pose),
      .regs_time                  (regs_time),
      .irq                        (irq)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  bat_seq u_seq (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .disp_vsync                 (disp_vsync),
      .disp_line_start            (disp_line_start),
      .regs_frame_cfg             (regs_frame_cfg),
      .seq_regs_latch             (seq_regs_latch),
      .seq_regs_timing_error      (seq_regs_timing_error),
      .seq_regs_latch_cycles_valid(seq_regs_latch_cycles_valid),
      .seq_regs_latch_cycles      (seq_regs_latch_cycles),
      .seq_regs_line_period       (seq_regs_line_period),
      .homography_seq_busy        (homography_seq_busy),
      .seq_homography_start       (seq_homography_start),
      .seq_homography_slice       (seq_homography_slice),
      .seq_units_frame_start      (seq_units_frame_start),
      .seq_units_early_vsync      (seq_units_early_vsync),
      .seq_units_line_start       (seq_units_line_start),
      .seq_units_line             (seq_units_line),
      .seq_units_line_first       (seq_units_line_first),
      .rob_seq_first_beat         (rob_seq_first_beat[0]),
      .rob_seq_first_beat_line    (rob_seq_first_beat_line[0])
  );

  // ===========================================================================
  // Homography and corner transform
  // ===========================================================================
  bat_homography u_homography (
      .clk                         (clk),
      .rst_n                       (rst_n_sync),
      .seq_homography_start        (seq_homography_start),
      .seq_homography_slice        (seq_homography_slice),
      .seq_homography_frame_start  (seq_units_frame_start),
      .homography_seq_busy         (homography_seq_busy),
      .regs_homography_latched_pose(regs_latched_pose),
      .regs_homography_render_pose (regs_render_pose),
      .regs_homography_slice_cfg   (regs_slice_cfg),
      .regs_homography_frame_cfg   (regs_frame_cfg),
      .regs_homography_mesh_valid  (regs_mesh_valid),
      .regs_homography_eye_buf     (regs_eye_buf),
      .walk_homography_slice       (walk_homography_slice),
      .walk_homography_slice_valid (walk_homography_slice_valid),
      .homography_units_hbuf       (homography_units_hbuf)
  );

  bat_vxform u_vxform (
      .clk                         (clk),
      .rst_n                       (rst_n_sync),
      .homography_vxform_hbuf      (homography_units_hbuf),
      .walk_vxform_corner_req_valid(walk_vxform_corner_req_valid),
      .vxform_walk_corner_req_ready(vxform_walk_corner_req_ready),
      .walk_vxform_corner_req      (walk_vxform_corner_req),
      .vxform_walk_corner_valid    (vxform_walk_corner_valid),
      .vxform_walk_corner          (vxform_walk_corner)
  );

  // ===========================================================================
  // AXI read master
  // ===========================================================================
  bat_axi_rd #(
      .OUTSTANDING(OUTSTANDING)
  ) u_axi_rd (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .axi_arvalid              (axi_arvalid),
      .axi_arready              (axi_arready),
      .axi_arid                 (axi_arid),
      .axi_araddr               (axi_araddr),
      .axi_arlen                (axi_arlen),
      .axi_arsize               (axi_arsize),
      .axi_arburst              (axi_arburst),
      .axi_arcache              (axi_arcache),
      .axi_arprot               (axi_arprot),
      .axi_arlock               (axi_arlock),
      .axi_arqos                (axi_arqos),
      .axi_rvalid               (axi_rvalid),
      .axi_rready               (axi_rready),
      .axi_rid                  (axi_rid),
      .axi_rdata                (axi_rdata),
      .axi_rresp                (axi_rresp),
      .axi_rlast                (axi_rlast),
      .regs_axi_eye_buf         (regs_eye_buf),
      .regs_axi_frame_cfg       (regs_frame_cfg),
      .tag_axi_miss_valid       (tag_axi_miss_valid),
      .tag_axi_miss_ready       (axi_tag_miss_ready),
      .tag_axi_miss             (tag_axi_miss),
      .mesh_axi_req_valid       (mesh_axi_req_valid),
      .mesh_axi_req_ready       (axi_mesh_req_ready),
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

  // ===========================================================================
  // Eyes
  // ===========================================================================
  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_eye
    bat_eye #(
        .EYE        (eye),
        .PIX_PER_CLK(PIX_PER_CLK),
        .MAX_WIDTH  (MAX_WIDTH),
        .CACHE_LINES(CACHE_LINES),
        .REQ_DEPTH  (REQ_DEPTH)
    ) u_eye (
        .clk                         (clk),
        .rst_n                       (rst_n_sync),
        .regs_eye_frame_cfg          (regs_frame_cfg),
        .regs_eye_mesh_cfg           (regs_mesh_cfg[eye]),
        .regs_eye_mesh_valid         (regs_mesh_valid[eye]),
        .regs_eye_buf                (regs_eye_buf[eye]),
        .regs_eye_buffer_changed     (regs_buffer_changed),
        .seq_eye_frame_start         (seq_units_frame_start),
        .seq_eye_early_vsync         (seq_units_early_vsync),
        .seq_eye_line_start          (seq_units_line_start),
        .seq_eye_line                (seq_units_line),
        .homography_walk_hbuf        (homography_units_hbuf[eye]),
        .walk_homography_slice       (walk_homography_slice[eye]),
        .walk_homography_slice_valid (walk_homography_slice_valid[eye]),
        .walk_vxform_corner_req_valid(walk_vxform_corner_req_valid[eye]),
        .vxform_walk_corner_req_ready(vxform_walk_corner_req_ready[eye]),
        .walk_vxform_corner_req      (walk_vxform_corner_req[eye]),
        .vxform_walk_corner_valid    (vxform_walk_corner_valid[eye]),
        .vxform_walk_corner          (vxform_walk_corner[eye]),
        .mesh_axi_req_valid          (mesh_axi_req_valid[eye]),
        .axi_mesh_req_ready          (axi_mesh_req_ready[eye]),
        .mesh_axi_req                (mesh_axi_req[eye]),
        .axi_mesh_beat_valid         (axi_mesh_beat_valid[eye]),
        .axi_mesh_beat               (axi_mesh_beat[eye]),
        .tag_axi_miss_valid          (tag_axi_miss_valid[eye]),
        .axi_tag_miss_ready          (axi_tag_miss_ready[eye]),
        .tag_axi_miss                (tag_axi_miss[eye]),
        .axi_texstore_fill_valid     (axi_texstore_fill_valid[eye]),
        .axi_texstore_fill           (axi_texstore_fill[eye]),
        .axi_tag_fill_done_valid     (axi_tag_fill_done_valid[eye]),
        .axi_tag_fill_done           (axi_tag_fill_done[eye]),
        .axi_eye_texel_beat          (axi_regs_texel_beat[eye]),
        .axi_eye_fill_error          (axi_regs_fill_error[eye]),
        .vid_tdata                   (vid_tdata[eye]),
        .vid_tvalid                  (vid_tvalid[eye]),
        .vid_tready                  (vid_tready[eye]),
        .vid_tuser                   (vid_tuser[eye]),
        .vid_tlast                   (vid_tlast[eye]),
        .eye_regs_events             (eye_regs_events[eye]),
        .rob_seq_first_beat          (rob_seq_first_beat[eye]),
        .rob_seq_first_beat_line     (rob_seq_first_beat_line[eye]),
        .rob_regs_timing_error       (rob_regs_timing_error[eye])
    );
  end

  // ===========================================================================
  // Video ports
  // ===========================================================================
  assign vid0_tdata    = vid_tdata[0];
  assign vid0_tvalid   = vid_tvalid[0];
  assign vid_tready[0] = vid0_tready;
  assign vid0_tuser    = vid_tuser[0];
  assign vid0_tlast    = vid_tlast[0];

  assign vid1_tdata    = vid_tdata[1];
  assign vid1_tvalid   = vid_tvalid[1];
  assign vid_tready[1] = vid1_tready;
  assign vid1_tuser    = vid_tuser[1];
  assign vid1_tlast    = vid_tlast[1];

endmodule
