// =============================================================================
// bat_ram_sp_tile.sv: one ASAP7 one-port RAM macro
// =============================================================================

module bat_ram_sp_tile
  import bat_ram_pkg::*;
#(
    parameter  int MACRO = SP_256X32,
    localparam int DEPTH = SP_DEPTH[MACRO],
    localparam int WIDTH = SP_WIDTH[MACRO],
    localparam int AW    = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             wr_en,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);
  if (MACRO == SP_2048X39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (wr_en),
        .addr_in(addr),
        .wd_in  (wr_data),
        .rd_out (rd_data)
    );
  end else if (MACRO == SP_256X256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (wr_en),
        .addr_in(addr),
        .wd_in  (wr_data),
        .rd_out (rd_data)
    );
  end else if (MACRO == SP_256X32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (wr_en),
        .addr_in(addr),
        .wd_in  (wr_data),
        .rd_out (rd_data)
    );
  end else if (MACRO == SP_256X34) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (wr_en),
        .addr_in(addr),
        .wd_in  (wr_data),
        .rd_out (rd_data)
    );
  end else if (MACRO == SP_128X64) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (wr_en),
        .addr_in(addr),
        .wd_in  (wr_data),
        .rd_out (rd_data)
    );
  end else if (MACRO == SP_64X21) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (wr_en),
        .addr_in(addr),
        .wd_in  (wr_data),
        .rd_out (rd_data)
    );
  end else if (MACRO == SP_64X25) begin : g_64x25
    fakeram7_64x25 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (wr_en),
        .addr_in(addr),
        .wd_in  (wr_data),
        .rd_out (rd_data)
    );
  end else if (MACRO == SP_64X28) begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (wr_en),
        .addr_in(addr),
        .wd_in  (wr_data),
        .rd_out (rd_data)
    );
  end else if (MACRO == SP_64X256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (wr_en),
        .addr_in(addr),
        .wd_in  (wr_data),
        .rd_out (rd_data)
    );
  end else begin : g_bad_macro
    $fatal(1, "bat_ram_sp_tile: no one-port macro %0d in %m", MACRO);
  end

endmodule
