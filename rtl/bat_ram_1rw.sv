// =============================================================================
// bat_ram_1rw.sv: single-port read-first RAM
// =============================================================================

module bat_ram_1rw
  import bat_ram_pkg::*;
#(
    parameter  int DEPTH     = 256,
    parameter  int WIDTH     = 32,
    // Keep rd_data from the last read until the next one
    parameter  bit READ_HOLD = 1'b1,
    localparam int AW        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             wr_en,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);

  if (DEPTH < 1 || WIDTH < 1) begin : g_bad_size
    $fatal(1, "bat_ram_1rw: DEPTH and WIDTH must be positive in %m");
  end

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================
    logic [WIDTH-1:0] mem[DEPTH];

    // A write cycle also returns the old word
    always_ff @(posedge clk) begin
      if (en) begin
        rd_data <= mem[addr];
        if (wr_en) begin
          mem[addr] <= wr_data;
        end
      end
    end

  end else begin : g_macros

    // =========================================================================
    // Macro tiles
    // =========================================================================
    localparam int MACRO = sp_pick(DEPTH, WIDTH);
    localparam int TILE_DEPTH = SP_DEPTH[MACRO];
    localparam int TILE_WIDTH = SP_WIDTH[MACRO];
    localparam int TILE_AW = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * TILE_WIDTH;

    logic [ TILE_AW-1:0]               tile_addr;
    logic [   ROW_W-1:0]               row_sel;
    logic [   ROW_W-1:0]               row_sel_q;
    logic [PADDED_W-1:0]               wr_data_padded;
    logic [    ROWS-1:0][PADDED_W-1:0] row_rd_data;
    logic [   WIDTH-1:0]               tile_rd_data;

    // Row select from the address bits above the tile
    if (ROWS > 1) begin : g_rows
      assign tile_addr = addr[TILE_AW-1:0];
      assign row_sel   = ROW_W'(addr >> TILE_AW);
    end else begin : g_one_row
      assign tile_addr = TILE_AW'(addr);
      assign row_sel   = '0;
    end

    assign wr_data_padded = PADDED_W'(wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = en && (row_sel == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        bat_ram_sp_tile #(
            .MACRO(MACRO)
        ) u_tile (
            .clk    (clk),
            .en     (row_en),
            .wr_en  (wr_en),
            .addr   (tile_addr),
            .wr_data(wr_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_data(row_rd_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // Read select
    always_ff @(posedge clk) begin
      if (en) begin
        row_sel_q <= row_sel;
      end
    end

    if (PADDED_W > WIDTH) begin : g_padded
      // Padding bits of the last tile column are not read
      /* verilator lint_off UNUSEDSIGNAL */
      logic [PADDED_W-1:0] rd_data_padded;
      /* verilator lint_on UNUSEDSIGNAL */

      assign rd_data_padded = row_rd_data[row_sel_q];
      assign tile_rd_data   = rd_data_padded[WIDTH-1:0];
    end else begin : g_exact
      assign tile_rd_data = row_rd_data[row_sel_q];
    end

    // The macro output is lost in a cycle without a read
    if (READ_HOLD) begin : g_hold
      logic             read_q;
      logic [WIDTH-1:0] hold_q;

      always_ff @(posedge clk) begin
        read_q <= en;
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
