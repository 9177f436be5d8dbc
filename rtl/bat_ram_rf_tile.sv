// =============================================================================
// bat_ram_rf_tile.sv: one ASAP7 register-file macro
// =============================================================================

module bat_ram_rf_tile
  import bat_ram_pkg::*;
#(
    parameter  int MACRO = RF_64X64,
    localparam int DEPTH = RF_DEPTH[MACRO],
    localparam int WIDTH = RF_WIDTH[MACRO],
    localparam int AW    = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [   AW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_mask,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);
  if (MACRO == RF_128X64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data),
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (wr_mask)
    );
  end else if (MACRO == RF_64X64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data),
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (wr_mask)
    );
  end else if (MACRO == RF_32X46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (rd_addr),
        .rdata_out(rd_data),
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (wr_addr),
        .wdata_in (wr_data),
        .wmask_in (wr_mask)
    );
  end else begin : g_bad_macro
    $fatal(1, "bat_ram_rf_tile: no register-file macro %0d in %m", MACRO);
  end

endmodule
