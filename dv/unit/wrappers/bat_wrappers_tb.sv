// =============================================================================
// bat_wrappers_tb.sv: harness top for the wrapper unit test
// =============================================================================

module bat_wrappers_tb (
    input logic clk,
    input logic rst_n,

    // One-read one-write RAM
    input  logic        r2_wr_en,
    input  logic [ 5:0] r2_wr_addr,
    input  logic [ 2:0] r2_wr_mask,
    input  logic [23:0] r2_wr_data,
    input  logic        r2_rd_en,
    input  logic [ 5:0] r2_rd_addr,
    output logic [23:0] r2_rd_data,

    // Single-port RAM
    input  logic        r1_en,
    input  logic        r1_wr_en,
    input  logic [ 4:0] r1_addr,
    input  logic [19:0] r1_wr_data,
    output logic [19:0] r1_rd_data,

    // Single-port RAM on macros, 600 x 40 with held output
    input  logic        m1_en,
    input  logic        m1_wr_en,
    input  logic [ 9:0] m1_addr,
    input  logic [39:0] m1_wr_data,
    output logic [39:0] m1_rd_data,

    // Single-port RAM on macros, 300 x 70 without held output
    input  logic        m2_en,
    input  logic        m2_wr_en,
    input  logic [ 8:0] m2_addr,
    input  logic [69:0] m2_wr_data,
    output logic [69:0] m2_rd_data,

    // One-read one-write RAM on register files, 200 x 72
    input  logic        m3_wr_en,
    input  logic [ 7:0] m3_wr_addr,
    input  logic [ 2:0] m3_wr_mask,
    input  logic [71:0] m3_wr_data,
    input  logic        m3_rd_en,
    input  logic [ 7:0] m3_rd_addr,
    output logic [71:0] m3_rd_data,

    // Flop FIFO, 5 x 8
    input  logic       fs_push_valid,
    output logic       fs_push_ready,
    input  logic [7:0] fs_push_data,
    output logic       fs_pop_valid,
    input  logic       fs_pop_ready,
    output logic [7:0] fs_pop_data,
    output logic [2:0] fs_count,

    // RAM FIFO, 40 x 72
    input  logic        fm_push_valid,
    output logic        fm_push_ready,
    input  logic [71:0] fm_push_data,
    output logic        fm_pop_valid,
    input  logic        fm_pop_ready,
    output logic [71:0] fm_pop_data,
    output logic [ 5:0] fm_count,

    // RAM FIFO of odd depth, 37 x 72
    input  logic        fo_push_valid,
    output logic        fo_push_ready,
    input  logic [71:0] fo_push_data,
    output logic        fo_pop_valid,
    input  logic        fo_pop_ready,
    output logic [71:0] fo_pop_data,
    output logic [ 5:0] fo_count,

    // RAM FIFO, 1024 x 300
    input  logic         fb_push_valid,
    output logic         fb_push_ready,
    input  logic [299:0] fb_push_data,
    output logic         fb_pop_valid,
    input  logic         fb_pop_ready,
    output logic [299:0] fb_pop_data,
    output logic [ 10:0] fb_count,
    output logic         fb_stage_load,

    // Reset synchronizer
    input  logic rs_rst_n_async,
    output logic rs_rst_n_sync,

    // Multipliers
    input  logic        mul_en,
    input  logic [33:0] mul_a,
    input  logic [33:0] mul_b,
    output logic [31:0] mul0_product,
    output logic [67:0] mul1_product,
    output logic [67:0] mul2_product,
    output logic [53:0] mul3_product,
    output logic [49:0] mul4_product,
    output logic [34:0] mul5_product,
    output logic [ 7:0] mul6_product,
    output logic [33:0] mul7_product
);

  // ===========================================================================
  // RAMs
  // ===========================================================================
  bat_ram_1r1w #(
      .DEPTH (37),
      .WIDTH (24),
      .MASK_W(3)
  ) u_ram_1r1w (
      .clk    (clk),
      .wr_en  (r2_wr_en),
      .wr_addr(r2_wr_addr),
      .wr_mask(r2_wr_mask),
      .wr_data(r2_wr_data),
      .rd_en  (r2_rd_en),
      .rd_addr(r2_rd_addr),
      .rd_data(r2_rd_data)
  );

  bat_ram_1rw #(
      .DEPTH(20),
      .WIDTH(20)
  ) u_ram_1rw (
      .clk    (clk),
      .en     (r1_en),
      .wr_en  (r1_wr_en),
      .addr   (r1_addr),
      .wr_data(r1_wr_data),
      .rd_data(r1_rd_data)
  );

  bat_ram_1rw #(
      .DEPTH(600),
      .WIDTH(40)
  ) u_macro_1rw_hold (
      .clk    (clk),
      .en     (m1_en),
      .wr_en  (m1_wr_en),
      .addr   (m1_addr),
      .wr_data(m1_wr_data),
      .rd_data(m1_rd_data)
  );

  bat_ram_1rw #(
      .DEPTH    (300),
      .WIDTH    (70),
      .READ_HOLD(1'b0)
  ) u_macro_1rw (
      .clk    (clk),
      .en     (m2_en),
      .wr_en  (m2_wr_en),
      .addr   (m2_addr),
      .wr_data(m2_wr_data),
      .rd_data(m2_rd_data)
  );

  bat_ram_1r1w #(
      .DEPTH (200),
      .WIDTH (72),
      .MASK_W(3)
  ) u_macro_1r1w (
      .clk    (clk),
      .wr_en  (m3_wr_en),
      .wr_addr(m3_wr_addr),
      .wr_mask(m3_wr_mask),
      .wr_data(m3_wr_data),
      .rd_en  (m3_rd_en),
      .rd_addr(m3_rd_addr),
      .rd_data(m3_rd_data)
  );

  // ===========================================================================
  // FIFOs
  // ===========================================================================
  bat_fifo #(
      .WIDTH(8),
      .DEPTH(5)
  ) u_fifo_small (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fs_push_valid),
      .push_ready(fs_push_ready),
      .push_data (fs_push_data),
      .pop_valid (fs_pop_valid),
      .pop_ready (fs_pop_ready),
      .pop_data  (fs_pop_data),
      .count     (fs_count)
  );

  bat_fifo #(
      .WIDTH(72),
      .DEPTH(40)
  ) u_fifo_mid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fm_push_valid),
      .push_ready(fm_push_ready),
      .push_data (fm_push_data),
      .pop_valid (fm_pop_valid),
      .pop_ready (fm_pop_ready),
      .pop_data  (fm_pop_data),
      .count     (fm_count)
  );

  bat_fifo #(
      .WIDTH(72),
      .DEPTH(37)
  ) u_fifo_odd (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fo_push_valid),
      .push_ready(fo_push_ready),
      .push_data (fo_push_data),
      .pop_valid (fo_pop_valid),
      .pop_ready (fo_pop_ready),
      .pop_data  (fo_pop_data),
      .count     (fo_count)
  );

  bat_fifo #(
      .WIDTH(300),
      .DEPTH(1024)
  ) u_fifo_big (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fb_push_valid),
      .push_ready(fb_push_ready),
      .push_data (fb_push_data),
      .pop_valid (fb_pop_valid),
      .pop_ready (fb_pop_ready),
      .pop_data  (fb_pop_data),
      .count     (fb_count)
  );

  // Bank conflicts of the large FIFO, for the test's coverage count
  assign fb_stage_load = u_fifo_big.g_ram.u_banks.stage_load;

  // ===========================================================================
  // Reset synchronizer
  // ===========================================================================
  bat_reset_sync #(
      .STAGES(3)
  ) u_reset_sync (
      .clk        (clk),
      .rst_n_async(rs_rst_n_async),
      .rst_n_sync (rs_rst_n_sync)
  );

  // ===========================================================================
  // Multipliers
  // ===========================================================================
  bat_mul #(
      .A_W(16),
      .B_W(16),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_mul0 (
      .clk    (clk),
      .en     (mul_en),
      .a      (mul_a[15:0]),
      .b      (mul_b[15:0]),
      .product(mul0_product)
  );

  bat_mul #(
      .A_W(34),
      .B_W(34),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_mul1 (
      .clk    (clk),
      .en     (mul_en),
      .a      (mul_a),
      .b      (mul_b),
      .product(mul1_product)
  );

  bat_mul #(
      .A_W(34),
      .B_W(34),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_mul2 (
      .clk    (clk),
      .en     (mul_en),
      .a      (mul_a),
      .b      (mul_b),
      .product(mul2_product)
  );

  bat_mul #(
      .A_W(34),
      .B_W(20),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mul3 (
      .clk    (clk),
      .en     (mul_en),
      .a      (mul_a),
      .b      (mul_b[19:0]),
      .product(mul3_product)
  );

  bat_mul #(
      .A_W(17),
      .B_W(33),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b1)
  ) u_mul4 (
      .clk    (clk),
      .en     (mul_en),
      .a      (mul_a[16:0]),
      .b      (mul_b[32:0]),
      .product(mul4_product)
  );

  bat_mul #(
      .A_W(18),
      .B_W(17),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b1)
  ) u_mul5 (
      .clk    (clk),
      .en     (mul_en),
      .a      (mul_a[17:0]),
      .b      (mul_b[16:0]),
      .product(mul5_product)
  );

  bat_mul #(
      .A_W(5),
      .B_W(3),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_mul6 (
      .clk    (clk),
      .en     (mul_en),
      .a      (mul_a[4:0]),
      .b      (mul_b[2:0]),
      .product(mul6_product)
  );

  bat_mul #(
      .A_W(1),
      .B_W(33),
      .A_SIGNED(1'b1),
      .B_SIGNED(1'b0)
  ) u_mul7 (
      .clk    (clk),
      .en     (mul_en),
      .a      (mul_a[0]),
      .b      (mul_b[32:0]),
      .product(mul7_product)
  );

endmodule
