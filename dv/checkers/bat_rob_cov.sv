// =============================================================================
// bat_rob_cov.sv: reorder buffer cover points
// =============================================================================

module bat_rob_cov
  import bat_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input bat_frame_cfg_t              frame_cfg,
    input logic                        seq_rob_early_vsync,
    input logic                        pending_valid_q,
    input logic                        gen_active_q,
    input logic                        gen_black_q,
    input logic           [LINE_W-1:0] gen_line_q
);

  localparam logic [1:0] LAST_LINE = 2'(BAND_LINES - 1);

  // ===========================================================================
  // Early vsync inside a band
  // ===========================================================================
  c_early_vsync_mid_band :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_rob_early_vsync && frame_cfg.enable && (gen_line_q[1:0] != LAST_LINE));

  c_early_vsync_mid_line :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_rob_early_vsync && gen_active_q && !gen_black_q);

  c_early_vsync_line_pending :
  cover property (@(posedge clk) disable iff (!rst_n) seq_rob_early_vsync && pending_valid_q);

endmodule

bind bat_rob bat_rob_cov u_bat_rob_cov (.*);
