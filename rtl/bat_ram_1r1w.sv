// =============================================================================
// bat_ram_1r1w.sv: one-read one-write RAM with write mask
// =============================================================================

module bat_ram_1r1w
  import bat_ram_pkg::*;
#(
    parameter  int DEPTH     = 256,
    parameter  int WIDTH     = 32,
    parameter  int MASK_W    = 1,
    // Keep rd_data from the last read until the next one
    parameter  bit READ_HOLD = 1'b1,
    localparam int AW        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [    AW-1:0] wr_addr,
    input  logic [MASK_W-1:0] wr_mask,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [    AW-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int SEG_W = WIDTH / MASK_W;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if (DEPTH < 1 || WIDTH < 1 || MASK_W < 1) begin : g_bad_size
    $fatal(1, "bat_ram_1r1w: DEPTH, WIDTH and MASK_W must be positive in %m");
  end
  if (SEG_W * MASK_W != WIDTH) begin : g_bad_mask
    $fatal(1, "bat_ram_1r1w: WIDTH must be a multiple of MASK_W in %m");
  end

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      for (int seg = 0; seg < MASK_W; seg++) begin
        if (wr_en && wr_mask[seg]) begin
          mem[wr_addr][seg*SEG_W+:SEG_W] <= wr_data[seg*SEG_W+:SEG_W];
        end
      end
    end

    // Registered read, old data on a same-address write
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end else begin : g_macros

    // =========================================================================
    // Register-file tiles
    // =========================================================================
    localparam int MACRO = rf_pick(DEPTH, WIDTH);
    localparam int TILE_DEPTH = RF_DEPTH[MACRO];
    localparam int TILE_WIDTH = RF_WIDTH[MACRO];
    localparam int TILE_AW = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * TILE_WIDTH;

    // Larger arrays belong on one-port macros in the owning unit
    if (ROWS * COLUMNS > RF_MAX_TILES) begin : g_too_large
      $fatal(
          1,
          "bat_ram_1r1w: %m (%0d x %0d) needs %0d register-file macros, limit %0d",
          DEPTH,
          WIDTH,
          ROWS * COLUMNS,
          RF_MAX_TILES
      );
    end

    logic [ TILE_AW-1:0]               wr_tile_addr;
    logic [ TILE_AW-1:0]               rd_tile_addr;
    logic [   ROW_W-1:0]               wr_row_sel;
    logic [   ROW_W-1:0]               rd_row_sel;
    logic [   ROW_W-1:0]               rd_row_sel_q;
    logic [PADDED_W-1:0]               wr_data_padded;
    logic [PADDED_W-1:0]               wr_mask_bits;
    logic [    ROWS-1:0][PADDED_W-1:0] row_rd_data;
    logic [   WIDTH-1:0]               tile_rd_data;

    if (ROWS > 1) begin : g_rows
      assign wr_tile_addr = wr_addr[TILE_AW-1:0];
      assign rd_tile_addr = rd_addr[TILE_AW-1:0];
      assign wr_row_sel   = ROW_W'(wr_addr >> TILE_AW);
      assign rd_row_sel   = ROW_W'(rd_addr >> TILE_AW);
    end else begin : g_one_row
      assign wr_tile_addr = TILE_AW'(wr_addr);
      assign rd_tile_addr = TILE_AW'(rd_addr);
      assign wr_row_sel   = '0;
      assign rd_row_sel   = '0;
    end

    // Segment mask to bit mask
    always_comb begin
      wr_mask_bits = '0;
      for (int seg = 0; seg < MASK_W; seg++) begin
        wr_mask_bits[seg*SEG_W+:SEG_W] = {SEG_W{wr_mask[seg]}};
      end
    end

    assign wr_data_padded = PADDED_W'(wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en && (wr_row_sel == ROW_W'(row));
      assign row_rd_en = rd_en && (rd_row_sel == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        bat_ram_rf_tile #(
            .MACRO(MACRO)
        ) u_tile (
            .clk    (clk),
            .wr_en  (row_wr_en),
            .wr_addr(wr_tile_addr),
            .wr_mask(wr_mask_bits[column*TILE_WIDTH+:TILE_WIDTH]),
            .wr_data(wr_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_en  (row_rd_en),
            .rd_addr(rd_tile_addr),
            .rd_data(row_rd_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Read select
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_sel_q <= rd_row_sel;
      end
    end

    if (PADDED_W > WIDTH) begin : g_padded
      // Padding bits of the last tile column are not read
      /* verilator lint_off UNUSEDSIGNAL */
      logic [PADDED_W-1:0] rd_data_padded;
      /* verilator lint_on UNUSEDSIGNAL */

      assign rd_data_padded = row_rd_data[rd_row_sel_q];
      assign tile_rd_data   = rd_data_padded[WIDTH-1:0];
    end else begin : g_exact
      assign tile_rd_data = row_rd_data[rd_row_sel_q];
    end

    // The macro output is lost in a cycle without a read
    if (READ_HOLD) begin : g_hold
      logic             read_q;
      logic [WIDTH-1:0] hold_q;

      always_ff @(posedge clk) begin
        read_q <= rd_en;
      end

      always_ff @(posedge clk) begin
        if (read_q) begin
          hold_q <= tile_rd_data;
        end
      end

      assign rd_data = read_q ? tile_rd_data : hold_q;
    end else begin : g_no_hold
      assign rd_data = tile_rd_data;
    end

  end

endmodule
