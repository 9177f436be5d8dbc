// =============================================================================
// bat_walk_cov.sv: band walker cover points
// =============================================================================

module bat_walk_cov (
    input logic clk,
    input logic rst_n,
    input logic seq_walk_early_vsync,
    input logic rob_walk_abandon,
    input logic walk_tag_valid
);

  // ===========================================================================
  // Band cut short
  // ===========================================================================
  c_early_vsync_walking :
  cover property (@(posedge clk) disable iff (!rst_n) seq_walk_early_vsync && walk_tag_valid);

  c_abandon_walking :
  cover property (@(posedge clk) disable iff (!rst_n) rob_walk_abandon && walk_tag_valid);

endmodule

bind bat_walk bat_walk_cov u_bat_walk_cov (.*);
