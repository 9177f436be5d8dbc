// =============================================================================
// bat_mesh.sv: mesh row fetch and four-row vertex ring
// =============================================================================

module bat_mesh
  import bat_pkg::*;
#(
    parameter int MAX_WIDTH = 2880
) (
    input logic clk,
    input logic rst_n,

    // Register bank levels, only the frame size is used from frame_cfg
    /* verilator lint_off UNUSEDSIGNAL */
    input bat_frame_cfg_t frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input bat_mesh_cfg_t  mesh_cfg,

    // Walker control
    input  logic                  walk_mesh_frame_start,
    input  logic                  walk_mesh_frame_run,
    input  logic [MESH_ROW_W-1:0] walk_mesh_base_row,
    output logic [MESH_ROW_W-1:0] mesh_walk_ready_rows,

    // Vertex reads, data one cycle later
    input  logic                                          walk_mesh_rd_en,
    // A row maps to its ring slot by its two low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [MESH_ROW_W-1:0]                         walk_mesh_rd_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [MESH_COL_W-1:0]                         walk_mesh_rd_col,
    output logic [           1:0][1:0][MESH_VERTEX_W-1:0] mesh_walk_rd_vertex,
    output logic [           1:0][1:0]                    mesh_walk_rd_vertex_valid,

    // Mesh fetch
    output logic           mesh_axi_req_valid,
    input  logic           axi_mesh_req_ready,
    output bat_mesh_req_t  mesh_axi_req,
    input  logic           axi_mesh_beat_valid,
    input  bat_mesh_beat_t axi_mesh_beat
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int MAX_COLUMNS = MAX_WIDTH / BLOCK_WIDTH + 1;
  localparam int RING_ENTRIES = (MAX_COLUMNS + MESH_VERT_PER_BEAT - 1) / MESH_VERT_PER_BEAT;
  localparam int ENTRY_AW = $clog2(RING_ENTRIES);
  localparam int RECORD_W = MESH_VERTEX_W + 1;  // valid and payload
  localparam int BANK_W = 2 * RECORD_W;  // two columns of one parity
  localparam int ROW_CNT_W = MESH_ROW_W + 1;
  localparam int BEATS_W = MESH_BEAT_W + 1;
  localparam int OUTSTANDING_W = 10;
  localparam int BURST_MAX = 16;
  localparam int PAGE_BEATS = 64;  // 4 KB of 64-byte beats
  localparam int CELL_LOG2_MIN = 4;
  localparam logic [XPOS_W-1:0] WIDTH_LIMIT = XPOS_W'(MAX_WIDTH);
  localparam logic [LINE_W-1:0] HEIGHT_LIMIT = LINE_W'(MAX_HEIGHT);

  typedef enum logic [2:0] {
    MESH_IDLE,
    MESH_SETUP_CELLS,
    MESH_SETUP_COUNTS,
    MESH_DRAIN,
    MESH_FETCH
  } mesh_state_e;

  mesh_state_e                                     state_q;

  // Frame geometry
  logic          [               2:0]              cell_log2_q;
  logic          [        XPOS_W-1:0]              width_q;
  logic          [        LINE_W-1:0]              height_q;
  logic          [    AXI_ADDR_W-1:0]              base_q;
  logic          [              23:0]              stride_q;
  logic          [        XPOS_W-1:0]              width_cells_q;
  logic          [     ROW_CNT_W-1:0]              height_cells_q;
  logic          [       BEATS_W-1:0]              beats_per_row_q;
  logic          [     ROW_CNT_W-1:0]              rows_total_q;

  // Fetch position
  logic          [     ROW_CNT_W-1:0]              fetch_row_q;
  logic          [       BEATS_W-1:0]              fetch_beat_q;
  logic          [    AXI_ADDR_W-1:0]              fetch_addr_q;
  logic          [    AXI_ADDR_W-1:0]              row_addr_q;
  logic          [ OUTSTANDING_W-1:0]              outstanding_q;
  logic          [     ROW_CNT_W-1:0]              ready_rows_q;
  logic          [MESH_RING_ROWS-1:0][BEATS_W-1:0] slot_beats_q;

  // Request register
  logic                                            req_valid_q;
  bat_mesh_req_t                                   req_q;
  logic                                            req_fire;
  logic          [       BEATS_W-1:0]              req_beats;

  // ===========================================================================
  // Frame setup
  // ===========================================================================
  logic          [               2:0]              start_cell_log2;
  logic          [        XPOS_W-1:0]              start_width;
  logic          [        LINE_W-1:0]              start_height;
  logic          [        XPOS_W-1:0]              cell_mask_width;
  logic          [        LINE_W-1:0]              cell_mask_height;

  always_comb begin
    start_cell_log2 = 3'(CELL_LOG2_MIN) + ((mesh_cfg.cell_log2_sel == 2'd3) ? 3'd2 :
                                            3'(mesh_cfg.cell_log2_sel));
    start_width = (frame_cfg.active_width > WIDTH_LIMIT) ? WIDTH_LIMIT : frame_cfg.active_width;
    start_height    = (frame_cfg.active_height > HEIGHT_LIMIT) ? HEIGHT_LIMIT :
                      frame_cfg.active_height;
  end

  assign cell_mask_width  = (XPOS_W'(1) << cell_log2_q) - XPOS_W'(1);
  assign cell_mask_height = (LINE_W'(1) << cell_log2_q) - LINE_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_log2_q <= 3'(CELL_LOG2_MIN);
      width_q     <= '0;
      height_q    <= '0;
      base_q      <= '0;
      stride_q    <= '0;
    end else if (walk_mesh_frame_start) begin
      cell_log2_q <= start_cell_log2;
      width_q     <= start_width;
      height_q    <= start_height;
      base_q      <= mesh_cfg.base;
      stride_q    <= mesh_cfg.stride;
    end
  end

  // Cells are rounded up, the grid has one more vertex than cells per axis
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_cells_q  <= '0;
      height_cells_q <= '0;
    end else if (state_q == MESH_SETUP_CELLS) begin
      width_cells_q  <= (width_q + cell_mask_width) >> cell_log2_q;
      height_cells_q <= ROW_CNT_W'((height_q + cell_mask_height) >> cell_log2_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_per_row_q <= '0;
      rows_total_q    <= '0;
    end else if (state_q == MESH_SETUP_COUNTS) begin
      beats_per_row_q <= BEATS_W'((width_cells_q + XPOS_W'(MESH_VERT_PER_BEAT)) >> 2);
      rows_total_q    <= height_cells_q + ROW_CNT_W'(1);
    end
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================
  logic fetch_enter;

  assign fetch_enter = (state_q == MESH_DRAIN) && (outstanding_q == '0) && !req_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MESH_IDLE;
    end else if (walk_mesh_frame_start) begin
      state_q <= walk_mesh_frame_run ? MESH_SETUP_CELLS : MESH_IDLE;
    end else begin
      case (state_q)
        MESH_SETUP_CELLS:  state_q <= MESH_SETUP_COUNTS;
        MESH_SETUP_COUNTS: state_q <= MESH_DRAIN;
        MESH_DRAIN:        state_q <= fetch_enter ? MESH_FETCH : MESH_DRAIN;
        default:           state_q <= state_q;
      endcase
    end
  end

  // ===========================================================================
  // Request issue
  // ===========================================================================
  logic [ROW_CNT_W-1:0] base_row_ext;
  logic                 row_allowed;
  logic                 req_load;
  logic [  BEATS_W-1:0] beats_left;
  logic [  BEATS_W-1:0] beats_to_page;
  logic [  BEATS_W-1:0] burst_beats;
  logic                 burst_row_first;
  logic                 burst_row_last;

  assign base_row_ext = ROW_CNT_W'(walk_mesh_base_row);

  // A ring slot is reused only after the walker has left its row and that
  // row has fully arrived, so a late beat never lands in the next row.
  assign row_allowed = (fetch_row_q < rows_total_q)
                    && (fetch_row_q < base_row_ext + ROW_CNT_W'(MESH_RING_ROWS))
                    && (fetch_row_q < ready_rows_q + ROW_CNT_W'(MESH_RING_ROWS));

  // The fetch position names the burst after the one in the request
  // register, so the next burst is loaded in the cycle the current one is
  // taken and requests can go out in consecutive cycles.
  assign req_load = (state_q == MESH_FETCH) && row_allowed && !walk_mesh_frame_start
                 && (!req_valid_q || axi_mesh_req_ready);

  assign beats_left = beats_per_row_q - fetch_beat_q;
  assign beats_to_page = BEATS_W'(PAGE_BEATS) - BEATS_W'(fetch_addr_q[11:6]);

  always_comb begin
    burst_beats = BEATS_W'(BURST_MAX);
    if (beats_left < burst_beats) begin
      burst_beats = beats_left;
    end
    if (beats_to_page < burst_beats) begin
      burst_beats = beats_to_page;
    end
  end

  assign burst_row_first = (fetch_beat_q == '0);
  assign burst_row_last  = (burst_beats == beats_left);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_q.addr       <= fetch_addr_q;
      req_q.len        <= burst_beats - BEATS_W'(1);
      req_q.ring_slot  <= fetch_row_q[1:0];
      req_q.first_beat <= MESH_BEAT_W'(fetch_beat_q);
    end
  end

  assign mesh_axi_req_valid = req_valid_q;
  assign mesh_axi_req = req_q;
  assign req_fire = req_valid_q && axi_mesh_req_ready;
  assign req_beats = req_q.len + BEATS_W'(1);

  // ===========================================================================
  // Fetch position
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_row_q  <= '0;
      fetch_beat_q <= '0;
      fetch_addr_q <= '0;
      row_addr_q   <= '0;
    end else if (fetch_enter) begin
      fetch_row_q  <= '0;
      fetch_beat_q <= '0;
      fetch_addr_q <= base_q;
      row_addr_q   <= base_q;
    end else if (req_load) begin
      if (burst_row_last) begin
        fetch_row_q  <= fetch_row_q + ROW_CNT_W'(1);
        fetch_beat_q <= '0;
        fetch_addr_q <= row_addr_q + AXI_ADDR_W'(stride_q);
        row_addr_q   <= row_addr_q + AXI_ADDR_W'(stride_q);
      end else begin
        fetch_beat_q <= fetch_beat_q + burst_beats;
        fetch_addr_q <= fetch_addr_q + (AXI_ADDR_W'(burst_beats) << 6);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (req_fire || axi_mesh_beat_valid) begin
      outstanding_q <= outstanding_q + (req_fire ? OUTSTANDING_W'(req_beats) : '0)
                     - OUTSTANDING_W'(axi_mesh_beat_valid);
    end
  end

  // ===========================================================================
  // Row arrival
  // ===========================================================================
  logic [1:0] ready_slot;
  logic       ready_row_started;
  logic       ready_advance;

  // A slot's count is cleared when the first burst of its next row is loaded,
  // which row_allowed permits only once the slot's previous row is ready.
  for (genvar slot = 0; slot < MESH_RING_ROWS; slot++) begin : g_slot_beats
    logic slot_clear;
    logic slot_count;

    assign slot_clear = req_load && burst_row_first && (fetch_row_q[1:0] == 2'(slot));
    assign slot_count = axi_mesh_beat_valid && (state_q == MESH_FETCH)
                     && (axi_mesh_beat.ring_slot == 2'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_beats_q[slot] <= '0;
      end else if (slot_clear) begin
        slot_beats_q[slot] <= '0;
      end else if (slot_count) begin
        slot_beats_q[slot] <= slot_beats_q[slot] + BEATS_W'(1);
      end
    end
  end

  assign ready_slot = ready_rows_q[1:0];
  assign ready_row_started = (ready_rows_q < fetch_row_q)
                          || ((ready_rows_q == fetch_row_q) && (fetch_beat_q != '0));
  assign ready_advance = (state_q == MESH_FETCH) && ready_row_started
                      && (slot_beats_q[ready_slot] == beats_per_row_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_rows_q <= '0;
    end else if (walk_mesh_frame_start) begin
      ready_rows_q <= '0;
    end else if (ready_advance) begin
      ready_rows_q <= ready_rows_q + ROW_CNT_W'(1);
    end
  end

  assign mesh_walk_ready_rows = ready_rows_q[ROW_CNT_W-1] ? '1 : ready_rows_q[MESH_ROW_W-1:0];

  // ===========================================================================
  // Vertex ring
  // ===========================================================================
  // Each row slot has an even and an odd column bank, and an entry holds the
  // two columns of one parity that share a beat, so one beat writes one entry
  // of each bank and any two neighbouring columns read from different banks.
  logic [        BANK_W-1:0]             beat_even_record;
  logic [        BANK_W-1:0]             beat_odd_record;
  logic                                  beat_vertex_valid;
  logic [               1:0]             read_slot;
  logic [               1:0]             read_slot_next;
  logic [    MESH_COL_W-1:0]             read_col_next;
  logic [    MESH_COL_W-1:0]             read_col_even;
  logic [    MESH_COL_W-1:0]             read_col_odd;
  logic [MESH_RING_ROWS-1:0][BANK_W-1:0] bank_even_data;
  logic [MESH_RING_ROWS-1:0][BANK_W-1:0] bank_odd_data;

  assign beat_vertex_valid = !axi_mesh_beat.error;

  always_comb begin
    beat_even_record = {
      beat_vertex_valid,
      axi_mesh_beat.data[2*MESH_RECORD_B*8+:MESH_VERTEX_W],
      beat_vertex_valid,
      axi_mesh_beat.data[0+:MESH_VERTEX_W]
    };
    beat_odd_record = {
      beat_vertex_valid,
      axi_mesh_beat.data[3*MESH_RECORD_B*8+:MESH_VERTEX_W],
      beat_vertex_valid,
      axi_mesh_beat.data[1*MESH_RECORD_B*8+:MESH_VERTEX_W]
    };
  end

  assign read_slot = walk_mesh_rd_row[1:0];
  assign read_slot_next = walk_mesh_rd_row[1:0] + 2'd1;
  assign read_col_next = walk_mesh_rd_col + MESH_COL_W'(1);
  assign read_col_even = walk_mesh_rd_col[0] ? read_col_next : walk_mesh_rd_col;
  assign read_col_odd = walk_mesh_rd_col[0] ? walk_mesh_rd_col : read_col_next;

  // Each bank is a one-port RAM. A beat write keeps the port, because beats
  // cannot wait. The slot being written holds a row that has not fully
  // arrived, so a read that loses its port is of a row the walker does not
  // use yet.
  for (genvar slot = 0; slot < MESH_RING_ROWS; slot++) begin : g_ring
    logic                slot_write;
    logic                slot_read;
    logic [ENTRY_AW-1:0] write_entry;
    logic [ENTRY_AW-1:0] even_addr;
    logic [ENTRY_AW-1:0] odd_addr;

    assign slot_write = axi_mesh_beat_valid && (axi_mesh_beat.ring_slot == 2'(slot));
    assign slot_read = walk_mesh_rd_en && ((read_slot == 2'(slot)) || (read_slot_next == 2'(slot)));
    assign write_entry = ENTRY_AW'(axi_mesh_beat.beat);
    assign even_addr = slot_write ? write_entry : ENTRY_AW'(read_col_even >> 2);
    assign odd_addr = slot_write ? write_entry : ENTRY_AW'(read_col_odd >> 2);

    bat_ram_1rw #(
        .DEPTH    (RING_ENTRIES),
        .WIDTH    (BANK_W),
        .READ_HOLD(1'b0)
    ) u_bank_even (
        .clk    (clk),
        .en     (slot_write || slot_read),
        .wr_en  (slot_write),
        .addr   (even_addr),
        .wr_data(beat_even_record),
        .rd_data(bank_even_data[slot])
    );

    bat_ram_1rw #(
        .DEPTH    (RING_ENTRIES),
        .WIDTH    (BANK_W),
        .READ_HOLD(1'b0)
    ) u_bank_odd (
        .clk    (clk),
        .en     (slot_write || slot_read),
        .wr_en  (slot_write),
        .addr   (odd_addr),
        .wr_data(beat_odd_record),
        .rd_data(bank_odd_data[slot])
    );
  end

  // ===========================================================================
  // Read select
  // ===========================================================================
  logic [1:0] read_slot_q;
  logic [1:0] read_slot_next_q;
  logic       read_col_odd_first_q;
  logic       read_even_high_q;
  logic       read_odd_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_q          <= '0;
      read_slot_next_q     <= '0;
      read_col_odd_first_q <= 1'b0;
      read_even_high_q     <= 1'b0;
      read_odd_high_q      <= 1'b0;
    end else if (walk_mesh_rd_en) begin
      read_slot_q          <= read_slot;
      read_slot_next_q     <= read_slot_next;
      read_col_odd_first_q <= walk_mesh_rd_col[0];
      read_even_high_q     <= read_col_even[1];
      read_odd_high_q      <= read_col_odd[1];
    end
  end

  logic                               read_q;
  logic [1:0][1:0][MESH_VERTEX_W-1:0] read_vertex;
  logic [1:0][1:0]                    read_vertex_valid;
  logic [1:0][1:0][MESH_VERTEX_W-1:0] hold_vertex_q;
  logic [1:0][1:0]                    hold_vertex_valid_q;

  always_comb begin
    logic [1:0][BANK_W-1:0] row_even;
    logic [1:0][BANK_W-1:0] row_odd;
    logic [RECORD_W-1:0] even_record;
    logic [RECORD_W-1:0] odd_record;

    row_even[0] = bank_even_data[read_slot_q];
    row_odd[0]  = bank_odd_data[read_slot_q];
    row_even[1] = bank_even_data[read_slot_next_q];
    row_odd[1]  = bank_odd_data[read_slot_next_q];

    for (int row = 0; row < 2; row++) begin
      even_record = read_even_high_q ? row_even[row][RECORD_W+:RECORD_W] :
                                       row_even[row][0+:RECORD_W];
      odd_record = read_odd_high_q ? row_odd[row][RECORD_W+:RECORD_W] : row_odd[row][0+:RECORD_W];
      if (read_col_odd_first_q) begin
        read_vertex[row][0]       = odd_record[MESH_VERTEX_W-1:0];
        read_vertex_valid[row][0] = odd_record[MESH_VERTEX_W];
        read_vertex[row][1]       = even_record[MESH_VERTEX_W-1:0];
        read_vertex_valid[row][1] = even_record[MESH_VERTEX_W];
      end else begin
        read_vertex[row][0]       = even_record[MESH_VERTEX_W-1:0];
        read_vertex_valid[row][0] = even_record[MESH_VERTEX_W];
        read_vertex[row][1]       = odd_record[MESH_VERTEX_W-1:0];
        read_vertex_valid[row][1] = odd_record[MESH_VERTEX_W];
      end
    end
  end

  // The walker uses a read over several cycles, and the RAM output lasts one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= walk_mesh_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      hold_vertex_q <= read_vertex;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_vertex_valid_q <= '0;
    end else if (read_q) begin
      hold_vertex_valid_q <= read_vertex_valid;
    end
  end

  assign mesh_walk_rd_vertex       = read_q ? read_vertex : hold_vertex_q;
  assign mesh_walk_rd_vertex_valid = read_q ? read_vertex_valid : hold_vertex_valid_q;

endmodule
