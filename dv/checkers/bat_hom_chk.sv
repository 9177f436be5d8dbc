// =============================================================================
// bat_hom_chk.sv: homography sequencing and buffer rule checks
// =============================================================================

module bat_hom_chk
  import bat_pkg::*;
  import bat_hom_seq_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       seq_homography_start,
    input logic           [ SLICE_W-1:0]              seq_homography_slice,
    input logic                                       seq_homography_frame_start,
    input logic                                       homography_seq_busy,
    /* verilator lint_off UNUSEDSIGNAL */
    input bat_frame_cfg_t                             regs_homography_frame_cfg,
    input logic           [NUM_EYES-1:0]              regs_homography_mesh_valid,
    input bat_eye_buf_t   [NUM_EYES-1:0]              regs_homography_eye_buf,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [NUM_EYES-1:0][SLICE_W-1:0] walk_homography_slice,
    input logic           [NUM_EYES-1:0]              walk_homography_slice_valid,
    input bat_hbuf_t      [NUM_EYES-1:0][        1:0] homography_units_hbuf,
    input logic                                       start_take,
    input hom_step_t                                  step_s1,
    input logic                                       write_enable,
    input hom_reg_e                                   write_dest,
    input logic           [NUM_EYES-1:0]              store_pending_q
);

  // ===========================================================================
  // Sequencer handshake
  // ===========================================================================
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_homography_start |-> !homography_seq_busy);

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_take |=> homography_seq_busy);

  a_frame_start_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_homography_frame_start && !seq_homography_start |=> !homography_seq_busy);

  // ===========================================================================
  // Slice held by each eye
  // ===========================================================================
  // An eye that renders the frame holds slice 0 from the frame start until
  // it first reports a slice, and then the slice it reports. An eye that
  // renders nothing holds no slice.
  logic [NUM_EYES-1:0] renders;
  logic [NUM_EYES-1:0] reported_q;
  logic [NUM_EYES-1:0][1:0] holds;

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_holds
    assign renders[eye] = regs_homography_frame_cfg.enable && regs_homography_mesh_valid[eye]
        && regs_homography_eye_buf[eye].valid && (regs_homography_frame_cfg.active_height >= 4);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reported_q[eye] <= 1'b1;
      end else if (seq_homography_frame_start) begin
        reported_q[eye] <= 1'b0;
      end else if (walk_homography_slice_valid[eye]) begin
        reported_q[eye] <= 1'b1;
      end
    end

    for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
      assign holds[eye][buffer] = homography_units_hbuf[eye][buffer].valid
          && ((walk_homography_slice_valid[eye]
               && walk_homography_slice[eye] == homography_units_hbuf[eye][buffer].slice)
              || (!reported_q[eye] && !walk_homography_slice_valid[eye] && renders[eye]
                  && homography_units_hbuf[eye][buffer].slice == '0));
    end

    // The levels that decide rendering change only with a frame start, so the
    // walker, which tests them a few cycles later, sees the same values
    a_render_stable :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        seq_homography_frame_start
    ) && !seq_homography_frame_start |-> $stable(
        renders[eye]
    ));

    // A rendering eye reports its first slice once its walker has drained
    // the old frame. No figure of the specification bounds that drain, so the
    // limit of 2^16 cycles is a watchdog for a walker that will never report,
    // far above the drain of a few hundred cycles behind a stalled miss
    // window. It fires only in runs whose frames last that long.
    localparam int FIRST_REPORT_LIMIT = 1 << 16;

    logic [16:0] unreported_cycles_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        unreported_cycles_q <= '0;
      end else if (seq_homography_frame_start || reported_q[eye] || !renders[eye]) begin
        unreported_cycles_q <= '0;
      end else if (unreported_cycles_q != '1) begin
        unreported_cycles_q <= unreported_cycles_q + 1'b1;
      end
    end

    a_first_report_due :
    assert property (@(posedge clk) disable iff (!rst_n)
      unreported_cycles_q < 17'(FIRST_REPORT_LIMIT));

    // A walker that reports a slice renders the frame
    a_report_renders :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_homography_slice_valid[eye] && !seq_homography_frame_start
      && !$past(
        seq_homography_frame_start
    ) |-> renders[eye]);
  end

  // ===========================================================================
  // Reported slice present
  // ===========================================================================
  // Stated from the walker's side without the hold rule: when a walker
  // reports a slice whose matrix was stored earlier in the frame, a buffer of
  // its eye still holds that matrix.
  logic [NUM_EYES-1:0][(1 << SLICE_W)-1:0] stored_q;

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_reported
    logic report_valid_q;
    logic [SLICE_W-1:0] report_slice_q;
    logic report_new;
    logic reported_present;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stored_q[eye]  <= '0;
        report_valid_q <= 1'b0;
        report_slice_q <= '0;
      end else begin
        report_valid_q <= walk_homography_slice_valid[eye];
        report_slice_q <= walk_homography_slice[eye];
        if (seq_homography_frame_start) begin
          stored_q[eye] <= '0;
        end else begin
          for (int buffer = 0; buffer < 2; buffer++) begin
            if (homography_units_hbuf[eye][buffer].valid) begin
              stored_q[eye][homography_units_hbuf[eye][buffer].slice] <= 1'b1;
            end
          end
        end
      end
    end

    assign report_new = walk_homography_slice_valid[eye] && !seq_homography_frame_start
        && (!report_valid_q || walk_homography_slice[eye] != report_slice_q);
    assign reported_present = (homography_units_hbuf[eye][0].valid
                               && homography_units_hbuf[eye][0].slice == walk_homography_slice[eye])
        || (homography_units_hbuf[eye][1].valid
            && homography_units_hbuf[eye][1].slice == walk_homography_slice[eye]);

    a_reported_slice_present :
    assert property (@(posedge clk) disable iff (!rst_n)
      report_new && stored_q[eye][walk_homography_slice[eye]] |-> reported_present);
  end

  // ===========================================================================
  // Buffers
  // ===========================================================================
  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_eye
    for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
      a_frame_start_invalidates :
      assert property (@(posedge clk) disable iff (!rst_n)
        seq_homography_frame_start |=> !homography_units_hbuf[eye][buffer].valid);

      a_buffer_parity :
      assert property (@(posedge clk) disable iff (!rst_n)
        homography_units_hbuf[eye][buffer].valid
        |-> homography_units_hbuf[eye][buffer].slice[0] == 1'(buffer));

      a_no_rewrite_in_use :
      assert property (@(posedge clk) disable iff (!rst_n)
        homography_units_hbuf[eye][buffer].valid && $past(
          homography_units_hbuf[eye][buffer].valid
      ) && $changed(
          homography_units_hbuf[eye][buffer]
      ) |-> !$past(
          holds[eye][buffer]
      ));

      a_valid_only_by_store :
      assert property (@(posedge clk) disable iff (!rst_n) $changed(
          homography_units_hbuf[eye][buffer]
      ) && homography_units_hbuf[eye][buffer].valid |-> $past(
          homography_seq_busy && store_pending_q[eye]
      ));
    end
  end

  // ===========================================================================
  // Busy time
  // ===========================================================================
  // The matrices are due 104 cycles after the latch, which is the cycle
  // before the start, so busy covers exactly the 102 cycles after the start
  // unless a walker holds a store or a frame start ends the run.
  localparam int LATCH_TO_MATRIX = 104;
  localparam int BUSY_CYCLES = LATCH_TO_MATRIX - 2;

  logic [15:0] busy_cycles_q;
  logic [NUM_EYES-1:0] store_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles_q <= '0;
    end else if (!homography_seq_busy || start_take) begin
      busy_cycles_q <= '0;
    end else if (busy_cycles_q != '1) begin
      busy_cycles_q <= busy_cycles_q + 1'b1;
    end
  end

  // Only the buffer that the running slice replaces can hold its store back
  logic target_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q <= 1'b0;
    end else if (start_take) begin
      target_q <= seq_homography_slice[0];
    end
  end

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_blocked
    assign store_blocked[eye] = store_pending_q[eye] && holds[eye][target_q];
  end

  // Previous-cycle values
  logic busy_q;
  logic frame_start_q;
  logic store_blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q          <= 1'b0;
      frame_start_q   <= 1'b0;
      store_blocked_q <= 1'b0;
    end else begin
      busy_q          <= homography_seq_busy;
      frame_start_q   <= seq_homography_frame_start;
      store_blocked_q <= (store_blocked != '0);
    end
  end

  a_busy_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    homography_seq_busy && busy_cycles_q >= 16'(BUSY_CYCLES) |-> store_blocked_q);

  a_busy_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy_q && !homography_seq_busy && !frame_start_q |-> busy_cycles_q >= 16'(BUSY_CYCLES));

  // ===========================================================================
  // Sequence hazards
  // ===========================================================================
  // Every register a step reads was written earlier in the same run
  logic [NUM_REGS-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (start_take || seq_homography_frame_start) begin
      written_q <= '0;
    end else if (write_enable) begin
      written_q[write_dest] <= 1'b1;
    end
  end

  for (genvar lane = 0; lane < HOM_LANES; lane++) begin : g_lane
    a_read_after_write_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      step_s1.write && step_s1.lane[lane].enable && SRC_A_REG[LANE_A_SRC[lane][step_s1.lane[lane].src_a]] >= 0
      |-> written_q[SRC_A_REG[LANE_A_SRC[lane][step_s1.lane[lane].src_a]]]);

    a_read_after_write_b :
    assert property (@(posedge clk) disable iff (!rst_n)
      step_s1.write && step_s1.lane[lane].enable && SRC_B_REG[LANE_B_SRC[lane][step_s1.lane[lane].src_b]] >= 0
      |-> written_q[SRC_B_REG[LANE_B_SRC[lane][step_s1.lane[lane].src_b]]]);
  end

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_enable && !start_take |-> !written_q[write_dest]);

endmodule

bind bat_homography bat_hom_chk u_bat_hom_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .seq_homography_start       (seq_homography_start),
    .seq_homography_slice       (seq_homography_slice),
    .seq_homography_frame_start (seq_homography_frame_start),
    .homography_seq_busy        (homography_seq_busy),
    .regs_homography_frame_cfg  (regs_homography_frame_cfg),
    .regs_homography_mesh_valid (regs_homography_mesh_valid),
    .regs_homography_eye_buf    (regs_homography_eye_buf),
    .walk_homography_slice      (walk_homography_slice),
    .walk_homography_slice_valid(walk_homography_slice_valid),
    .homography_units_hbuf      (homography_units_hbuf),
    .start_take                 (start_take),
    .step_s1                    (step_s1),
    .write_enable               (write_enable),
    .write_dest                 (write_dest),
    .store_pending_q            (store_pending_q)
);
