// =============================================================================
// bat_regs.sv: APB4 register bank, queues and counters
// =============================================================================

module bat_regs
  import bat_pkg::*;
  import bat_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // Sequencer events
    input logic               seq_regs_frame_start,
    input logic               seq_regs_latch,
    input logic               seq_regs_timing_error,
    input logic               seq_regs_frame_restart,
    input logic               seq_regs_latch_cycles_valid,
    input logic [CYCLE_W-1:0] seq_regs_latch_cycles,
    input logic [CYCLE_W-1:0] seq_regs_line_period,

    // Eye events
    input bat_eye_events_t [NUM_EYES-1:0] eye_regs_events,
    input logic            [NUM_EYES-1:0] rob_regs_timing_error,

    // Memory port events
    input logic                  axi_regs_mesh_beat,
    input logic                  axi_regs_mesh_error,
    input logic                  axi_regs_fill_error_valid,
    input logic [AXI_ADDR_W-1:0] axi_regs_fill_error_addr,

    // Configuration in effect
    output bat_frame_cfg_t                regs_frame_cfg,
    output bat_slice_cfg_t                regs_slice_cfg,
    output bat_mesh_cfg_t  [NUM_EYES-1:0] regs_mesh_cfg,
    output logic           [NUM_EYES-1:0] regs_mesh_valid,
    output bat_eye_buf_t   [NUM_EYES-1:0] regs_eye_buf,
    output logic                          regs_buffer_changed,
    output bat_pose_t                     regs_latched_pose,
    output bat_pose_t                     regs_render_pose,
    output logic           [  TIME_W-1:0] regs_time,
    output logic                          irq
);

  // From the APB completer
  bat_pose_entry_t                pose_staged;
  bat_submission_t                sub_staged;
  bat_frame_cfg_t                 frame_cfg_staged;
  bat_slice_cfg_t                 slice_cfg_staged;
  bat_mesh_cfg_t   [NUM_EYES-1:0] mesh_cfg_staged;
  logic            [   IRQ_W-1:0] irq_enable;
  logic                           write_pose_push;
  logic                           write_sub_submit;
  logic                           write_counter_clear;
  logic                           write_irq_status;
  logic            [NUM_EYES-1:0] write_mesh_swap;
  logic                           retire_pop;

  localparam int INC_W = 3;

  // ===========================================================================
  // Time base
  // ===========================================================================
  logic [TIME_W-1:0] time_q;
  logic [TIME_W-1:0] time_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q      <= '0;
      time_next_q <= TIME_W'(1);
    end else begin
      time_q      <= time_next_q;
      time_next_q <= time_next_q + TIME_W'(1);
    end
  end

  assign regs_time = time_q;

  // ===========================================================================
  // Pose queue
  // ===========================================================================
  bat_pose_t                    pose_latched;
  logic                         pose_stale;
  logic                         pose_drop;
  logic      [POSE_COUNT_W-1:0] pose_count;

  bat_pose_queue u_pose_queue (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_pose_push     (write_pose_push),
      .regs_pose_entry    (pose_staged),
      .seq_regs_latch     (seq_regs_latch),
      .regs_pose_time_next(time_next_q),
      .pose_regs_latched  (pose_latched),
      .pose_regs_stale    (pose_stale),
      .pose_regs_drop     (pose_drop),
      .pose_regs_count    (pose_count)
  );

  assign regs_latched_pose = pose_latched;

  // ===========================================================================
  // Submission queue
  // ===========================================================================
  bat_submission_t                       sub_current;
  logic                                  sub_current_valid;
  logic                                  sub_buffer_changed;
  logic            [PENDING_COUNT_W-1:0] sub_pending_count;
  logic                                  sub_retire_valid;
  logic            [       SUB_ID_W-1:0] sub_retire_id;
  logic            [ RETIRE_COUNT_W-1:0] sub_retire_count;
  logic                                  sub_drop;
  logic                                  sub_retire_event;
  logic            [          INC_W-1:0] sub_retire_lost;

  bat_sub_queue u_sub_queue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_sub_submit        (write_sub_submit),
      .regs_sub_entry         (sub_staged),
      .seq_regs_frame_start   (seq_regs_frame_start),
      .regs_retire_pop        (retire_pop),
      .sub_regs_current       (sub_current),
      .sub_regs_current_valid (sub_current_valid),
      .sub_regs_buffer_changed(sub_buffer_changed),
      .sub_regs_pending_count (sub_pending_count),
      .sub_regs_retire_valid  (sub_retire_valid),
      .sub_regs_retire_id     (sub_retire_id),
      .sub_regs_retire_count  (sub_retire_count),
      .sub_regs_drop          (sub_drop),
      .sub_regs_retire_event  (sub_retire_event),
      .sub_regs_retire_lost   (sub_retire_lost)
  );

  assign regs_buffer_changed = sub_buffer_changed;
  assign regs_render_pose    = sub_current.render_pose;

  always_comb begin
    for (int eye = 0; eye < NUM_EYES; eye++) begin
      regs_eye_buf[eye].valid  = sub_current_valid;
      regs_eye_buf[eye].base   = sub_current.base[eye];
      regs_eye_buf[eye].pitch  = sub_current.pitch;
      regs_eye_buf[eye].width  = sub_current.width;
      regs_eye_buf[eye].height = sub_current.height;
      regs_eye_buf[eye].format = sub_current.format;
    end
  end

  // ===========================================================================
  // Frame-shadowed configuration
  // ===========================================================================
  bat_frame_cfg_t frame_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cfg_q <= '0;
    end else if (seq_regs_frame_start) begin
      frame_cfg_q <= frame_cfg_staged;
    end
  end

  assign regs_frame_cfg = frame_cfg_q;

  // ===========================================================================
  // Slice-shadowed configuration
  // ===========================================================================
  bat_slice_cfg_t slice_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_cfg_q <= '0;
    end else if (seq_regs_latch) begin
      slice_cfg_q <= slice_cfg_staged;
    end
  end

  assign regs_slice_cfg = slice_cfg_q;

  // ===========================================================================
  // Mesh configuration
  // ===========================================================================
  // A swap request in the frame-start cycle stays pending for the next one.
  bat_mesh_cfg_t [NUM_EYES-1:0] mesh_cfg_q;
  logic          [NUM_EYES-1:0] mesh_valid_q;
  logic          [NUM_EYES-1:0] swap_pending_q;

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_mesh
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        swap_pending_q[eye] <= 1'b0;
        mesh_valid_q[eye]   <= 1'b0;
        mesh_cfg_q[eye]     <= '0;
      end else begin
        swap_pending_q[eye] <= (swap_pending_q[eye] && !seq_regs_frame_start) ||
            write_mesh_swap[eye];
        if (seq_regs_frame_start && swap_pending_q[eye]) begin
          mesh_valid_q[eye] <= 1'b1;
          mesh_cfg_q[eye]   <= mesh_cfg_staged[eye];
        end
      end
    end
  end

  assign regs_mesh_cfg   = mesh_cfg_q;
  assign regs_mesh_valid = mesh_valid_q;

  // ===========================================================================
  // Counters
  // ===========================================================================
  logic [COUNTER_GLOBAL_WORDS-1:0][31:0] counter_global_words;
  logic [NUM_EYES-1:0][COUNTER_EYE_WORDS-1:0][31:0] counter_eye_words;
  logic [INC_W-1:0] timing_errors;

  assign timing_errors = INC_W'(seq_regs_timing_error) + INC_W'(|rob_regs_timing_error);

  bat_counters u_counters (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .regs_counter_clear              (write_counter_clear),
      .seq_regs_frame_start            (seq_regs_frame_start),
      .regs_counters_pose_drop         (pose_drop),
      .regs_counters_sub_drop          (sub_drop),
      .regs_counters_stale_latch       (pose_stale),
      .regs_counters_timing_errors     (timing_errors),
      .regs_counters_frame_restart     (seq_regs_frame_restart),
      .regs_counters_latch             (seq_regs_latch),
      .regs_counters_retire_lost       (sub_retire_lost),
      .regs_counters_mesh_beat         (axi_regs_mesh_beat),
      .regs_counters_mesh_error        (axi_regs_mesh_error),
      .regs_counters_fill_error_valid  (axi_regs_fill_error_valid),
      .regs_counters_fill_error_addr   (axi_regs_fill_error_addr),
      .regs_counters_latch_cycles_valid(seq_regs_latch_cycles_valid),
      .regs_counters_latch_cycles      (seq_regs_latch_cycles),
      .eye_regs_events                 (eye_regs_events),
      .counter_global_words            (counter_global_words),
      .counter_eye_words               (counter_eye_words)
  );

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  localparam int IRQ_UNDERFLOW0 = 0;
  localparam int IRQ_UNDERFLOW1 = 1;
  localparam int IRQ_FILL_ERROR = 2;
  localparam int IRQ_MESH_ERROR = 3;
  localparam int IRQ_TIMING_ERROR = 4;
  localparam int IRQ_SUB_DROP = 5;
  localparam int IRQ_POSE_DROP = 6;
  localparam int IRQ_STALE_LATCH = 7;
  localparam int IRQ_FRAME_START = 8;
  localparam int IRQ_BAND_ABANDON = 9;
  localparam int IRQ_SUB_RETIRE = 10;

  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_q;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_UNDERFLOW0] = eye_regs_events[0].underflow_line;
    irq_event[IRQ_UNDERFLOW1] = eye_regs_events[1].underflow_line;
    irq_event[IRQ_FILL_ERROR]   = eye_regs_events[0].fill_error || eye_regs_events[1].fill_error ||
        axi_regs_fill_error_valid;
    irq_event[IRQ_MESH_ERROR] = axi_regs_mesh_error;
    irq_event[IRQ_TIMING_ERROR] = seq_regs_timing_error || (|rob_regs_timing_error);
    irq_event[IRQ_SUB_DROP] = sub_drop;
    irq_event[IRQ_POSE_DROP] = pose_drop;
    irq_event[IRQ_STALE_LATCH] = pose_stale;
    irq_event[IRQ_FRAME_START] = seq_regs_frame_start;
    irq_event[IRQ_BAND_ABANDON] = eye_regs_events[0].band_abandoned ||
        eye_regs_events[1].band_abandoned;
    irq_event[IRQ_SUB_RETIRE] = sub_retire_event;
  end

  // W1C acts whatever the strobes, like a command
  assign irq_clear = write_irq_status ? apb_pwdata[IRQ_W-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
    end
  end

  assign irq = |(irq_status_q & irq_enable);

  // ===========================================================================
  // Read-only state
  // ===========================================================================
  bat_regs_readback_t readback;

  always_comb begin
    readback.enable        = frame_cfg_q.enable;
    readback.current_valid = sub_current_valid;
    readback.current_id    = sub_current.id;
    readback.pending_count = sub_pending_count;
    readback.pose_count    = pose_count;
    readback.retire_valid  = sub_retire_valid;
    readback.retire_id     = sub_retire_id;
    readback.retire_count  = sub_retire_count;
    readback.swap_pending  = swap_pending_q;
    readback.mesh_valid    = mesh_valid_q;
    readback.irq_status    = irq_status_q;
    readback.time_base     = time_q;
    readback.line_period   = seq_regs_line_period;
  end

  // ===========================================================================
  // APB completer and register words
  // ===========================================================================
  bat_regs_apb u_apb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .readback            (readback),
      .counter_global_words(counter_global_words),
      .counter_eye_words   (counter_eye_words),
      .write_pose_push     (write_pose_push),
      .write_sub_submit    (write_sub_submit),
      .write_counter_clear (write_counter_clear),
      .write_irq_status    (write_irq_status),
      .write_mesh_swap     (write_mesh_swap),
      .retire_pop          (retire_pop),
      .pose_staged         (pose_staged),
      .sub_staged          (sub_staged),
      .frame_cfg_staged    (frame_cfg_staged),
      .slice_cfg_staged    (slice_cfg_staged),
      .mesh_cfg_staged     (mesh_cfg_staged),
      .irq_enable          (irq_enable)
  );

endmodule
