// =============================================================================
// bat_seq_reset_tb.sv: bat_seq netlist leaves reset with known flags
// =============================================================================

`timescale 1ns / 1ps

module bat_seq_reset_tb;
  import bat_pkg::*;

  logic                         clk;
  logic                         rst_n;
  bat_frame_cfg_t               regs_frame_cfg = '0;
  logic                         seq_regs_latch;
  logic                         seq_regs_timing_error;
  logic                         seq_regs_latch_cycles_valid;
  logic           [CYCLE_W-1:0] seq_regs_latch_cycles;
  logic           [CYCLE_W-1:0] seq_regs_line_period;
  logic                         seq_homography_start;
  logic           [SLICE_W-1:0] seq_homography_slice;
  logic                         seq_units_frame_start;
  logic                         seq_units_early_vsync;
  logic                         seq_units_line_start;
  logic           [ LINE_W-1:0] seq_units_line;
  logic                         seq_units_line_first;
  logic           [        7:0] flags;

  bat_seq u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .disp_vsync                 (1'b0),
      .disp_line_start            (1'b0),
      .regs_frame_cfg             (regs_frame_cfg),
      .seq_regs_latch             (seq_regs_latch),
      .seq_regs_timing_error      (seq_regs_timing_error),
      .seq_regs_latch_cycles_valid(seq_regs_latch_cycles_valid),
      .seq_regs_latch_cycles      (seq_regs_latch_cycles),
      .seq_regs_line_period       (seq_regs_line_period),
      .homography_seq_busy        (1'b0),
      .seq_homography_start       (seq_homography_start),
      .seq_homography_slice       (seq_homography_slice),
      .seq_units_frame_start      (seq_units_frame_start),
      .seq_units_early_vsync      (seq_units_early_vsync),
      .seq_units_line_start       (seq_units_line_start),
      .seq_units_line             (seq_units_line),
      .seq_units_line_first       (seq_units_line_first),
      .rob_seq_first_beat         (1'b0),
      .rob_seq_first_beat_line    ('0)
  );

  // Control outputs
  assign flags = {
    seq_regs_latch,
    seq_regs_timing_error,
    seq_regs_latch_cycles_valid,
    seq_homography_start,
    seq_units_frame_start,
    seq_units_early_vsync,
    seq_units_line_start,
    seq_units_line_first
  };

  bat_gate_reset_check #(
      .WIDTH(8),
      .UNIT ("bat_seq")
  ) u_check (
      .clk  (clk),
      .rst_n(rst_n),
      .flags(flags)
  );

endmodule
