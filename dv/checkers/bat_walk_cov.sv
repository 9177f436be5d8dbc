// =============================================================================
// bat_walk_cov.sv: band walker cover points
// =============================================================================

module bat_walk_cov (
    input logic clk,
    input logic rst_n,
    input logic seq_walk_early_vsync,
    input logic rob_walk_abandon,
    input logic walk_tag_valid,
    input logic flush_done,
    input logic frame_pending_q,
    input logic frame_clear
);

  // ===========================================================================
  // Band cut short
  // ===========================================================================
  c_early_vsync_walking :
  cover property (@(posedge clk) disable iff (!rst_n) seq_walk_early_vsync && walk_tag_valid);

  c_abandon_walking :
  cover property (@(posedge clk) disable iff (!rst_n) rob_walk_abandon && walk_tag_valid);

  // ===========================================================================
  // Frame start held back
  // ===========================================================================
  // The flush is over, and band ends of the new frame's parity are still in
  // flight
  c_frame_waits_for_writes :
  cover property (@(posedge clk) disable iff (!rst_n)
    flush_done && frame_pending_q && !frame_clear);

endmodule

bind bat_walk bat_walk_cov u_bat_walk_cov (.*);
