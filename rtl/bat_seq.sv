// =============================================================================
// bat_seq.sv: display timing, frame start and slice latch
// =============================================================================

module bat_seq
  import bat_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Display controller
    input logic disp_vsync,
    input logic disp_line_start,

    // Frame configuration in effect
    input bat_frame_cfg_t regs_frame_cfg,

    // Register bank
    output logic               seq_regs_latch,
    output logic               seq_regs_timing_error,
    output logic               seq_regs_latch_cycles_valid,
    output logic [CYCLE_W-1:0] seq_regs_latch_cycles,
    output logic [CYCLE_W-1:0] seq_regs_line_period,

    // Homography
    input  logic               homography_seq_busy,
    output logic               seq_homography_start,
    output logic [SLICE_W-1:0] seq_homography_slice,

    // Frame and line events to the register bank and both eyes
    output logic              seq_units_frame_start,
    output logic              seq_units_early_vsync,
    output logic              seq_units_line_start,
    output logic [LINE_W-1:0] seq_units_line,
    output logic              seq_units_line_first,

    // First beat of an active line on the left-eye stream
    input logic              rob_seq_first_beat,
    input logic [LINE_W-1:0] rob_seq_first_beat_line
);

  // Latch points count from the vsync at the port, one cycle before the frame
  // start. The earliest is nine cycles after it, the time the first target
  // takes through the multipliers and the clamp stages.
  localparam int LATCH_MIN_CYCLES = 9;
  localparam int LATCH_EARLY_CYCLES = 2;
  localparam int OFFSET_W = 33;
  localparam int DIFF_W = OFFSET_W + 1;
  localparam int MEASURE_DEPTH = 4;
  localparam int FIRST_LINE_W = LINE_W + 1;
  localparam int MUL_WAIT = MUL_LATENCY + 1;

  typedef logic [CYCLE_W-1:0] cycle_t;

  function automatic cycle_t saturate_increment(cycle_t value);
    return (value == '1) ? value : value + CYCLE_W'(1);
  endfunction

  // ===========================================================================
  // Display pulses
  // ===========================================================================
  logic vsync_s1_q;
  logic line_start_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vsync_s1_q      <= 1'b0;
      line_start_s1_q <= 1'b0;
    end else begin
      vsync_s1_q      <= disp_vsync;
      line_start_s1_q <= disp_vsync || disp_line_start;
    end
  end

  logic frame_start;

  assign frame_start = vsync_s1_q;

  // ===========================================================================
  // Line period
  // ===========================================================================
  cycle_t line_cycles_q;
  cycle_t line_period_q;
  logic   line_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_cycles_q <= '0;
      line_period_q <= '0;
      line_seen_q   <= 1'b0;
    end else if (line_start_s1_q) begin
      line_cycles_q <= CYCLE_W'(1);
      line_seen_q   <= 1'b1;
      if (line_seen_q) begin
        line_period_q <= line_cycles_q;
      end
    end else begin
      line_cycles_q <= saturate_increment(line_cycles_q);
    end
  end

  assign seq_regs_line_period = line_period_q;

  // Width and the per-eye fields serve other units
  logic unused_cfg;
  assign unused_cfg = ^{
    regs_frame_cfg.active_width,
    regs_frame_cfg.border_color,
    regs_frame_cfg.fade_gain
  };

  // ===========================================================================
  // Frame cycle and display line count
  // ===========================================================================
  cycle_t                    frame_cycle_q;
  logic                      frame_seen_q;
  logic   [FRAME_LINE_W-1:0] display_line_q;
  logic   [FRAME_LINE_W-1:0] display_line;
  cycle_t                    line_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cycle_q <= '0;
      frame_seen_q  <= 1'b0;
    end else if (frame_start) begin
      frame_cycle_q <= CYCLE_W'(1);
      frame_seen_q  <= 1'b1;
    end else begin
      frame_cycle_q <= saturate_increment(frame_cycle_q);
    end
  end

  assign display_line = frame_start ? '0 :
      (display_line_q == '1) ? display_line_q : display_line_q + FRAME_LINE_W'(1);
  assign line_lead = frame_start ? '0 : frame_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      display_line_q <= '0;
    end else if (line_start_s1_q) begin
      display_line_q <= display_line;
    end
  end

  // ===========================================================================
  // Stage 2: active window
  // ===========================================================================
  // The window check waits one cycle so that the configuration copied at the
  // frame start is in effect for the vsync line itself.
  logic                      line_valid_s2_q;
  logic   [FRAME_LINE_W-1:0] display_line_s2_q;
  cycle_t                    line_lead_s2_q;
  logic                      vsync_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_s2_q   <= 1'b0;
      display_line_s2_q <= '0;
      line_lead_s2_q    <= '0;
      vsync_s2_q        <= 1'b0;
    end else begin
      line_valid_s2_q <= line_start_s1_q && (frame_seen_q || frame_start);
      vsync_s2_q      <= frame_start;
      if (line_start_s1_q) begin
        display_line_s2_q <= display_line;
        line_lead_s2_q    <= line_lead;
      end
    end
  end

  logic [FRAME_LINE_W:0] active_diff;
  logic                  active_s2;
  logic                  active_first_s2;
  logic                  active_last_s2;
  logic                  short_lead_s2;
  logic                  window_closed_s2;

  assign active_diff = {1'b0, display_line_s2_q} - {1'b0, regs_frame_cfg.first_active_line};
  assign active_s2 = line_valid_s2_q && !active_diff[FRAME_LINE_W] &&
      (active_diff[FRAME_LINE_W-1:0] < FRAME_LINE_W'(regs_frame_cfg.active_height));
  assign active_first_s2 = active_s2 && (active_diff[FRAME_LINE_W-1:0] == '0);
  assign active_last_s2 = active_s2 &&
      ((active_diff[FRAME_LINE_W-1:0] + FRAME_LINE_W'(1)) ==
       FRAME_LINE_W'(regs_frame_cfg.active_height));
  assign short_lead_s2 = active_first_s2 && (line_lead_s2_q < regs_frame_cfg.frame_lead);
  assign window_closed_s2 = active_last_s2 || (vsync_s2_q && (regs_frame_cfg.active_height == '0));

  // ===========================================================================
  // Stage 3: line events
  // ===========================================================================
  logic              line_start_s3_q;
  logic [LINE_W-1:0] line_s3_q;
  logic              line_first_s3_q;
  logic              short_lead_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_start_s3_q <= 1'b0;
      line_s3_q       <= '0;
      line_first_s3_q <= 1'b0;
      short_lead_s3_q <= 1'b0;
    end else begin
      line_start_s3_q <= active_s2;
      line_first_s3_q <= active_first_s2;
      short_lead_s3_q <= short_lead_s2;
      if (active_s2) begin
        line_s3_q <= active_diff[LINE_W-1:0];
      end
    end
  end

  assign seq_units_line_start = line_start_s3_q;
  assign seq_units_line       = line_s3_q;
  assign seq_units_line_first = line_first_s3_q;

  // ===========================================================================
  // Early vsync
  // ===========================================================================
  // A frame stays open until its last active line starts. The check uses flops
  // only, so a last active line that starts one cycle before the vsync still
  // counts as open.
  logic frame_open_q;
  logic early_vsync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
    end else if (frame_start) begin
      frame_open_q <= 1'b1;
    end else if (window_closed_s2) begin
      frame_open_q <= 1'b0;
    end
  end

  assign early_vsync           = frame_start && frame_open_q;

  assign seq_units_frame_start = frame_start;
  assign seq_units_early_vsync = early_vsync;
  assign seq_regs_timing_error = short_lead_s3_q || early_vsync;

  // ===========================================================================
  // Latch offsets
  // ===========================================================================
  // Slice k is due (FIRST_ACTIVE + k S) P - L cycles after the frame start.
  // The frame products come from two multipliers, and every later slice adds
  // S P to the previous offset.
  cycle_t period_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_frame_q <= '0;
    end else if (frame_start) begin
      period_frame_q <= line_period_q;
    end
  end

  logic [FRAME_LINE_W+CYCLE_W-1:0] first_product;
  logic [           8+CYCLE_W-1:0] step_product;

  // Enables held high: the operands change only at a frame start, so the
  // stages are idle otherwise, and an enable would put a multiplexer on the
  // input path from regs_frame_cfg, the unit's worst path.

  bat_mul #(
      .A_W     (FRAME_LINE_W),
      .B_W     (CYCLE_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_first_mul (
      .clk    (clk),
      .en     (1'b1),
      .a      (regs_frame_cfg.first_active_line),
      .b      (period_frame_q),
      .product(first_product)
  );

  bat_mul #(
      .A_W     (8),
      .B_W     (CYCLE_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_step_mul (
      .clk    (clk),
      .en     (1'b1),
      .a      (regs_frame_cfg.slice_lines),
      .b      (period_frame_q),
      .product(step_product)
  );

  function automatic logic [OFFSET_W-1:0] saturate_offset(logic [OFFSET_W:0] value);
    return value[OFFSET_W] ? '1 : value[OFFSET_W-1:0];
  endfunction

  logic [OFFSET_W-1:0] first_offset;
  logic [OFFSET_W-1:0] step_offset;

  assign first_offset = (|first_product[FRAME_LINE_W+CYCLE_W-1:OFFSET_W]) ? '1 :
      first_product[OFFSET_W-1:0];
  assign step_offset = (|step_product[8+CYCLE_W-1:OFFSET_W]) ? '1 : step_product[OFFSET_W-1:0];

  // ===========================================================================
  // Latch scheduler
  // ===========================================================================
  typedef enum logic [2:0] {
    SCHED_IDLE,
    SCHED_PRODUCT,
    SCHED_DIFF,
    SCHED_CLAMP,
    SCHED_ARMED,
    SCHED_ADVANCE
  } sched_state_e;

  sched_state_e                    sched_state_q;
  logic         [             2:0] product_wait_q;
  logic         [    OFFSET_W-1:0] offset_q;
  logic         [    OFFSET_W-1:0] step_q;
  logic signed  [      DIFF_W-1:0] diff_q;
  cycle_t                          target_early_q;
  logic         [     SLICE_W-1:0] slice_q;
  logic         [FIRST_LINE_W-1:0] slice_line_q;
  logic                            latch_fire;
  logic                            latch_q;
  logic                            hom_start_q;
  logic         [     SLICE_W-1:0] hom_slice_q;

  cycle_t                          lead_select;
  logic                            slice_exists;
  logic signed  [      DIFF_W-1:0] target_clamped;

  assign lead_select  = (slice_q == '0) ? regs_frame_cfg.latch_lead0 : regs_frame_cfg.latch_lead;
  assign slice_exists = (slice_line_q < FIRST_LINE_W'(regs_frame_cfg.active_height));

  always_comb begin
    if (diff_q < DIFF_W'(LATCH_MIN_CYCLES)) begin
      target_clamped = DIFF_W'(LATCH_MIN_CYCLES);
    end else if (diff_q > DIFF_W'({CYCLE_W{1'b1}})) begin
      target_clamped = DIFF_W'({CYCLE_W{1'b1}});
    end else begin
      target_clamped = diff_q;
    end
  end

  // A latch waits for an idle homography and for its own start to reach it.
  // A latch that would land in a frame-start cycle is dropped with its frame,
  // and a frame with the enable clear fires none.
  assign latch_fire = (sched_state_q == SCHED_ARMED) && !frame_start && regs_frame_cfg.enable &&
      (frame_cycle_q >= target_early_q) && !homography_seq_busy && !latch_q && !hom_start_q &&
      !disp_vsync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_state_q  <= SCHED_IDLE;
      product_wait_q <= '0;
      offset_q       <= '0;
      step_q         <= '0;
      diff_q         <= '0;
      target_early_q <= '0;
      slice_q        <= '0;
      slice_line_q   <= '0;
    end else if (frame_start) begin
      sched_state_q  <= SCHED_PRODUCT;
      product_wait_q <= 3'(MUL_WAIT);
      slice_q        <= '0;
      slice_line_q   <= '0;
    end else begin
      case (sched_state_q)
        SCHED_PRODUCT: begin
          product_wait_q <= product_wait_q - 3'd1;
          if (product_wait_q == 3'd1) begin
            offset_q      <= first_offset;
            step_q        <= step_offset;
            sched_state_q <= SCHED_DIFF;
          end
        end
        SCHED_DIFF: begin
          diff_q        <= $signed({1'b0, offset_q}) - $signed({2'b0, lead_select});
          sched_state_q <= slice_exists ? SCHED_CLAMP : SCHED_IDLE;
        end
        SCHED_CLAMP: begin
          target_early_q <= CYCLE_W'(target_clamped - DIFF_W'(LATCH_EARLY_CYCLES));
          sched_state_q  <= SCHED_ARMED;
        end
        SCHED_ARMED: begin
          if (latch_fire) begin
            sched_state_q <= SCHED_ADVANCE;
          end
        end
        SCHED_ADVANCE: begin
          offset_q      <= saturate_offset({1'b0, offset_q} + {1'b0, step_q});
          slice_q       <= slice_q + SLICE_W'(1);
          slice_line_q  <= slice_line_q + FIRST_LINE_W'(regs_frame_cfg.slice_lines);
          sched_state_q <= (slice_q == '1) ? SCHED_IDLE : SCHED_DIFF;
        end
        default: sched_state_q <= SCHED_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_q     <= 1'b0;
      hom_start_q <= 1'b0;
      hom_slice_q <= '0;
    end else begin
      latch_q     <= latch_fire;
      hom_start_q <= latch_q && !disp_vsync;
      if (latch_q) begin
        hom_slice_q <= slice_q;
      end
    end
  end

  // The homography starts one cycle after the register bank latches, so it
  // reads the latched pose and slice configuration of this latch.
  assign seq_regs_latch       = latch_q;
  assign seq_homography_start = hom_start_q;
  assign seq_homography_slice = hom_slice_q;

  // ===========================================================================
  // Latch to first pixel
  // ===========================================================================
  // Each latch queues its slice's first line and time stamp. The newest first
  // beat is held, and the queue head is compared with it one entry per cycle.
  // A beat taken before the head's latch is not compared, and a beat taken
  // after it on a later line discards the head. The eye reports only first
  // beats of lines of the current frame, because a line of the previous
  // frame sent after the frame start would otherwise discard the entries of
  // the new frame. The queue drains at each frame start.
  localparam int MEASURE_W = LINE_W + CYCLE_W;

  cycle_t                 stamp_q;
  logic                   drain_q;
  logic                   beat_valid_q;
  logic   [   LINE_W-1:0] beat_line_q;
  cycle_t                 beat_stamp_q;
  logic                   measure_push_ready;
  logic   [          2:0] measure_count;
  logic                   measure_pop_valid;
  logic                   measure_pop;
  logic   [MEASURE_W-1:0] measure_pop_data;
  logic   [   LINE_W-1:0] measure_line;
  cycle_t                 measure_stamp;
  cycle_t                 measure_cycles;
  logic                   measure_compare;
  logic                   measure_match;
  logic                   measure_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q      <= '0;
      drain_q      <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_line_q  <= '0;
      beat_stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + CYCLE_W'(1);
      drain_q <= frame_start || (drain_q && (measure_count > 3'd1));
      if (frame_start) begin
        beat_valid_q <= 1'b0;
      end else if (rob_seq_first_beat) begin
        beat_valid_q <= 1'b1;
        beat_line_q  <= rob_seq_first_beat_line;
        beat_stamp_q <= stamp_q;
      end
    end
  end

  assign measure_line = measure_pop_data[MEASURE_W-1:CYCLE_W];
  assign measure_stamp = measure_pop_data[CYCLE_W-1:0];
  assign measure_cycles = beat_stamp_q - measure_stamp;
  assign measure_compare = !drain_q && measure_pop_valid && beat_valid_q &&
      !measure_cycles[CYCLE_W-1] && (measure_cycles != '0);
  assign measure_match = measure_compare && (measure_line == beat_line_q);
  assign measure_stale = measure_compare && (measure_line < beat_line_q);
  assign measure_pop = measure_pop_valid && (drain_q || measure_match || measure_stale);

  bat_fifo #(
      .WIDTH(MEASURE_W),
      .DEPTH(MEASURE_DEPTH)
  ) u_measure_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(latch_q && measure_push_ready),
      .push_ready(measure_push_ready),
      .push_data ({slice_line_q[LINE_W-1:0], stamp_q}),
      .pop_valid (measure_pop_valid),
      .pop_ready (measure_pop),
      .pop_data  (measure_pop_data),
      .count     (measure_count)
  );

  logic   latch_cycles_valid_q;
  cycle_t latch_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_cycles_valid_q <= 1'b0;
      latch_cycles_q       <= '0;
    end else begin
      latch_cycles_valid_q <= measure_match;
      if (measure_match) begin
        latch_cycles_q <= measure_cycles;
      end
    end
  end

  assign seq_regs_latch_cycles_valid = latch_cycles_valid_q;
  assign seq_regs_latch_cycles       = latch_cycles_q;

endmodule
