// =============================================================================
// bat_counters.sv: saturating event counters and byte snapshots
// =============================================================================

module bat_counters
  import bat_pkg::*;
#(
    localparam int GLOBAL_WORDS = 15,
    localparam int EYE_WORDS    = 9,
    localparam int INC_W        = 3
) (
    input logic clk,
    input logic rst_n,

    input logic regs_counter_clear,
    input logic seq_regs_frame_start,

    // Global events
    input logic             regs_counters_pose_drop,
    input logic             regs_counters_sub_drop,
    input logic             regs_counters_stale_latch,
    input logic [INC_W-1:0] regs_counters_timing_errors,
    input logic             regs_counters_frame_restart,
    input logic             regs_counters_latch,
    input logic [INC_W-1:0] regs_counters_retire_lost,
    input logic             regs_counters_mesh_beat,
    input logic             regs_counters_mesh_error,

    input logic                  regs_counters_fill_error_valid,
    input logic [AXI_ADDR_W-1:0] regs_counters_fill_error_addr,
    input logic                  regs_counters_latch_cycles_valid,
    input logic [   CYCLE_W-1:0] regs_counters_latch_cycles,

    input bat_eye_events_t [NUM_EYES-1:0] eye_regs_events,

    // Register views, one word per counter offset
    output logic [GLOBAL_WORDS-1:0][APB_DATA_W-1:0] counter_global_words,
    output logic [NUM_EYES-1:0][EYE_WORDS-1:0][APB_DATA_W-1:0] counter_eye_words
);

  localparam int COUNT_W = 32;
  localparam int BEAT_BYTES_LOG2 = $clog2(AXI_BEAT_B);
  localparam int BEAT_W = 2 * COUNT_W - BEAT_BYTES_LOG2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BEAT_W-1:0] beat_count_t;

  // ===========================================================================
  // Word positions
  // ===========================================================================
  localparam int WORD_FRAMES = 0;
  localparam int WORD_POSE_DROPS = 1;
  localparam int WORD_SUB_DROPS = 2;
  localparam int WORD_STALE_LATCHES = 3;
  localparam int WORD_TIMING_ERRORS = 4;
  localparam int WORD_FRAME_RESTARTS = 5;
  localparam int WORD_LATCH_LAST = 6;
  localparam int WORD_LATCH_MAX = 7;
  localparam int WORD_MESH_BYTES_LO = 8;
  localparam int WORD_MESH_BYTES_HI = 9;
  localparam int WORD_FIRST_ERR_LO = 10;
  localparam int WORD_FIRST_ERR_HI = 11;
  localparam int WORD_MESH_ERRORS = 12;
  localparam int WORD_LATCHES = 13;
  localparam int WORD_RETIRE_LOST = 14;

  localparam int WORD_UNDERFLOW_LINES = 0;
  localparam int WORD_ABANDONED_BANDS = 1;
  localparam int WORD_STEP_STALLS = 2;
  localparam int WORD_TAG_STALLS = 3;
  localparam int WORD_WALK_IDLE = 4;
  localparam int WORD_FRAME_BYTES_LO = 5;
  localparam int WORD_FRAME_BYTES_HI = 6;
  localparam int WORD_FILL_ERRORS = 7;
  localparam int WORD_LINES_SENT = 8;

  // ===========================================================================
  // Saturating add
  // ===========================================================================
  // The increment arrives late in the cycle, so it only adds into the low
  // bits, and its carry then selects the upper bits or their increment,
  // which come straight from the counter.
  function automatic count_t saturate_add(count_t value, logic [INC_W-1:0] increment);
    logic [          INC_W:0] low_sum;
    logic [COUNT_W-INC_W-1:0] high;
    low_sum = {1'b0, value[INC_W-1:0]} + {1'b0, increment};
    high    = value[COUNT_W-1:INC_W];
    if (!low_sum[INC_W]) begin
      return {high, low_sum[INC_W-1:0]};
    end else if (&high) begin
      return '1;
    end else begin
      return {high + (COUNT_W - INC_W)'(1), low_sum[INC_W-1:0]};
    end
  endfunction

  function automatic beat_count_t saturate_beat(beat_count_t value, logic beat);
    return (beat && (value != '1)) ? value + BEAT_W'(1) : value;
  endfunction

  // ===========================================================================
  // Global event counters
  // ===========================================================================
  count_t frames_q;
  count_t pose_drops_q;
  count_t sub_drops_q;
  count_t stale_latches_q;
  count_t timing_errors_q;
  count_t frame_restarts_q;
  count_t mesh_errors_q;
  count_t latches_q;
  count_t retire_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q         <= '0;
      pose_drops_q     <= '0;
      sub_drops_q      <= '0;
      stale_latches_q  <= '0;
      timing_errors_q  <= '0;
      frame_restarts_q <= '0;
      mesh_errors_q    <= '0;
      latches_q        <= '0;
      retire_lost_q    <= '0;
    end else if (regs_counter_clear) begin
      frames_q         <= '0;
      pose_drops_q     <= '0;
      sub_drops_q      <= '0;
      stale_latches_q  <= '0;
      timing_errors_q  <= '0;
      frame_restarts_q <= '0;
      mesh_errors_q    <= '0;
      latches_q        <= '0;
      retire_lost_q    <= '0;
    end else begin
      frames_q         <= saturate_add(frames_q, INC_W'(seq_regs_frame_start));
      pose_drops_q     <= saturate_add(pose_drops_q, INC_W'(regs_counters_pose_drop));
      sub_drops_q      <= saturate_add(sub_drops_q, INC_W'(regs_counters_sub_drop));
      stale_latches_q  <= saturate_add(stale_latches_q, INC_W'(regs_counters_stale_latch));
      timing_errors_q  <= saturate_add(timing_errors_q, regs_counters_timing_errors);
      frame_restarts_q <= saturate_add(frame_restarts_q, INC_W'(regs_counters_frame_restart));
      mesh_errors_q    <= saturate_add(mesh_errors_q, INC_W'(regs_counters_mesh_error));
      latches_q        <= saturate_add(latches_q, INC_W'(regs_counters_latch));
      retire_lost_q    <= saturate_add(retire_lost_q, regs_counters_retire_lost);
    end
  end

  // ===========================================================================
  // Latch measurement
  // ===========================================================================
  count_t latch_last_q;
  count_t latch_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_last_q <= '0;
      latch_max_q  <= '0;
    end else if (regs_counter_clear) begin
      latch_last_q <= '0;
      latch_max_q  <= '0;
    end else if (regs_counters_latch_cycles_valid) begin
      latch_last_q <= regs_counters_latch_cycles;
      if (regs_counters_latch_cycles > latch_max_q) begin
        latch_max_q <= regs_counters_latch_cycles;
      end
    end
  end

  // ===========================================================================
  // First fill error address
  // ===========================================================================
  logic                  first_err_valid_q;
  logic [AXI_ADDR_W-1:0] first_err_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_err_valid_q <= 1'b0;
      first_err_addr_q  <= '0;
    end else if (regs_counter_clear) begin
      first_err_valid_q <= 1'b0;
      first_err_addr_q  <= '0;
    end else if (regs_counters_fill_error_valid && !first_err_valid_q) begin
      first_err_valid_q <= 1'b1;
      first_err_addr_q  <= regs_counters_fill_error_addr;
    end
  end

  // ===========================================================================
  // Mesh bytes
  // ===========================================================================
  // A beat in the frame-start cycle belongs to the frame that starts.
  beat_count_t mesh_beats_run_q;
  beat_count_t mesh_beats_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mesh_beats_run_q   <= '0;
      mesh_beats_frame_q <= '0;
    end else if (regs_counter_clear) begin
      mesh_beats_run_q   <= '0;
      mesh_beats_frame_q <= '0;
    end else if (seq_regs_frame_start) begin
      mesh_beats_run_q   <= BEAT_W'(regs_counters_mesh_beat);
      mesh_beats_frame_q <= mesh_beats_run_q;
    end else begin
      mesh_beats_run_q <= saturate_beat(mesh_beats_run_q, regs_counters_mesh_beat);
    end
  end

  // ===========================================================================
  // Per-eye counters
  // ===========================================================================
  count_t      [NUM_EYES-1:0] underflow_lines_q;
  count_t      [NUM_EYES-1:0] abandoned_bands_q;
  count_t      [NUM_EYES-1:0] step_stalls_q;
  count_t      [NUM_EYES-1:0] tag_stalls_q;
  count_t      [NUM_EYES-1:0] walk_idle_q;
  count_t      [NUM_EYES-1:0] fill_errors_q;
  count_t      [NUM_EYES-1:0] lines_sent_q;
  beat_count_t [NUM_EYES-1:0] texel_beats_run_q;
  beat_count_t [NUM_EYES-1:0] texel_beats_frame_q;

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_eye
    bat_eye_events_t events;

    assign events = eye_regs_events[eye];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        underflow_lines_q[eye] <= '0;
        abandoned_bands_q[eye] <= '0;
        step_stalls_q[eye]     <= '0;
        tag_stalls_q[eye]      <= '0;
        walk_idle_q[eye]       <= '0;
        fill_errors_q[eye]     <= '0;
        lines_sent_q[eye]      <= '0;
      end else if (regs_counter_clear) begin
        underflow_lines_q[eye] <= '0;
        abandoned_bands_q[eye] <= '0;
        step_stalls_q[eye]     <= '0;
        tag_stalls_q[eye]      <= '0;
        walk_idle_q[eye]       <= '0;
        fill_errors_q[eye]     <= '0;
        lines_sent_q[eye]      <= '0;
      end else begin
        underflow_lines_q[eye] <= saturate_add(
            underflow_lines_q[eye], INC_W'(events.underflow_line)
        );
        abandoned_bands_q[eye] <= saturate_add(
            abandoned_bands_q[eye], INC_W'(events.band_abandoned)
        );
        step_stalls_q[eye] <= saturate_add(step_stalls_q[eye], INC_W'(events.step_stall));
        tag_stalls_q[eye] <= saturate_add(tag_stalls_q[eye], INC_W'(events.tag_stall));
        walk_idle_q[eye] <= saturate_add(walk_idle_q[eye], INC_W'(events.walk_idle));
        fill_errors_q[eye] <= saturate_add(fill_errors_q[eye], INC_W'(events.fill_error));
        lines_sent_q[eye] <= saturate_add(lines_sent_q[eye], INC_W'(events.line_sent));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        texel_beats_run_q[eye]   <= '0;
        texel_beats_frame_q[eye] <= '0;
      end else if (regs_counter_clear) begin
        texel_beats_run_q[eye]   <= '0;
        texel_beats_frame_q[eye] <= '0;
      end else if (seq_regs_frame_start) begin
        texel_beats_run_q[eye]   <= BEAT_W'(events.texel_beat);
        texel_beats_frame_q[eye] <= texel_beats_run_q[eye];
      end else begin
        texel_beats_run_q[eye] <= saturate_beat(texel_beats_run_q[eye], events.texel_beat);
      end
    end

    // Register view
    logic [2*COUNT_W-1:0] frame_bytes;

    assign frame_bytes = {texel_beats_frame_q[eye], BEAT_BYTES_LOG2'(0)};

    always_comb begin
      counter_eye_words[eye]                       = '0;
      counter_eye_words[eye][WORD_UNDERFLOW_LINES] = underflow_lines_q[eye];
      counter_eye_words[eye][WORD_ABANDONED_BANDS] = abandoned_bands_q[eye];
      counter_eye_words[eye][WORD_STEP_STALLS]     = step_stalls_q[eye];
      counter_eye_words[eye][WORD_TAG_STALLS]      = tag_stalls_q[eye];
      counter_eye_words[eye][WORD_WALK_IDLE]       = walk_idle_q[eye];
      counter_eye_words[eye][WORD_FRAME_BYTES_LO]  = frame_bytes[COUNT_W-1:0];
      counter_eye_words[eye][WORD_FRAME_BYTES_HI]  = frame_bytes[2*COUNT_W-1:COUNT_W];
      counter_eye_words[eye][WORD_FILL_ERRORS]     = fill_errors_q[eye];
      counter_eye_words[eye][WORD_LINES_SENT]      = lines_sent_q[eye];
    end
  end

  // ===========================================================================
  // Global register view
  // ===========================================================================
  logic [2*COUNT_W-1:0] mesh_bytes;

  assign mesh_bytes = {mesh_beats_frame_q, BEAT_BYTES_LOG2'(0)};

  always_comb begin
    counter_global_words = '0;
    counter_global_words[WORD_FRAMES] = frames_q;
    counter_global_words[WORD_POSE_DROPS] = pose_drops_q;
    counter_global_words[WORD_SUB_DROPS] = sub_drops_q;
    counter_global_words[WORD_STALE_LATCHES] = stale_latches_q;
    counter_global_words[WORD_TIMING_ERRORS] = timing_errors_q;
    counter_global_words[WORD_FRAME_RESTARTS] = frame_restarts_q;
    counter_global_words[WORD_LATCH_LAST] = latch_last_q;
    counter_global_words[WORD_LATCH_MAX] = latch_max_q;
    counter_global_words[WORD_MESH_BYTES_LO] = mesh_bytes[COUNT_W-1:0];
    counter_global_words[WORD_MESH_BYTES_HI] = mesh_bytes[2*COUNT_W-1:COUNT_W];
    counter_global_words[WORD_FIRST_ERR_LO] = first_err_addr_q[COUNT_W-1:0];
    counter_global_words[WORD_FIRST_ERR_HI] = {
      first_err_valid_q, (2 * COUNT_W - 1 - AXI_ADDR_W)'(0), first_err_addr_q[AXI_ADDR_W-1:COUNT_W]
    };
    counter_global_words[WORD_MESH_ERRORS] = mesh_errors_q;
    counter_global_words[WORD_LATCHES] = latches_q;
    counter_global_words[WORD_RETIRE_LOST] = retire_lost_q;
  end

endmodule
