// =============================================================================
// bat_seq_chk.sv: sequencer pulse, latch and measurement checks
// =============================================================================

module bat_seq_chk
  import bat_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              disp_vsync,
    input logic              seq_units_frame_start,
    input logic              seq_units_early_vsync,
    input logic              seq_regs_latch,
    input logic              homography_seq_busy,
    input logic              seq_homography_start,
    input logic              seq_units_line_start,
    input logic              seq_units_line_first,
    input logic [LINE_W-1:0] seq_units_line,
    input logic              latch_q,
    input logic              hom_start_q,
    input logic [       2:0] measure_count
);

  // ===========================================================================
  // Frame start
  // ===========================================================================
  a_frame_start_follows_vsync :
  assert property (@(posedge clk) disable iff (!rst_n) seq_units_frame_start |-> $past(disp_vsync));

  a_early_with_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_units_early_vsync |-> seq_units_frame_start);

  a_no_latch_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) seq_units_frame_start |-> !seq_regs_latch);

  // ===========================================================================
  // Latch and homography start
  // ===========================================================================
  a_start_follows_latch :
  assert property (@(posedge clk) disable iff (!rst_n) seq_homography_start |-> $past(
      seq_regs_latch
  ));

  a_start_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_homography_start |-> !homography_seq_busy);

  a_latch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_regs_latch |=> !seq_regs_latch ##1 !seq_regs_latch);

  a_latch_flop :
  assert property (@(posedge clk) disable iff (!rst_n) seq_regs_latch == latch_q);

  a_start_flop :
  assert property (@(posedge clk) disable iff (!rst_n) seq_homography_start |-> hom_start_q);

  // ===========================================================================
  // Line events
  // ===========================================================================
  a_first_is_line_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_units_line_first |-> seq_units_line_start && (seq_units_line == '0));

  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_units_line_start && !seq_units_line_first |-> seq_units_line != '0);

  // ===========================================================================
  // Measurement queue
  // ===========================================================================
  a_measure_bound :
  assert property (@(posedge clk) disable iff (!rst_n) measure_count <= 3'd4);

endmodule

bind bat_seq bat_seq_chk u_seq_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .disp_vsync           (disp_vsync),
    .seq_units_frame_start(seq_units_frame_start),
    .seq_units_early_vsync(seq_units_early_vsync),
    .seq_regs_latch       (seq_regs_latch),
    .homography_seq_busy  (homography_seq_busy),
    .seq_homography_start (seq_homography_start),
    .seq_units_line_start (seq_units_line_start),
    .seq_units_line_first (seq_units_line_first),
    .seq_units_line       (seq_units_line),
    .latch_q              (latch_q),
    .hom_start_q          (hom_start_q),
    .measure_count        (measure_count)
);
