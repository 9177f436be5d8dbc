// =============================================================================
// bat_regs_reset_tb.sv: bat_regs netlist leaves reset with known flags
// =============================================================================

`timescale 1ns / 1ps

module bat_regs_reset_tb;
  import bat_pkg::*;

  logic                             clk;
  logic                             rst_n;
  bat_eye_events_t [  NUM_EYES-1:0] eye_events = '0;
  logic            [APB_DATA_W-1:0] apb_prdata;
  logic                             apb_pready;
  logic                             apb_pslverr;
  bat_frame_cfg_t                   regs_frame_cfg;
  bat_slice_cfg_t                   regs_slice_cfg;
  bat_mesh_cfg_t   [  NUM_EYES-1:0] regs_mesh_cfg;
  logic            [  NUM_EYES-1:0] regs_mesh_valid;
  bat_eye_buf_t    [  NUM_EYES-1:0] regs_eye_buf;
  logic                             regs_buffer_changed;
  bat_pose_t                        regs_latched_pose;
  bat_pose_t                        regs_render_pose;
  logic            [    TIME_W-1:0] regs_time;
  logic                             irq;
  logic            [           8:0] flags;

  bat_regs u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .apb_psel                   (1'b0),
      .apb_penable                (1'b0),
      .apb_pwrite                 (1'b0),
      .apb_paddr                  ('0),
      .apb_pwdata                 ('0),
      .apb_pstrb                  ('0),
      .apb_pprot                  ('0),
      .apb_prdata                 (apb_prdata),
      .apb_pready                 (apb_pready),
      .apb_pslverr                (apb_pslverr),
      .seq_regs_frame_start       (1'b0),
      .seq_regs_latch             (1'b0),
      .seq_regs_timing_error      (1'b0),
      .seq_regs_frame_restart     (1'b0),
      .seq_regs_latch_cycles_valid(1'b0),
      .seq_regs_latch_cycles      ('0),
      .seq_regs_line_period       ('0),
      .eye_regs_events            (eye_events),
      .rob_regs_timing_error      ('0),
      .axi_regs_mesh_beat         (1'b0),
      .axi_regs_mesh_error        (1'b0),
      .axi_regs_fill_error_valid  (1'b0),
      .axi_regs_fill_error_addr   ('0),
      .regs_frame_cfg             (regs_frame_cfg),
      .regs_slice_cfg             (regs_slice_cfg),
      .regs_mesh_cfg              (regs_mesh_cfg),
      .regs_mesh_valid            (regs_mesh_valid),
      .regs_eye_buf               (regs_eye_buf),
      .regs_buffer_changed        (regs_buffer_changed),
      .regs_latched_pose          (regs_latched_pose),
      .regs_render_pose           (regs_render_pose),
      .regs_time                  (regs_time),
      .irq                        (irq)
  );

  // Control outputs
  assign flags = {
    apb_pready,
    apb_pslverr,
    regs_frame_cfg.enable,
    regs_mesh_valid,
    regs_eye_buf[1].valid,
    regs_eye_buf[0].valid,
    regs_buffer_changed,
    irq
  };

  bat_gate_reset_check #(
      .WIDTH(9),
      .UNIT ("bat_regs")
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flags(flags)
  );

endmodule
