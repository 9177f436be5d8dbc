// =============================================================================
// bat_seq_tb.sv: sequencer harness with flat configuration inputs
// =============================================================================

module bat_seq_tb
  import bat_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic disp_vsync,
    input logic disp_line_start,

    input logic                    cfg_enable,
    input logic [      LINE_W-1:0] cfg_active_height,
    input logic [FRAME_LINE_W-1:0] cfg_first_active_line,
    input logic [     CYCLE_W-1:0] cfg_frame_lead,
    input logic [             7:0] cfg_slice_lines,
    input logic [     CYCLE_W-1:0] cfg_latch_lead,
    input logic [     CYCLE_W-1:0] cfg_latch_lead0,

    output logic               seq_regs_latch,
    output logic               seq_regs_timing_error,
    output logic               seq_regs_latch_cycles_valid,
    output logic [CYCLE_W-1:0] seq_regs_latch_cycles,
    output logic [CYCLE_W-1:0] seq_regs_line_period,

    input  logic               homography_seq_busy,
    output logic               seq_homography_start,
    output logic [SLICE_W-1:0] seq_homography_slice,

    output logic              seq_frame_start,
    output logic              seq_early_vsync,
    output logic              seq_line_start,
    output logic [LINE_W-1:0] seq_line,
    output logic              seq_line_first,

    input logic              rob_seq_first_beat,
    input logic [LINE_W-1:0] rob_seq_first_beat_line
);

  // The register bank copies the configuration at the frame start
  bat_frame_cfg_t cfg_staged;
  bat_frame_cfg_t cfg_q;

  always_comb begin
    cfg_staged                   = '0;
    cfg_staged.enable            = cfg_enable;
    cfg_staged.active_width      = XPOS_W'(64);
    cfg_staged.active_height     = cfg_active_height;
    cfg_staged.first_active_line = cfg_first_active_line;
    cfg_staged.frame_lead        = cfg_frame_lead;
    cfg_staged.slice_lines       = cfg_slice_lines;
    cfg_staged.latch_lead        = cfg_latch_lead;
    cfg_staged.latch_lead0       = cfg_latch_lead0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else if (seq_frame_start) begin
      cfg_q <= cfg_staged;
    end
  end

  bat_seq u_seq (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .disp_vsync                 (disp_vsync),
      .disp_line_start            (disp_line_start),
      .regs_frame_cfg             (cfg_q),
      .seq_regs_latch             (seq_regs_latch),
      .seq_regs_timing_error      (seq_regs_timing_error),
      .seq_regs_latch_cycles_valid(seq_regs_latch_cycles_valid),
      .seq_regs_latch_cycles      (seq_regs_latch_cycles),
      .seq_regs_line_period       (seq_regs_line_period),
      .homography_seq_busy        (homography_seq_busy),
      .seq_homography_start       (seq_homography_start),
      .seq_homography_slice       (seq_homography_slice),
      .seq_units_frame_start      (seq_frame_start),
      .seq_units_early_vsync      (seq_early_vsync),
      .seq_units_line_start       (seq_line_start),
      .seq_units_line             (seq_line),
      .seq_units_line_first       (seq_line_first),
      .rob_seq_first_beat         (rob_seq_first_beat),
      .rob_seq_first_beat_line    (rob_seq_first_beat_line)
  );

endmodule
