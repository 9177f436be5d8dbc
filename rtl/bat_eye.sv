// =============================================================================
// bat_eye.sv: one eye's pixel pipeline
// =============================================================================

module bat_eye
  import bat_pkg::*;
#(
    parameter  int EYE         = 0,
    parameter  int PIX_PER_CLK = 2,
    parameter  int MAX_WIDTH   = 2880,
    parameter  int CACHE_LINES = 8192,
    parameter  int REQ_DEPTH   = 1024,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK)
) (
    input logic clk,
    input logic rst_n,

    // Register bank levels
    input bat_frame_cfg_t regs_eye_frame_cfg,
    input bat_mesh_cfg_t  regs_eye_mesh_cfg,
    input logic           regs_eye_mesh_valid,
    input bat_eye_buf_t   regs_eye_buf,
    input logic           regs_eye_buffer_changed,

    // Sequencer pulses
    input logic              seq_eye_frame_start,
    input logic              seq_eye_early_vsync,
    input logic              seq_eye_line_start,
    input logic [LINE_W-1:0] seq_eye_line,

    // Homography buffers
    input  bat_hbuf_t [        1:0] homography_walk_hbuf,
    output logic      [SLICE_W-1:0] walk_homography_slice,
    output logic                    walk_homography_slice_valid,

    // Corner transform
    output logic            walk_vxform_corner_req_valid,
    input  logic            vxform_walk_corner_req_ready,
    output bat_corner_req_t walk_vxform_corner_req,
    input  logic            vxform_walk_corner_valid,
    input  bat_corner_t     vxform_walk_corner,

    // Mesh fetch
    output logic           mesh_axi_req_valid,
    input  logic           axi_mesh_req_ready,
    output bat_mesh_req_t  mesh_axi_req,
    input  logic           axi_mesh_beat_valid,
    input  bat_mesh_beat_t axi_mesh_beat,

    // Texel misses and fills
    output logic           tag_axi_miss_valid,
    input  logic           axi_tag_miss_ready,
    output bat_miss_t      tag_axi_miss,
    input  logic           axi_texstore_fill_valid,
    input  bat_fill_t      axi_texstore_fill,
    input  logic           axi_tag_fill_done_valid,
    input  bat_fill_done_t axi_tag_fill_done,
    input  logic           axi_eye_texel_beat,
    input  logic           axi_eye_fill_error,

    // Video stream
    output logic [PIXEL_W*PIX_PER_CLK-1:0] vid_tdata,
    output logic                           vid_tvalid,
    input  logic                           vid_tready,
    output logic                           vid_tuser,
    output logic                           vid_tlast,

    // Events
    output bat_eye_events_t              eye_regs_events,
    output logic                         rob_seq_first_beat,
    output logic            [LINE_W-1:0] rob_seq_first_beat_line,
    output logic                         rob_regs_timing_error
);

  // ===========================================================================
  // Internal interfaces
  // ===========================================================================
  logic walk_mesh_frame_start;
  logic walk_mesh_frame_run;
  logic [MESH_ROW_W-1:0] walk_mesh_base_row;
  logic [MESH_ROW_W-1:0] mesh_walk_ready_rows;
  logic walk_mesh_rd_en;
  logic [MESH_ROW_W-1:0] walk_mesh_rd_row;
  logic [MESH_COL_W-1:0] walk_mesh_rd_col;
  logic [1:0][1:0][MESH_VERTEX_W-1:0] mesh_walk_rd_vertex;
  logic [1:0][1:0] mesh_walk_rd_vertex_valid;

  // Pixel groups, one record per pair lane
  logic walk_tag_valid;
  logic tag_walk_ready;
  bat_pair_t [PAIR_LANES-1:0] walk_tag_pair;

  logic tag_filter_req_valid;
  logic filter_tag_req_ready;
  bat_request_t [PAIR_LANES-1:0] tag_filter_req;

  logic filter_texstore_rd_en;
  logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0] filter_texstore_rd_lane;
  logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][SLOT_W-1:0] filter_texstore_rd_slot;
  logic texstore_filter_rd_stall;
  logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][LIN_W-1:0] texstore_filter_rd_data;

  // Fill-done held back until every write of the fill has landed
  logic texstore_tag_fill_done_valid;
  bat_fill_done_t texstore_tag_fill_done;

  logic filter_rob_write_valid;
  bat_rob_write_t [PAIR_LANES-1:0] filter_rob_write;

  logic walk_rob_band_start;
  logic [BAND_W-1:0] walk_rob_band;
  logic rob_walk_buf_free;
  logic rob_walk_abandon;
  logic [BAND_W-1:0] rob_walk_abandon_band;
  logic rob_walk_abandon_keep;

  logic walk_regs_idle;
  logic tag_regs_step_stall;
  logic tag_regs_tag_stall;
  logic rob_regs_underflow_line;
  logic rob_regs_band_abandoned;
  logic rob_regs_line_sent;

  // Without a valid mesh nothing is rendered, so lines go out black as with
  // no buffer in use and are not counted as underflows
  bat_eye_buf_t rob_eye_buf;

  always_comb begin
    rob_eye_buf       = regs_eye_buf;
    rob_eye_buf.valid = regs_eye_buf.valid && regs_eye_mesh_valid;
  end

  // ===========================================================================
  // Mesh streamer
  // ===========================================================================
  bat_mesh #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_mesh (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .frame_cfg                (regs_eye_frame_cfg),
      .mesh_cfg                 (regs_eye_mesh_cfg),
      .walk_mesh_frame_start    (walk_mesh_frame_start),
      .walk_mesh_frame_run      (walk_mesh_frame_run),
      .walk_mesh_base_row       (walk_mesh_base_row),
      .mesh_walk_ready_rows     (mesh_walk_ready_rows),
      .walk_mesh_rd_en          (walk_mesh_rd_en),
      .walk_mesh_rd_row         (walk_mesh_rd_row),
      .walk_mesh_rd_col         (walk_mesh_rd_col),
      .mesh_walk_rd_vertex      (mesh_walk_rd_vertex),
      .mesh_walk_rd_vertex_valid(mesh_walk_rd_vertex_valid),
      .mesh_axi_req_valid       (mesh_axi_req_valid),
      .axi_mesh_req_ready       (axi_mesh_req_ready),
      .mesh_axi_req             (mesh_axi_req),
      .axi_mesh_beat_valid      (axi_mesh_beat_valid),
      .axi_mesh_beat            (axi_mesh_beat)
  );

  // ===========================================================================
  // Band walker
  // ===========================================================================
  bat_walk #(
      .EYE        (EYE),
      .PIX_PER_CLK(PIX_PER_CLK),
      .MAX_WIDTH  (MAX_WIDTH)
  ) u_walk (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .regs_walk_frame_cfg         (regs_eye_frame_cfg),
      .regs_walk_mesh_cfg          (regs_eye_mesh_cfg),
      .regs_walk_mesh_valid        (regs_eye_mesh_valid),
      .regs_walk_eye_buf           (regs_eye_buf),
      .seq_walk_frame_start        (seq_eye_frame_start),
      .seq_walk_early_vsync        (seq_eye_early_vsync),
      .walk_rob_band_start         (walk_rob_band_start),
      .walk_rob_band               (walk_rob_band),
      .rob_walk_buf_free           (rob_walk_buf_free),
      .rob_walk_abandon            (rob_walk_abandon),
      .rob_walk_abandon_band       (rob_walk_abandon_band),
      .rob_walk_abandon_keep       (rob_walk_abandon_keep),
      .homography_walk_hbuf        (homography_walk_hbuf),
      .walk_homography_slice       (walk_homography_slice),
      .walk_homography_slice_valid (walk_homography_slice_valid),
      .walk_mesh_frame_start       (walk_mesh_frame_start),
      .walk_mesh_frame_run         (walk_mesh_frame_run),
      .walk_mesh_base_row          (walk_mesh_base_row),
      .mesh_walk_ready_rows        (mesh_walk_ready_rows),
      .walk_mesh_rd_en             (walk_mesh_rd_en),
      .walk_mesh_rd_row            (walk_mesh_rd_row),
      .walk_mesh_rd_col            (walk_mesh_rd_col),
      .mesh_walk_rd_vertex         (mesh_walk_rd_vertex),
      .mesh_walk_rd_vertex_valid   (mesh_walk_rd_vertex_valid),
      .walk_vxform_corner_req_valid(walk_vxform_corner_req_valid),
      .vxform_walk_corner_req_ready(vxform_walk_corner_req_ready),
      .walk_vxform_corner_req      (walk_vxform_corner_req),
      .vxform_walk_corner_valid    (vxform_walk_corner_valid),
      .vxform_walk_corner          (vxform_walk_corner),
      .walk_tag_valid              (walk_tag_valid),
      .tag_walk_ready              (tag_walk_ready),
      .walk_tag_pair               (walk_tag_pair),
      .filter_walk_write_valid     (filter_rob_write_valid),
      .filter_walk_write_last      (filter_rob_write[0].last_of_band),
      .filter_walk_write_epoch     (filter_rob_write[0].epoch),
      .walk_regs_idle              (walk_regs_idle)
  );

  // ===========================================================================
  // Tag unit
  // ===========================================================================
  bat_tag #(
      .PIX_PER_CLK(PIX_PER_CLK),
      .CACHE_LINES(CACHE_LINES),
      .REQ_DEPTH  (REQ_DEPTH)
  ) u_tag (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_tag_buf           (regs_eye_buf),
      .regs_tag_buf_changed   (regs_eye_buffer_changed),
      .walk_tag_valid         (walk_tag_valid),
      .tag_walk_ready         (tag_walk_ready),
      .walk_tag_pair          (walk_tag_pair),
      .tag_axi_miss_valid     (tag_axi_miss_valid),
      .axi_tag_miss_ready     (axi_tag_miss_ready),
      .tag_axi_miss           (tag_axi_miss),
      .axi_tag_fill_done_valid(texstore_tag_fill_done_valid),
      .axi_tag_fill_done      (texstore_tag_fill_done),
      .tag_filter_req_valid   (tag_filter_req_valid),
      .filter_tag_req_ready   (filter_tag_req_ready),
      .tag_filter_req         (tag_filter_req),
      .tag_regs_step_stall    (tag_regs_step_stall),
      .tag_regs_tag_stall     (tag_regs_tag_stall)
  );

  // ===========================================================================
  // Texel store
  // ===========================================================================
  bat_texstore #(
      .PIX_PER_CLK(PIX_PER_CLK),
      .CACHE_LINES(CACHE_LINES)
  ) u_texstore (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .axi_texstore_fill_valid     (axi_texstore_fill_valid),
      .axi_texstore_fill           (axi_texstore_fill),
      .axi_texstore_fill_done_valid(axi_tag_fill_done_valid),
      .axi_texstore_fill_done      (axi_tag_fill_done),
      .texstore_tag_fill_done_valid(texstore_tag_fill_done_valid),
      .texstore_tag_fill_done      (texstore_tag_fill_done),
      .filter_texstore_rd_en       (filter_texstore_rd_en),
      .filter_texstore_rd_lane     (filter_texstore_rd_lane),
      .filter_texstore_rd_slot     (filter_texstore_rd_slot),
      .texstore_filter_rd_stall    (texstore_filter_rd_stall),
      .texstore_filter_rd_data     (texstore_filter_rd_data)
  );

  // ===========================================================================
  // Filter
  // ===========================================================================
  bat_filter #(
      .EYE        (EYE),
      .PIX_PER_CLK(PIX_PER_CLK)
  ) u_filter (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .regs_filter_frame_cfg   (regs_eye_frame_cfg),
      .tag_filter_req_valid    (tag_filter_req_valid),
      .filter_tag_req_ready    (filter_tag_req_ready),
      .tag_filter_req          (tag_filter_req),
      .filter_texstore_rd_en   (filter_texstore_rd_en),
      .filter_texstore_rd_lane (filter_texstore_rd_lane),
      .filter_texstore_rd_slot (filter_texstore_rd_slot),
      .texstore_filter_rd_stall(texstore_filter_rd_stall),
      .texstore_filter_rd_data (texstore_filter_rd_data),
      .filter_rob_write_valid  (filter_rob_write_valid),
      .filter_rob_write        (filter_rob_write)
  );

  // ===========================================================================
  // Reorder buffer
  // ===========================================================================
  bat_rob #(
      .PIX_PER_CLK(PIX_PER_CLK),
      .MAX_WIDTH  (MAX_WIDTH)
  ) u_rob (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_rob_frame_cfg     (regs_eye_frame_cfg),
      .regs_rob_eye_buf       (rob_eye_buf),
      .seq_rob_frame_start    (seq_eye_frame_start),
      .seq_rob_early_vsync    (seq_eye_early_vsync),
      .seq_rob_line_start     (seq_eye_line_start),
      .seq_rob_line           (seq_eye_line),
      .filter_rob_write_valid (filter_rob_write_valid),
      .filter_rob_write       (filter_rob_write),
      .walk_rob_band_start    (walk_rob_band_start),
      .walk_rob_band          (walk_rob_band),
      .rob_walk_buf_free      (rob_walk_buf_free),
      .rob_walk_abandon       (rob_walk_abandon),
      .rob_walk_abandon_band  (rob_walk_abandon_band),
      .rob_walk_abandon_keep  (rob_walk_abandon_keep),
      .vid_tdata              (vid_tdata),
      .vid_tvalid             (vid_tvalid),
      .vid_tready             (vid_tready),
      .vid_tuser              (vid_tuser),
      .vid_tlast              (vid_tlast),
      .rob_seq_first_beat     (rob_seq_first_beat),
      .rob_seq_first_beat_line(rob_seq_first_beat_line),
      .rob_regs_timing_error  (rob_regs_timing_error),
      .rob_regs_underflow_line(rob_regs_underflow_line),
      .rob_regs_band_abandoned(rob_regs_band_abandoned),
      .rob_regs_line_sent     (rob_regs_line_sent)
  );

  // ===========================================================================
  // Events
  // ===========================================================================
  always_comb begin
    eye_regs_events.underflow_line = rob_regs_underflow_line;
    eye_regs_events.band_abandoned = rob_regs_band_abandoned;
    eye_regs_events.line_sent      = rob_regs_line_sent;
    eye_regs_events.step_stall     = tag_regs_step_stall;
    eye_regs_events.tag_stall      = tag_regs_tag_stall;
    eye_regs_events.walk_idle      = walk_regs_idle;
    eye_regs_events.texel_beat     = axi_eye_texel_beat;
    eye_regs_events.fill_error     = axi_eye_fill_error;
  end

endmodule
