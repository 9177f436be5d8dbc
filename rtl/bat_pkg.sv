// =============================================================================
// bat_pkg.sv: shared parameters, types and inter-unit structures
// =============================================================================

package bat_pkg;

  // ===========================================================================
  // Bus widths
  // ===========================================================================
  localparam int APB_ADDR_W  = 12;
  localparam int APB_DATA_W  = 32;
  localparam int AXI_ADDR_W  = 40;
  localparam int AXI_DATA_W  = 512;
  localparam int AXI_ID_W    = 8;
  localparam int AXI_LEN_W   = 8;
  localparam int AXI_BEAT_B  = AXI_DATA_W / 8;

  // ===========================================================================
  // Frame geometry
  // ===========================================================================
  localparam int NUM_EYES      = 2;
  localparam int NUM_CHANNELS  = 3;
  localparam int MAX_HEIGHT    = 4096;
  localparam int MAX_WIDTH_LIM = 4096;
  localparam int LINE_W        = 13;  // 0 .. 4096
  localparam int XPOS_W        = 13;  // 0 .. 4096
  localparam int XPAIR_W       = 12;  // pixel pair index in a line
  localparam int BAND_LINES    = 4;
  localparam int BAND_W        = 10;  // band number in a frame
  localparam int BLOCK_WIDTH   = 16;
  localparam int SLICE_W       = 10;  // slice number in a frame
  localparam int FRAME_LINE_W  = 16;  // display line count from vsync
  localparam int CYCLE_W       = 32;
  localparam int TIME_W        = 64;

  // ===========================================================================
  // Pixel and texel formats
  // ===========================================================================
  localparam int COMP_W   = 10;  // output component
  localparam int PIXEL_W  = 3 * COMP_W;
  localparam int LIN_W    = 16;  // linear texel component
  localparam int WEIGHT_W = 8;
  localparam int FADE_W   = 9;  // fade factor, 256 = unity

  typedef enum logic [1:0] {
    FMT_RGBA8_UNORM = 2'd0,
    FMT_RGBA8_SRGB  = 2'd1,
    FMT_RGB10A2     = 2'd2,
    FMT_RGBA16F     = 2'd3
  } bat_format_e;

  typedef logic [PIXEL_W-1:0] bat_pixel_t;

  typedef struct packed {
    logic [LIN_W-1:0] red;
    logic [LIN_W-1:0] green;
    logic [LIN_W-1:0] blue;
  } bat_lin_rgb_t;

  // ===========================================================================
  // Geometry number formats
  // ===========================================================================
  localparam int QUAT_W    = 32;  // Q2.30
  localparam int QUAT_FRAC = 30;
  localparam int TRANS_W   = 32;  // Q8.24 metres
  localparam int TRANS_FRAC = 24;
  localparam int HMAT_W    = 32;
  localparam int DIR_W     = 16;  // mesh direction component
  localparam int IDIR_W    = 20;  // interpolated direction, 4 fraction bits
  localparam int IDIR_FRAC = 4;
  localparam int CORNER_W  = 28;  // source coordinate Q16.12
  localparam int CORNER_FRAC = 12;
  localparam int COORD_W   = 24;  // source coordinate Q16.8
  localparam int COORD_FRAC = 8;
  localparam int TEXEL_W   = COORD_W - COORD_FRAC;  // integer texel index

  localparam int MUL_LATENCY = 3;
  localparam int VX_LATENCY  = 30;  // corner request to result

  // ===========================================================================
  // Cache geometry
  // ===========================================================================
  localparam int TAG_BANKS     = 4;
  localparam int TAG_WAYS      = 8;
  localparam int NUM_LANES     = NUM_CHANNELS * TAG_BANKS;
  localparam int SLOT_W        = 13;  // up to 8192 lines per eye
  localparam int TILE_DIM      = 4;
  localparam int TILE_TEXELS   = TILE_DIM * TILE_DIM;
  localparam int TILE_COORD_W  = TEXEL_W - 2;
  localparam int MISS_W        = 16;  // miss sequence number, serial compare
  localparam int TEXSTORE_BANKS = TILE_TEXELS;

  // ===========================================================================
  // Mesh
  // ===========================================================================
  localparam int MESH_VERTEX_W    = 2 * NUM_CHANNELS * DIR_W;  // 96 payload bits
  localparam int MESH_RECORD_B    = 16;  // bytes per vertex in memory
  localparam int MESH_VERT_PER_BEAT = AXI_BEAT_B / MESH_RECORD_B;
  localparam int MESH_COL_W       = 9;  // up to 4096 / 16 + 1 columns
  localparam int MESH_ROW_W       = 9;
  localparam int MESH_RING_ROWS   = 4;
  localparam int MESH_BEAT_W      = 7;  // beat index within a mesh row

  // ===========================================================================
  // Pose, buffer and configuration records
  // ===========================================================================
  typedef struct packed {
    logic signed [QUAT_W-1:0] qw;
    logic signed [QUAT_W-1:0] qx;
    logic signed [QUAT_W-1:0] qy;
    logic signed [QUAT_W-1:0] qz;
    logic signed [TRANS_W-1:0] tx;
    logic signed [TRANS_W-1:0] ty;
    logic signed [TRANS_W-1:0] tz;
  } bat_pose_t;

  typedef struct packed {
    bat_pose_t        pose;
    logic [TIME_W-1:0] timestamp;
  } bat_pose_entry_t;

  localparam int SUB_ID_W = 16;

  typedef struct packed {
    logic [SUB_ID_W-1:0]                   id;
    bat_format_e                           format;
    logic [TEXEL_W-1:0]                    width;
    logic [TEXEL_W-1:0]                    height;
    logic [23:0]                           pitch;
    logic [NUM_EYES-1:0][AXI_ADDR_W-1:0]   base;
    bat_pose_t                             render_pose;
  } bat_submission_t;

  // Per-eye projection and mesh mapping (slice-shadowed)
  typedef struct packed {
    logic signed [31:0]            src_fx;  // Q16.16 texels
    logic signed [31:0]            src_fy;
    logic signed [31:0]            src_cx;
    logic signed [31:0]            src_cy;
    logic signed [2:0][TRANS_W-1:0] eye_offset;  // Q8.24 metres, index 0 is x
    logic signed [8:0][31:0]       kmesh_inv;  // index 3 row + column
  } bat_eye_geom_t;

  typedef struct packed {
    logic signed [2:0][QUAT_W-1:0] plane_normal;  // Q2.30, index 0 is x
    logic signed [31:0]            plane_inv_dist;  // Q8.24 per metre
    bat_eye_geom_t [NUM_EYES-1:0]  eye;
  } bat_slice_cfg_t;

  // Frame-shadowed configuration
  typedef struct packed {
    logic                           enable;
    logic [XPOS_W-1:0]              active_width;
    logic [LINE_W-1:0]              active_height;
    logic [FRAME_LINE_W-1:0]        first_active_line;
    logic [CYCLE_W-1:0]             frame_lead;
    logic [7:0]                     slice_lines;
    logic [CYCLE_W-1:0]             latch_lead;
    logic [CYCLE_W-1:0]             latch_lead0;
    logic [NUM_EYES-1:0][PIXEL_W-1:0] border_color;
    logic [NUM_EYES-1:0][19:0]      fade_gain;
  } bat_frame_cfg_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [23:0]           stride;
    logic [1:0]            cell_log2_sel;  // 0: 16, 1: 32, 2: 64 pixels
  } bat_mesh_cfg_t;

  // Buffer seen by one eye during a frame
  typedef struct packed {
    logic                  valid;
    logic [AXI_ADDR_W-1:0] base;
    logic [23:0]           pitch;
    logic [TEXEL_W-1:0]    width;
    logic [TEXEL_W-1:0]    height;
    bat_format_e           format;
  } bat_eye_buf_t;

  // An eye renders a frame with the frame enable, a valid mesh, a buffer in
  // use and at least one band of lines, as tested at the frame start
  function automatic logic eye_renders(logic enable, logic mesh_valid, logic buf_valid,
                                       logic [LINE_W-1:0] active_height);
    return enable && mesh_valid && buf_valid && ((active_height >> 2) != '0);
  endfunction

  // ===========================================================================
  // Homography and corner transform
  // ===========================================================================
  typedef struct packed {
    logic signed [2:0][2:0][HMAT_W-1:0] m;  // m[row][col]
  } bat_hmat_t;

  typedef struct packed {
    logic              valid;
    logic [SLICE_W-1:0] slice;
    bat_hmat_t         hmat;
  } bat_hbuf_t;

  typedef struct packed {
    logic                     hsel;  // homography buffer
    logic [1:0]               channel;
    logic                     dir_valid;
    logic signed [IDIR_W-1:0] dir_x;
    logic signed [IDIR_W-1:0] dir_y;
  } bat_corner_req_t;

  typedef struct packed {
    logic                       valid_point;
    logic signed [CORNER_W-1:0] u;
    logic signed [CORNER_W-1:0] v;
  } bat_corner_t;

  // ===========================================================================
  // Pixel rate: PIX_PER_CLK pixels per clock travel as pair lanes
  // ===========================================================================
  // PIX_PER_CLK 4: two pair lanes, lane g of group m holds pixels 4m + 2g and
  //                4m + 2g + 1, with xpair 2m + g
  // PIX_PER_CLK 2: one pair lane, pixels 2m and 2m + 1, xpair m
  // PIX_PER_CLK 1: one pair lane of one pixel, held in slot 0 of the record,
  //                with pix_valid 01 for pixel 2m and 10 for pixel 2m + 1
  localparam int MAX_PAIR_LANES = 2;

  function automatic int pair_lanes(int pix_per_clk);
    return (pix_per_clk > 2) ? 2 : 1;
  endfunction

  function automatic int lane_pixels(int pix_per_clk);
    return (pix_per_clk < 2) ? 1 : 2;
  endfunction

  // Band buffers per eye, a third at four pixels per clock
  function automatic int band_buffers(int pix_per_clk);
    return (pix_per_clk > 2) ? 3 : 2;
  endfunction

  // ===========================================================================
  // Walker to tag unit: one pixel pair
  // ===========================================================================
  typedef struct packed {
    logic                      invalid;  // corner invalid, output border
    logic [FADE_W-1:0]         fade;
    logic signed [COORD_W-1:0] u;
    logic signed [COORD_W-1:0] v;
  } bat_chan_coord_t;

  typedef struct packed {
    bat_chan_coord_t [NUM_CHANNELS-1:0] chan;
  } bat_pix_coord_t;

  typedef struct packed {
    logic                 epoch;  // frame parity, flips at every frame start
    logic                 frame_start;  // first pair of a frame
    logic                 last_of_band;
    logic                 empty;  // marker with no pixel
    logic [1:0]           pix_valid;
    logic [BAND_W-1:0]    band;
    logic [1:0]           line;
    logic [XPAIR_W-1:0]   xpair;
    bat_pix_coord_t [1:0] pix;
  } bat_pair_t;

  // ===========================================================================
  // Tag unit to filter: one request
  // ===========================================================================
  typedef struct packed {
    logic                  invalid;  // whole channel is border
    logic [FADE_W-1:0]     fade;
    logic [3:0]            x_low;  // texel x0 bits 3:0
    logic [3:0]            y_low;  // texel y0 bits 3:0
    logic [WEIGHT_W-1:0]   frac_x;
    logic [WEIGHT_W-1:0]   frac_y;
    logic [3:0]            outside;  // texel 00, 10, 01, 11 outside buffer
  } bat_samp_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
  } bat_lane_slot_t;

  typedef struct packed {
    logic                                     epoch;
    logic                                     last_of_band;
    logic                                     empty;
    logic [1:0]                               pix_valid;
    logic [BAND_W-1:0]                        band;
    logic [1:0]                               line;
    logic [XPAIR_W-1:0]                       xpair;
    logic [MISS_W-1:0]                        miss_seq;  // newest miss at creation
    logic [NUM_LANES-1:0]                     release_lane;
    bat_lane_slot_t [NUM_LANES-1:0]           lane;  // index channel * 4 + class
    bat_samp_t [1:0][NUM_CHANNELS-1:0]             samp;  // [pixel][channel]
  } bat_request_t;

  // ===========================================================================
  // Fetch and fill
  // ===========================================================================
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic                  two_beats;  // RGBA16F tile
    logic [SLOT_W-1:0]     slot;
    logic [MISS_W-1:0]     miss_seq;
  } bat_miss_t;

  typedef struct packed {
    logic [SLOT_W-1:0]                      slot;
    logic [TILE_TEXELS-1:0]                 texel_mask;
    bat_lin_rgb_t [TILE_TEXELS-1:0]         texel;
  } bat_fill_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [MISS_W-1:0] miss_seq;
    logic              error;
  } bat_fill_done_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;  // beats minus one
    logic [1:0]             ring_slot;
    logic [MESH_BEAT_W-1:0] first_beat;
  } bat_mesh_req_t;

  typedef struct packed {
    logic [1:0]             ring_slot;
    logic [MESH_BEAT_W-1:0] beat;
    logic                   error;
    logic [AXI_DATA_W-1:0]  data;
  } bat_mesh_beat_t;

  // ===========================================================================
  // Filter to reorder buffer
  // ===========================================================================
  typedef struct packed {
    logic                     epoch;
    logic                     last_of_band;
    logic                     empty;
    logic [1:0]               pix_valid;
    logic [BAND_W-1:0]        band;
    logic [1:0]               line;
    logic [XPAIR_W-1:0]       xpair;
    logic [1:0][PIXEL_W-1:0]  pixel;
  } bat_rob_write_t;

  // ===========================================================================
  // Events counted by the register bank
  // ===========================================================================
  typedef struct packed {
    logic underflow_line;  // line sent black while a buffer is in use
    logic band_abandoned;  // one pulse per abandoned band
    logic line_sent;
    logic step_stall;
    logic tag_stall;
    logic walk_idle;
    logic texel_beat;  // 64 bytes accepted for this eye
    logic fill_error;
  } bat_eye_events_t;

endpackage
