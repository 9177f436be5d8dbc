// =============================================================================
// bat_rob_reset_tb.sv: bat_rob netlist leaves reset with known flags
// =============================================================================

`timescale 1ns / 1ps

module bat_rob_reset_tb;
  import bat_pkg::*;

  localparam int PIX_PER_CLK = 2;

  logic                                     clk;
  logic                                     rst_n;
  bat_frame_cfg_t                           frame_cfg = '0;
  bat_eye_buf_t                             eye_buf = '0;
  bat_rob_write_t                           filter_rob_write = '0;
  logic                                     rob_walk_buf_free;
  logic                                     rob_walk_abandon;
  logic           [             BAND_W-1:0] rob_walk_abandon_band;
  logic                                     rob_walk_abandon_keep;
  logic           [PIXEL_W*PIX_PER_CLK-1:0] vid_tdata;
  logic                                     vid_tvalid;
  logic                                     vid_tuser;
  logic                                     vid_tlast;
  logic                                     rob_seq_first_beat;
  logic           [             LINE_W-1:0] rob_seq_first_beat_line;
  logic                                     rob_regs_timing_error;
  logic                                     rob_regs_underflow_line;
  logic                                     rob_regs_band_abandoned;
  logic                                     rob_regs_line_sent;
  logic           [                   10:0] flags;

  bat_rob u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_rob_frame_cfg     (frame_cfg),
      .regs_rob_eye_buf       (eye_buf),
      .seq_rob_frame_start    (1'b0),
      .seq_rob_early_vsync    (1'b0),
      .seq_rob_line_start     (1'b0),
      .seq_rob_line           ('0),
      .filter_rob_write_valid (1'b0),
      .filter_rob_write       (filter_rob_write),
      .walk_rob_band_start    (1'b0),
      .walk_rob_band          ('0),
      .rob_walk_buf_free      (rob_walk_buf_free),
      .rob_walk_abandon       (rob_walk_abandon),
      .rob_walk_abandon_band  (rob_walk_abandon_band),
      .rob_walk_abandon_keep  (rob_walk_abandon_keep),
      .vid_tdata              (vid_tdata),
      .vid_tvalid             (vid_tvalid),
      .vid_tready             (1'b1),
      .vid_tuser              (vid_tuser),
      .vid_tlast              (vid_tlast),
      .rob_seq_first_beat     (rob_seq_first_beat),
      .rob_seq_first_beat_line(rob_seq_first_beat_line),
      .rob_regs_timing_error  (rob_regs_timing_error),
      .rob_regs_underflow_line(rob_regs_underflow_line),
      .rob_regs_band_abandoned(rob_regs_band_abandoned),
      .rob_regs_line_sent     (rob_regs_line_sent)
  );

  // Control outputs
  assign flags = {
    rob_walk_buf_free,
    rob_walk_abandon,
    rob_walk_abandon_keep,
    vid_tvalid,
    vid_tuser,
    vid_tlast,
    rob_seq_first_beat,
    rob_regs_timing_error,
    rob_regs_underflow_line,
    rob_regs_band_abandoned,
    rob_regs_line_sent
  };

  bat_gate_reset_check #(
      .WIDTH(11),
      .UNIT ("bat_rob")
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flags(flags)
  );

endmodule
