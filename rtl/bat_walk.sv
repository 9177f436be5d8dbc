// =============================================================================
// bat_walk.sv: band walker, corner path and pixel interpolator
// =============================================================================

module bat_walk
  import bat_pkg::*;
  import bat_walk_pkg::*;
#(
    parameter  int EYE         = 0,
    parameter  int MAX_WIDTH   = 2880,
    parameter  int PIX_PER_CLK = 2,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK)
) (
    input logic clk,
    input logic rst_n,

    // Register bank levels, of which the walker reads a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input bat_frame_cfg_t regs_walk_frame_cfg,
    input bat_mesh_cfg_t  regs_walk_mesh_cfg,
    input logic           regs_walk_mesh_valid,
    input bat_eye_buf_t   regs_walk_eye_buf,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sequencer pulses
    input logic seq_walk_frame_start,
    input logic seq_walk_early_vsync,

    // Reorder buffer
    output logic              walk_rob_band_start,
    output logic [BAND_W-1:0] walk_rob_band,
    input  logic              rob_walk_buf_free,
    input  logic              rob_walk_abandon,
    input  logic [BAND_W-1:0] rob_walk_abandon_band,
    input  logic              rob_walk_abandon_keep,

    // Homography buffers
    input  bat_hbuf_t [        1:0] homography_walk_hbuf,
    output logic      [SLICE_W-1:0] walk_homography_slice,
    output logic                    walk_homography_slice_valid,

    // Mesh ring
    output logic                                          walk_mesh_frame_start,
    output logic                                          walk_mesh_frame_run,
    output logic [MESH_ROW_W-1:0]                         walk_mesh_base_row,
    input  logic [MESH_ROW_W-1:0]                         mesh_walk_ready_rows,
    output logic                                          walk_mesh_rd_en,
    output logic [MESH_ROW_W-1:0]                         walk_mesh_rd_row,
    output logic [MESH_COL_W-1:0]                         walk_mesh_rd_col,
    input  logic [           1:0][1:0][MESH_VERTEX_W-1:0] mesh_walk_rd_vertex,
    input  logic [           1:0][1:0]                    mesh_walk_rd_vertex_valid,

    // Corner transform
    output logic            walk_vxform_corner_req_valid,
    input  logic            vxform_walk_corner_req_ready,
    output bat_corner_req_t walk_vxform_corner_req,
    input  logic            vxform_walk_corner_valid,
    input  bat_corner_t     vxform_walk_corner,

    // Tag unit
    output logic                       walk_tag_valid,
    input  logic                       tag_walk_ready,
    output bat_pair_t [PAIR_LANES-1:0] walk_tag_pair,

    // Filter writes to the reorder buffer, of which band ends are counted
    input logic filter_walk_write_valid,
    input logic filter_walk_write_last,
    input logic filter_walk_write_epoch,

    // Events
    output logic walk_regs_idle
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int COLUMN_DEPTH = (PIX_PER_CLK > 2) ? 8 : 4;  // corner columns issued ahead
  localparam int REQ_FIFO_DEPTH = 16;
  localparam int ITEMS_W = $clog2(REQ_FIFO_DEPTH + 1);
  localparam int COLUMN_CREDIT_W = $clog2(COLUMN_DEPTH + 1);
  localparam int INFLIGHT_W = $clog2(COLUMN_DEPTH * CORNER_ROWS * NUM_CHANNELS + 1);
  localparam int SLICE_LINE_W = 8;
  localparam int ROW_CNT_W = MESH_ROW_W + 1;
  localparam int BAND_BUFFERS = band_buffers(PIX_PER_CLK);
  localparam logic [XPOS_W-1:0] WIDTH_LIMIT = XPOS_W'(MAX_WIDTH);
  localparam logic [LINE_W-1:0] HEIGHT_LIMIT = LINE_W'(MAX_HEIGHT);

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_FLUSH,
    WALK_START,
    WALK_SKIP,
    WALK_NEXT,
    WALK_DRAIN,
    WALK_WAIT,
    WALK_RUN,
    WALK_DONE
  } walk_state_e;

  walk_state_e                  state_q;

  // ===========================================================================
  // Stop requests
  // ===========================================================================
  logic                         frame_pending_q;
  logic                         skip_pending_q;
  logic        [BAND_CNT_W-1:0] skip_target_q;
  logic        [BAND_CNT_W-1:0] front_band_q;
  logic                         band_active;
  logic                         abandon_hit;
  logic                         stop_request;
  logic                         walk_hold;
  logic                         flush_done;
  logic                         frame_clear;
  logic                         flush_exit;

  assign band_active = (state_q == WALK_SKIP) || (state_q == WALK_NEXT) || (state_q == WALK_DRAIN)
                    || (state_q == WALK_WAIT) || (state_q == WALK_RUN);

  // Abandon registers
  // The abandonment is tested one clock after its pulse, from these
  // registers, to keep the band compare off the paths from the reorder
  // buffer's ports to the claim and mesh read outputs. In the pulse cycle
  // the walker holds its claim, corner issue and skip, so the front band
  // that the registered test reads is the one the pulse saw. A pulse in
  // WALK_START is tested against band 0, where the new frame's front starts.
  logic              abandon_q;
  logic [BAND_W-1:0] abandon_band_q;
  // Only three buffers read the keep flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic              abandon_keep_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandon_q <= 1'b0;
    end else begin
      abandon_q <= rob_walk_abandon
                && (band_active || (state_q == WALK_DONE) || (state_q == WALK_START))
                && !seq_walk_frame_start && !seq_walk_early_vsync;
    end
  end

  // Abandonments while a frame waits
  // The wait for the work of a frame's parity can outlast the frame's first
  // line starts, so bands may be abandoned before the walker begins. The
  // frame then begins at the band after them.
  //
  // A pulse in the cycle after a frame start comes from a line that the
  // reorder buffer took in the frame start cycle. That line is of the old
  // frame, so the pulse is not taken for the new one.
  logic abandon_wait_q;
  logic frame_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start_q <= 1'b0;
    end else begin
      frame_start_q <= seq_walk_frame_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandon_wait_q <= 1'b0;
    end else begin
      abandon_wait_q <= rob_walk_abandon && (state_q == WALK_FLUSH) && frame_pending_q
                     && !frame_start_q && !seq_walk_frame_start && !seq_walk_early_vsync;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandon_band_q <= '0;
      abandon_keep_q <= 1'b0;
    end else if (rob_walk_abandon) begin
      abandon_band_q <= rob_walk_abandon_band;
      abandon_keep_q <= rob_walk_abandon_keep;
    end
  end

  // The corner path may already wait at band b + 2 while the interpolator
  // still works on band b or b + 1, so that position is also restarted.
  logic                  front_band_low;
  logic [BAND_CNT_W-1:0] front_band_back;
  logic                  front_band_behind;

  assign front_band_low  = (front_band_q < BAND_CNT_W'(2));
  assign front_band_back = front_band_q - BAND_CNT_W'(2);

  // With a third buffer band b + 2 may already be claimed and running. The
  // reorder buffer then flags the pulse, and the walker carries on while the
  // groups of b + 1 still queued are dropped there by band number.
  if (BAND_BUFFERS > 2) begin : g_keep_third
    assign front_band_behind = (front_band_low
        || (front_band_back <= BAND_CNT_W'(abandon_band_q))) && !abandon_keep_q;
  end else begin : g_two_buffers
    assign front_band_behind = front_band_low || (front_band_back <= BAND_CNT_W'(abandon_band_q));
  end

  assign abandon_hit = abandon_q && (band_active || (state_q == WALK_DONE)) && front_band_behind;

  assign stop_request = seq_walk_frame_start || seq_walk_early_vsync || abandon_hit;
  assign walk_hold = stop_request || rob_walk_abandon;

  // Frame epoch
  // Every pair carries the parity of its frame, so that the reorder buffer
  // drops the writes and markers of an earlier frame instead of taking them
  // for the same band number of the current one. A frame begins only when no
  // work of its parity is left (band end count below), so the band and
  // parity of a group always name one frame.
  logic epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
    end else if (seq_walk_frame_start) begin
      epoch_q <= !epoch_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_pending_q <= 1'b0;
    end else if (seq_walk_frame_start) begin
      frame_pending_q <= 1'b1;
    end else if (state_q == WALK_START) begin
      frame_pending_q <= 1'b0;
    end
  end

  // An early vsync or a new frame cancels a pending skip
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_pending_q <= 1'b0;
      skip_target_q  <= '0;
    end else if (seq_walk_frame_start || seq_walk_early_vsync) begin
      skip_pending_q <= 1'b0;
    end else if (abandon_hit || abandon_wait_q) begin
      skip_pending_q <= 1'b1;
      skip_target_q  <= BAND_CNT_W'(abandon_band_q) + BAND_CNT_W'(2);
    end else if (state_q == WALK_SKIP) begin
      skip_pending_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Frame values
  // ===========================================================================
  logic [ CELL_LOG2_W-1:0] cell_log2_q;
  logic [    COLUMN_W-1:0] blocks_q;
  logic [  BAND_CNT_W-1:0] band_count_q;
  logic [SLICE_LINE_W-1:0] slice_lines_q;
  logic [ CELL_LOG2_W-1:0] start_cell_log2;
  logic [      XPOS_W-1:0] start_width;
  logic [      LINE_W-1:0] start_height;
  logic [    COLUMN_W-1:0] start_blocks;
  logic                    start_run;
  logic                    frame_begin;

  assign frame_begin = (state_q == WALK_START);

  always_comb begin
    start_cell_log2 = CELL_LOG2_W'(CELL_LOG2_MIN)
                    + ((regs_walk_mesh_cfg.cell_log2_sel == 2'd3) ? CELL_LOG2_W'(2) :
                       CELL_LOG2_W'(regs_walk_mesh_cfg.cell_log2_sel));
    start_width = (regs_walk_frame_cfg.active_width > WIDTH_LIMIT) ? WIDTH_LIMIT :
                  regs_walk_frame_cfg.active_width;
    start_height    = (regs_walk_frame_cfg.active_height > HEIGHT_LIMIT) ? HEIGHT_LIMIT :
                      regs_walk_frame_cfg.active_height;
    start_blocks = COLUMN_W'(start_width >> 4);
    if (start_blocks == '0) begin
      start_blocks = COLUMN_W'(1);
    end
    start_run = eye_renders(
      regs_walk_frame_cfg.enable,
      regs_walk_mesh_valid,
      regs_walk_eye_buf.valid,
      regs_walk_frame_cfg.active_height
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_log2_q   <= CELL_LOG2_W'(CELL_LOG2_MIN);
      blocks_q      <= COLUMN_W'(1);
      band_count_q  <= '0;
      slice_lines_q <= '0;
    end else if (frame_begin) begin
      cell_log2_q   <= start_cell_log2;
      blocks_q      <= start_blocks;
      band_count_q  <= BAND_CNT_W'(start_height >> 2);
      slice_lines_q <= regs_walk_frame_cfg.slice_lines;
    end
  end

  // ===========================================================================
  // Band and slice position
  // ===========================================================================
  logic [     SLICE_W-1:0] slice_q;
  logic [SLICE_LINE_W-1:0] slice_offset_q;
  logic                    band_advance;
  logic                    band_last_item;
  logic [  SLICE_LINE_W:0] slice_offset_next;

  assign slice_offset_next = {1'b0, slice_offset_q} + (SLICE_LINE_W + 1)'(BAND_LINES);
  assign band_advance = ((state_q == WALK_SKIP) && !rob_walk_abandon
                      && (front_band_q < skip_target_q)) || band_last_item;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_band_q   <= '0;
      slice_q        <= '0;
      slice_offset_q <= '0;
    end else if (frame_begin) begin
      front_band_q   <= '0;
      slice_q        <= '0;
      slice_offset_q <= '0;
    end else if (band_advance) begin
      front_band_q <= front_band_q + BAND_CNT_W'(1);
      if (slice_offset_next >= (SLICE_LINE_W + 1)'(slice_lines_q)) begin
        slice_offset_q <= '0;
        slice_q        <= slice_q + SLICE_W'(1);
      end else begin
        slice_offset_q <= slice_offset_next[SLICE_LINE_W-1:0];
      end
    end
  end

  // Mesh rows and cell offsets of the band's two corner rows
  logic [ BAND_CNT_W-1:0] band_below;
  logic [ BAND_CNT_W-1:0] band_cell_mask;
  logic [  ROW_CNT_W-1:0] row_top_q;
  // The bottom row of the last band is at most the grid's last row, which
  // stays below 2^9, so its top bit is never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  ROW_CNT_W-1:0] row_bottom_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [            3:0] cell_y_top_q;
  logic [            3:0] cell_y_bottom_q;
  logic [CELL_LOG2_W-1:0] band_shift;

  assign band_below = front_band_q + BAND_CNT_W'(1);
  assign band_shift = cell_log2_q - CELL_LOG2_W'(2);
  assign band_cell_mask = (BAND_CNT_W'(1) << band_shift) - BAND_CNT_W'(1);

  // The top row is also the mesh ring's base. A frame that skips to a later
  // band as it begins reaches WALK_NEXT only after the skip, and the old
  // frame's row would meanwhile let the fetch overwrite the rows that band
  // needs, so the row returns to 0 when the frame begins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_top_q       <= '0;
      row_bottom_q    <= '0;
      cell_y_top_q    <= '0;
      cell_y_bottom_q <= '0;
    end else if (frame_begin) begin
      row_top_q <= '0;
    end else if (state_q == WALK_NEXT) begin
      row_top_q       <= ROW_CNT_W'(front_band_q >> band_shift);
      row_bottom_q    <= ROW_CNT_W'(band_below >> band_shift);
      cell_y_top_q    <= 4'(front_band_q & band_cell_mask);
      cell_y_bottom_q <= 4'(band_below & band_cell_mask);
    end
  end

  assign walk_mesh_base_row = row_top_q[ROW_CNT_W-1] ? '1 : row_top_q[MESH_ROW_W-1:0];

  // ===========================================================================
  // Homography selection
  // ===========================================================================
  logic [SLICE_W-1:0] slice_used_q;
  logic               slice_used_valid_q;
  logic               hsel_q;
  logic [        1:0] hbuf_match;
  logic               corner_path_empty;
  logic               drain_done;

  for (genvar index = 0; index < 2; index++) begin : g_hbuf_match
    assign hbuf_match[index] = homography_walk_hbuf[index].valid
                            && (homography_walk_hbuf[index].slice == slice_q);
  end

  // The previous slice's matrix stays claimed until its last corner returns.
  // A new frame releases it at once, since the old frame's corners are dropped.
  assign drain_done = (state_q == WALK_DRAIN) && corner_path_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_used_q       <= '0;
      slice_used_valid_q <= 1'b0;
    end else if (seq_walk_frame_start || seq_walk_early_vsync || frame_begin) begin
      slice_used_valid_q <= 1'b0;
    end else if (drain_done) begin
      slice_used_q       <= slice_q;
      slice_used_valid_q <= 1'b1;
    end
  end

  assign walk_homography_slice = slice_used_q;
  assign walk_homography_slice_valid = slice_used_valid_q;

  // ===========================================================================
  // Band claim
  // ===========================================================================
  logic claim;
  logic rows_ready;

  assign rows_ready = ROW_CNT_W'(mesh_walk_ready_rows) >= row_top_q + ROW_CNT_W'(2);
  assign claim = (state_q == WALK_WAIT) && !walk_hold && rob_walk_buf_free
              && (|hbuf_match) && rows_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hsel_q <= 1'b0;
    end else if (claim) begin
      hsel_q <= !hbuf_match[0];
    end
  end

  // The claim pulse leaves in its decision cycle, so a stop in the next cycle
  // always finds the reorder buffer aware of the claim.
  assign walk_rob_band_start = claim;
  assign walk_rob_band = front_band_q[BAND_W-1:0];


  // ===========================================================================
  // Walk state
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
    end else if (stop_request) begin
      state_q <= WALK_FLUSH;
    end else begin
      case (state_q)
        WALK_FLUSH: begin
          if (flush_exit) begin
            state_q <= frame_pending_q ? WALK_START : skip_pending_q ? WALK_SKIP : WALK_IDLE;
          end
        end
        WALK_START: state_q <= !start_run ? WALK_IDLE : skip_pending_q ? WALK_SKIP : WALK_NEXT;
        WALK_SKIP: begin
          if (front_band_q >= skip_target_q) begin
            state_q <= WALK_NEXT;
          end
        end
        WALK_NEXT: begin
          if (front_band_q >= band_count_q) begin
            state_q <= WALK_DONE;
          end else if (!slice_used_valid_q || (slice_used_q != slice_q)) begin
            state_q <= WALK_DRAIN;
          end else begin
            state_q <= WALK_WAIT;
          end
        end
        WALK_DRAIN: state_q <= drain_done ? WALK_WAIT : WALK_DRAIN;
        WALK_WAIT:  state_q <= claim ? WALK_RUN : WALK_WAIT;
        WALK_RUN:   state_q <= band_last_item ? WALK_NEXT : WALK_RUN;
        default:    state_q <= state_q;
      endcase
    end
  end

  // A vsync halts the old frame's row fetch at once, and the new frame's
  // fetch starts with its own configuration after the flush. A frame that
  // begins in the cycle of the next frame start or an early vsync is stopped
  // at once, so its fetch is not started. The rows would be read again when
  // the walker begins the next frame.
  assign walk_mesh_frame_start = frame_begin || seq_walk_frame_start || seq_walk_early_vsync;
  assign walk_mesh_frame_run = frame_begin && start_run && !seq_walk_frame_start
                            && !seq_walk_early_vsync;

  // ===========================================================================
  // Corner channel issue
  // ===========================================================================
  // Each corner column issues the top corner's three channels, then the
  // bottom corner's, and reads the mesh once per corner.
  logic [       COLUMN_W-1:0] column_q;
  logic [     MESH_COL_W-1:0] cell_column_q;
  logic [                1:0] cell_x_q;
  logic                       corner_row_q;
  logic [                1:0] channel_q;
  logic [COLUMN_CREDIT_W-1:0] column_credit_q;
  logic [        ITEMS_W-1:0] items_q;
  logic                       column_begin;
  logic                       item_issue;
  logic                       item_last_of_column;
  logic                       flushing;
  logic [                1:0] cell_x_mask;

  assign flushing = (state_q == WALK_FLUSH);
  assign cell_x_mask = 2'((3'd1 << (cell_log2_q - CELL_LOG2_W'(CELL_LOG2_MIN))) - 3'd1);
  assign column_begin = !corner_row_q && (channel_q == '0);
  assign item_issue = (state_q == WALK_RUN) && !walk_hold
                   && (items_q < ITEMS_W'(REQ_FIFO_DEPTH))
                   && (!column_begin || (column_credit_q != '0));
  assign item_last_of_column = corner_row_q && (channel_q == 2'(NUM_CHANNELS - 1));
  assign band_last_item = item_issue && item_last_of_column && (column_q == blocks_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q      <= '0;
      cell_column_q <= '0;
      cell_x_q      <= '0;
      corner_row_q  <= 1'b0;
      channel_q     <= '0;
    end else if (claim) begin
      column_q      <= '0;
      cell_column_q <= '0;
      cell_x_q      <= '0;
      corner_row_q  <= 1'b0;
      channel_q     <= '0;
    end else if (item_issue) begin
      if (channel_q == 2'(NUM_CHANNELS - 1)) begin
        channel_q    <= '0;
        corner_row_q <= !corner_row_q;
        if (corner_row_q) begin
          column_q <= column_q + COLUMN_W'(1);
          if (cell_x_q == cell_x_mask) begin
            cell_x_q      <= '0;
            cell_column_q <= cell_column_q + MESH_COL_W'(1);
          end else begin
            cell_x_q <= cell_x_q + 2'd1;
          end
        end
      end else begin
        channel_q <= channel_q + 2'd1;
      end
    end
  end

  assign walk_mesh_rd_en = item_issue && (channel_q == '0);
  assign walk_mesh_rd_row = corner_row_q ? row_bottom_q[MESH_ROW_W-1:0] : row_top_q[MESH_ROW_W-1:0];
  assign walk_mesh_rd_col = cell_column_q;

  // ===========================================================================
  // Direction interpolation
  // ===========================================================================
  logic            dir_valid;
  bat_corner_req_t dir_req;
  logic            dir_busy;

  bat_walk_corner u_corner (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .issue_valid              (item_issue),
      .issue_channel            (channel_q),
      .issue_cell_x             (cell_x_q),
      .issue_cell_y             (corner_row_q ? cell_y_bottom_q : cell_y_top_q),
      .issue_cell_log2          (cell_log2_q),
      .issue_hsel               (hsel_q),
      .mesh_walk_rd_vertex      (mesh_walk_rd_vertex),
      .mesh_walk_rd_vertex_valid(mesh_walk_rd_vertex_valid),
      .corner_valid             (dir_valid),
      .corner_req               (dir_req),
      .busy                     (dir_busy)
  );

  // ===========================================================================
  // Corner request queue
  // ===========================================================================
  // Credits keep every queue of the corner path from overflowing, so the
  // push-side ready flags and counts are read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                req_fifo_ready;
  logic [$clog2(REQ_FIFO_DEPTH+1)-1:0] req_fifo_count;
  logic [  $clog2(COLUMN_DEPTH+1)-1:0] column_fifo_reserved;
  logic [  $clog2(COLUMN_DEPTH+1)-1:0] column_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                req_fifo_valid;
  logic                                req_fifo_pop;
  logic                                vxform_take;
  logic [              INFLIGHT_W-1:0] inflight_q;

  // Queued requests still go out during a flush, so the request valid never
  // falls before its handshake, and their results are dropped on return.
  assign walk_vxform_corner_req_valid = req_fifo_valid;
  assign vxform_take = walk_vxform_corner_req_valid && vxform_walk_corner_req_ready;
  assign req_fifo_pop = vxform_take;

  bat_fifo #(
      .WIDTH($bits(bat_corner_req_t)),
      .DEPTH(REQ_FIFO_DEPTH)
  ) u_req_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dir_valid && !flushing),
      .push_ready(req_fifo_ready),
      .push_data (dir_req),
      .pop_valid (req_fifo_valid),
      .pop_ready (req_fifo_pop),
      .pop_data  (walk_vxform_corner_req),
      .count     (req_fifo_count)
  );

  // Items between issue and the corner transform, bounded by the queue depth.
  // A flush drops items leaving the interpolation pipeline as well.
  logic dir_drop;

  assign dir_drop = dir_valid && flushing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      items_q <= '0;
    end else if (item_issue || req_fifo_pop || dir_drop) begin
      items_q <= items_q + ITEMS_W'(item_issue) - ITEMS_W'(req_fifo_pop) - ITEMS_W'(dir_drop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (vxform_take != vxform_walk_corner_valid) begin
      inflight_q <= vxform_take ? inflight_q + INFLIGHT_W'(1) : inflight_q - INFLIGHT_W'(1);
    end
  end

  assign corner_path_empty = !dir_busy && (items_q == '0) && (inflight_q == '0);

  // ===========================================================================
  // Column assembly
  // ===========================================================================
  // A column's tag enters its queue entry at its first issue and each corner
  // result at its return, and the entry is pushed with the last result.
  bat_walk_column_tag_t       issue_column_tag;
  logic                       column_push;
  logic                       result_row_q;
  logic                 [1:0] result_channel_q;
  logic                       column_fifo_valid;
  bat_walk_column_t           column_fifo_data;
  logic                       column_fifo_pop;
  logic                       interp_column_ready;
  logic                       result_take;

  assign issue_column_tag.first = (column_q == '0);
  assign issue_column_tag.last = (column_q == blocks_q);
  assign issue_column_tag.band = {epoch_q, front_band_q[BAND_W-1:0]};

  assign result_take = vxform_walk_corner_valid && !flushing;
  assign column_push = result_take && result_row_q && (result_channel_q == 2'(NUM_CHANNELS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_row_q     <= 1'b0;
      result_channel_q <= '0;
    end else if (flushing) begin
      result_row_q     <= 1'b0;
      result_channel_q <= '0;
    end else if (result_take) begin
      if (result_channel_q == 2'(NUM_CHANNELS - 1)) begin
        result_channel_q <= '0;
        result_row_q     <= !result_row_q;
      end else begin
        result_channel_q <= result_channel_q + 2'd1;
      end
    end
  end

  bat_walk_column_queue #(
      .DEPTH(COLUMN_DEPTH)
  ) u_column_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flushing),
      .tag_write     (item_issue && column_begin),
      .tag_data      (issue_column_tag),
      .corner_write  (result_take),
      .corner_row    (result_row_q),
      .corner_channel(result_channel_q),
      .corner_data   (vxform_walk_corner),
      .push_valid    (column_push),
      .pop_valid     (column_fifo_valid),
      .pop_ready     (column_fifo_pop),
      .pop_column    (column_fifo_data),
      .count         (column_fifo_count),
      .reserved      (column_fifo_reserved)
  );

  assign column_fifo_pop = interp_column_ready;

  // A column is counted from its first issue until the interpolator takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_credit_q <= COLUMN_CREDIT_W'(COLUMN_DEPTH);
    end else if (flush_done) begin
      column_credit_q <= COLUMN_CREDIT_W'(COLUMN_DEPTH);
    end else if ((item_issue && column_begin) != (column_fifo_pop && !flushing)) begin
      column_credit_q <= (item_issue && column_begin) ? column_credit_q - 1'b1 :
                                                        column_credit_q + 1'b1;
    end
  end

  // ===========================================================================
  // Interpolator
  // ===========================================================================
  logic interp_busy;
  logic band_end;
  logic band_end_epoch;

  bat_walk_interp #(
      .PIX_PER_CLK(PIX_PER_CLK)
  ) u_interp (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_begin   (frame_begin),
      .fade_gain     (regs_walk_frame_cfg.fade_gain[EYE]),
      .buf_width     (regs_walk_eye_buf.width),
      .buf_height    (regs_walk_eye_buf.height),
      .stop          (stop_request),
      .busy          (interp_busy),
      .column_valid  (column_fifo_valid && !flushing),
      .column_ready  (interp_column_ready),
      .column        (column_fifo_data),
      .pair_valid    (walk_tag_valid),
      .pair_ready    (tag_walk_ready),
      .pair          (walk_tag_pair),
      .band_end      (band_end),
      .band_end_epoch(band_end_epoch)
  );

  assign flush_done = flushing && corner_path_empty && !req_fifo_valid && !column_fifo_valid
                   && !interp_busy;

  // ===========================================================================
  // Band ends in flight
  // ===========================================================================
  // Reads have no latency bound, so the work of a frame may still be in
  // flight two frame starts later, when its parity comes round again. A
  // pending frame leaves the flush only once no band end of its parity is
  // in flight, and not while an abandonment is being taken. A restart after
  // an abandonment does not wait.
  bat_walk_band_ends u_band_ends (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .band_end               (band_end),
      .band_end_epoch         (band_end_epoch),
      .filter_walk_write_valid(filter_walk_write_valid),
      .filter_walk_write_last (filter_walk_write_last),
      .filter_walk_write_epoch(filter_walk_write_epoch),
      .epoch                  (epoch_q),
      .clear                  (frame_clear)
  );

  assign flush_exit = flush_done
      && (!frame_pending_q || (frame_clear && !rob_walk_abandon && !abandon_wait_q));

  // ===========================================================================
  // Idle cycles
  // ===========================================================================
  // Bands from the oldest open one up to the next to claim are open. A band
  // closes when its own last group leaves for the tag unit, and a stop closes
  // every open band. Groups of a stopped band may still leave after the
  // flush, so a group closes a band only when its band and epoch match the
  // oldest open one. A frame begins only when its parity has no band end in
  // flight, so a group of the same epoch is of the current frame. A band is
  // left to claim from the start of a rendered frame until its last band is
  // claimed.
  //
  // A restarting abandonment acts here one clock late, from the registered
  // skip target, to keep this logic off the path from the abandon inputs to
  // the walker's outputs.
  logic                  restart_q;
  logic [BAND_CNT_W-1:0] oldest_open_q;
  logic [BAND_CNT_W-1:0] oldest_open_next;
  logic [BAND_CNT_W-1:0] claim_next_q;
  logic [BAND_CNT_W-1:0] claim_next;
  logic                  band_open;
  logic                  band_sent;
  logic                  frame_open_q;
  logic                  work_waiting;

  assign band_open = (oldest_open_q != claim_next_q);
  assign band_sent = walk_tag_valid && tag_walk_ready && walk_tag_pair[0].last_of_band
      && (walk_tag_pair[0].band == oldest_open_q[BAND_W-1:0])
      && (walk_tag_pair[0].epoch == epoch_q) && band_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= abandon_hit && !seq_walk_frame_start && !seq_walk_early_vsync;
    end
  end

  always_comb begin
    claim_next = claim_next_q;
    if (frame_begin) begin
      claim_next = skip_pending_q ? skip_target_q : '0;
    end else if (restart_q) begin
      claim_next = skip_target_q;
    end else if (claim) begin
      claim_next = front_band_q + BAND_CNT_W'(1);
    end

    oldest_open_next = oldest_open_q;
    if (frame_begin || seq_walk_frame_start || seq_walk_early_vsync || restart_q) begin
      oldest_open_next = claim_next;
    end else if (band_sent) begin
      oldest_open_next = oldest_open_q + BAND_CNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_next_q  <= '0;
      oldest_open_q <= '0;
    end else begin
      claim_next_q  <= claim_next;
      oldest_open_q <= oldest_open_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
    end else if (seq_walk_frame_start || seq_walk_early_vsync) begin
      frame_open_q <= 1'b0;
    end else if (frame_begin) begin
      frame_open_q <= start_run;
    end
  end

  assign work_waiting = band_open
                     || (rob_walk_buf_free && frame_open_q && (claim_next_q < band_count_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_regs_idle <= 1'b0;
    end else begin
      walk_regs_idle <= work_waiting && !walk_tag_valid;
    end
  end

endmodule
