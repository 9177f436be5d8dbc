// =============================================================================
// bat_regs_cov.sv: register bank cover points
// =============================================================================

module bat_regs_cov
  import bat_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          seq_regs_frame_start,
    input bat_frame_cfg_t                regs_frame_cfg,
    input logic           [NUM_EYES-1:0] write_mesh_swap,
    input logic           [NUM_EYES-1:0] regs_mesh_valid
);

  // ===========================================================================
  // Mesh swap requests
  // ===========================================================================
  c_mesh_swap_mid_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_frame_cfg.enable && ((write_mesh_swap & regs_mesh_valid) != '0) && !seq_regs_frame_start);

  c_mesh_swap_at_frame_start :
  cover property (@(posedge clk) disable iff (!rst_n)
    (write_mesh_swap != '0) && seq_regs_frame_start);

endmodule

bind bat_regs bat_regs_cov u_bat_regs_cov (.*);
