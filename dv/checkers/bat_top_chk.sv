// =============================================================================
// bat_top_chk.sv: AXI, video stream and counter read port checks
// =============================================================================

module bat_top_chk
  import bat_pkg::*;
#(
    parameter int PIX_PER_CLK = 2,
    parameter int OUTSTANDING = 512
) (
    input logic clk,
    input logic rst_n_sync,

    // AXI read
    input logic                  axi_arvalid,
    input logic                  axi_arready,
    input logic [  AXI_ID_W-1:0] axi_arid,
    input logic [AXI_ADDR_W-1:0] axi_araddr,
    input logic [ AXI_LEN_W-1:0] axi_arlen,
    input logic [           2:0] axi_arsize,
    input logic [           1:0] axi_arburst,
    input logic [           3:0] axi_arcache,
    input logic [           2:0] axi_arprot,
    input logic                  axi_arlock,
    input logic [           3:0] axi_arqos,
    input logic                  axi_rvalid,
    input logic                  axi_rready,
    input logic [  AXI_ID_W-1:0] axi_rid,
    input logic [           1:0] axi_rresp,
    input logic                  axi_rlast,

    // Read requesters
    input logic [NUM_EYES-1:0] mesh_axi_req_valid,
    input logic [NUM_EYES-1:0] axi_mesh_req_ready,
    input logic [NUM_EYES-1:0] tag_axi_miss_valid,
    input logic [NUM_EYES-1:0] axi_tag_miss_ready,

    // APB
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic                  apb_pwdata_clear,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,

    // Video streams
    input logic [NUM_EYES-1:0][PIXEL_W*PIX_PER_CLK-1:0] vid_tdata,
    input logic [NUM_EYES-1:0]                          vid_tvalid,
    input logic [NUM_EYES-1:0]                          vid_tready,
    input logic [NUM_EYES-1:0]                          vid_tuser,
    input logic [NUM_EYES-1:0]                          vid_tlast,

    // Frame and line starts
    input logic                seq_units_frame_start,
    input logic                seq_units_early_vsync,
    input logic                seq_units_line_start,
    input logic [  LINE_W-1:0] seq_units_line,
    input logic                enable,
    input logic [  XPOS_W-1:0] active_width,
    input logic [NUM_EYES-1:0] underflow_line,

    // Left-eye first beats to the sequencer
    input logic              first_beat,
    input logic [LINE_W-1:0] first_beat_line
);

  localparam logic [2:0] SIZE_64B = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam int PAGE_BEATS = 4096 / AXI_BEAT_B;
  localparam int OUT_W = $clog2(OUTSTANDING + 2) + 1;
  localparam int PIX_SHIFT = $clog2(PIX_PER_CLK);

  // ===========================================================================
  // Read address channel
  // ===========================================================================
  a_ar_low_in_reset :
  assert property (@(posedge clk) !rst_n_sync |-> !axi_arvalid && !axi_rready);

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    axi_arvalid && !axi_arready |=> axi_arvalid
      && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ));

  a_ar_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    axi_arvalid |-> axi_arsize == SIZE_64B && axi_arburst == BURST_INCR
      && axi_arcache == CACHE_MODIFIABLE && axi_arprot == '0 && !axi_arlock && axi_arqos == '0);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n_sync) axi_arvalid |-> axi_araddr[5:0] == '0);

  a_ar_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    axi_arvalid |-> (32'(axi_araddr[11:6]) + 32'(axi_arlen)) < PAGE_BEATS);

  // ===========================================================================
  // Read data channel and reads in flight
  // ===========================================================================
  a_rready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n_sync) rst_n_sync ##1 rst_n_sync |-> axi_rready);

  logic [OUT_W-1:0] in_flight_q;
  logic             ar_fire;
  logic             r_last_fire;

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_last_fire = axi_rvalid && axi_rready && axi_rlast;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      in_flight_q <= '0;
    end else if (ar_fire != r_last_fire) begin
      in_flight_q <= ar_fire ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
    end
  end

  a_in_flight_limit :
  assert property (@(posedge clk) disable iff (!rst_n_sync) in_flight_q <= OUT_W'(OUTSTANDING));

  a_r_has_read :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    axi_rvalid && axi_rready |-> in_flight_q != '0 || ar_fire);

  // ===========================================================================
  // Reads by requester
  // ===========================================================================
  // The requester of each read is taken at its issue and follows it through
  // the address queue to its ID. An ID has at most two reads in flight, and
  // their data returns in issue order.
  typedef struct packed {
    logic mesh;
    logic eye;
  } read_class_t;

  localparam int ISSUE_DEPTH = 4;
  localparam int ISSUE_PTR_W = $clog2(ISSUE_DEPTH);
  localparam int ID_COUNT = 1 << AXI_ID_W;
  localparam int RESP_ERROR_BIT = 1;

  logic                               issue_fire;
  read_class_t                        issue_class;
  read_class_t [ISSUE_DEPTH-1:0]      issue_queue_q;
  logic        [ISSUE_PTR_W-1:0]      issue_wr_q;
  logic        [ISSUE_PTR_W-1:0]      issue_rd_q;
  logic        [  ISSUE_PTR_W:0]      issue_count_q;
  read_class_t [   ID_COUNT-1:0][1:0] id_class_q;
  logic        [   ID_COUNT-1:0]      id_wr_q;
  logic        [   ID_COUNT-1:0]      id_rd_q;
  logic        [   ID_COUNT-1:0][1:0] id_count_q;
  logic        [   ID_COUNT-1:0]      id_error_q;
  logic                               r_fire;
  read_class_t                        r_class;
  logic                               r_error;
  logic                               r_burst_error;
  logic        [   NUM_EYES-1:0]      fill_error_event;

  assign issue_fire = (|(mesh_axi_req_valid & axi_mesh_req_ready))
      || (|(tag_axi_miss_valid & axi_tag_miss_ready));
  assign issue_class.mesh = |(mesh_axi_req_valid & axi_mesh_req_ready);
  assign issue_class.eye = issue_class.mesh ? mesh_axi_req_valid[1] && axi_mesh_req_ready[1]
      : tag_axi_miss_valid[1] && axi_tag_miss_ready[1];

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      issue_wr_q    <= '0;
      issue_rd_q    <= '0;
      issue_count_q <= '0;
    end else begin
      if (issue_fire) begin
        issue_wr_q <= issue_wr_q + 1'b1;
      end
      if (ar_fire) begin
        issue_rd_q <= issue_rd_q + 1'b1;
      end
      if (issue_fire != ar_fire) begin
        issue_count_q <= issue_fire ? issue_count_q + 1'b1 : issue_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      issue_queue_q[issue_wr_q] <= issue_class;
    end
  end

  assign r_fire = axi_rvalid && axi_rready;
  assign r_class = id_class_q[axi_rid][id_rd_q[axi_rid]];
  assign r_error = axi_rresp[RESP_ERROR_BIT];
  assign r_burst_error = r_error || id_error_q[axi_rid];

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      id_wr_q    <= '0;
      id_rd_q    <= '0;
      id_count_q <= '0;
      id_error_q <= '0;
    end else begin
      if (ar_fire) begin
        id_wr_q[axi_arid] <= !id_wr_q[axi_arid];
      end
      if (r_fire) begin
        id_error_q[axi_rid] <= !axi_rlast && r_burst_error;
      end
      if (r_last_fire) begin
        id_rd_q[axi_rid] <= !id_rd_q[axi_rid];
      end
      if (ar_fire && !(r_last_fire && axi_rid == axi_arid)) begin
        id_count_q[axi_arid] <= id_count_q[axi_arid] + 1'b1;
      end
      if (r_last_fire && !(ar_fire && axi_rid == axi_arid)) begin
        id_count_q[axi_rid] <= id_count_q[axi_rid] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      id_class_q[axi_arid][id_wr_q[axi_arid]] <= issue_queue_q[issue_rd_q];
    end
  end

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_fill_error
    assign fill_error_event[eye] = r_last_fire && !r_class.mesh && (r_class.eye == 1'(eye))
        && r_burst_error;
  end

  a_issue_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    issue_count_q <= (ISSUE_PTR_W + 1)'(ISSUE_DEPTH));

  a_ar_was_issued :
  assert property (@(posedge clk) disable iff (!rst_n_sync) ar_fire |-> issue_count_q != '0);

  a_id_reads_bound :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    ar_fire |-> id_count_q[axi_arid] != 2'd2 || (r_last_fire && axi_rid == axi_arid));

  a_r_id_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n_sync) r_fire |-> id_count_q[axi_rid] != '0);

  // ===========================================================================
  // Video streams
  // ===========================================================================
  // Each eye keeps its own line-start slot. A start is taken into the slot
  // when it is free or handed on in the same cycle, and the slot hands its
  // line on once the line before has left the port. The slot keeps the width
  // in effect at the start, which is the width of the line's own frame.
  //
  // Every line carries the number of the frame whose start came last before
  // its own start, and it belongs to the current frame while that number is
  // the latest. A start or a first beat in the frame-start cycle itself
  // belongs to the old frame, because the frame start acts in that cycle.
  // The number is wide so that a line held over many frame starts is never
  // taken for a newer frame.
  localparam int FRAME_W = 16;

  logic               line_start;
  logic [FRAME_W-1:0] frame_q;

  assign line_start = seq_units_line_start && enable;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      frame_q <= '0;
    end else if (seq_units_frame_start) begin
      frame_q <= frame_q + 1'b1;
    end
  end

  logic [NUM_EYES-1:0]             line_sent_event;
  logic [NUM_EYES-1:0]             underflow_event;
  logic [NUM_EYES-1:0]             first_take_current;
  logic [NUM_EYES-1:0]             first_take_old;
  logic [NUM_EYES-1:0]             first_take_waited;
  logic [NUM_EYES-1:0][LINE_W-1:0] sending_line;

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_eye
    logic               take;
    logic               line_open_q;
    logic [ XPOS_W-1:0] beat_q;
    logic [ XPOS_W-1:0] last_beat_q;
    logic               slot_valid_q;
    logic [ XPOS_W-1:0] slot_width_q;
    logic               slot_handoff;
    logic               slot_accept;
    logic               sending_q;
    logic [ XPOS_W-1:0] line_beats;
    logic               first_offered_q;
    logic               underflow_mark_q;
    logic [ LINE_W-1:0] slot_line_q;
    logic [FRAME_W-1:0] slot_frame_q;
    logic [ LINE_W-1:0] sending_line_q;
    logic [FRAME_W-1:0] sending_frame_q;
    logic               sending_waited_q;
    logic               slot_current;
    logic               first_take;
    logic               first_current;
    logic               tuser_taken_q;
    logic [FRAME_W-1:0] tuser_frame_q;

    assign take = vid_tvalid[eye] && vid_tready[eye];

    // Line-start slot
    assign slot_handoff = slot_valid_q && !sending_q && !seq_units_early_vsync;
    assign slot_accept = line_start && (!slot_valid_q || slot_handoff);

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        slot_valid_q <= 1'b0;
        slot_width_q <= '0;
      end else begin
        if (slot_accept) begin
          slot_valid_q <= 1'b1;
          slot_width_q <= active_width;
        end else if (slot_handoff || seq_units_early_vsync) begin
          slot_valid_q <= 1'b0;
        end
      end
    end

    // Line being sent
    // A width below one beat still sends a single beat, so framing holds.
    assign line_beats = slot_width_q >> PIX_SHIFT;

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        sending_q   <= 1'b0;
        last_beat_q <= '0;
      end else if (slot_handoff) begin
        sending_q   <= 1'b1;
        last_beat_q <= (line_beats == '0) ? '0 : line_beats - 1'b1;
      end else if (take && vid_tlast[eye]) begin
        sending_q <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        line_open_q <= 1'b0;
        beat_q      <= '0;
      end else if (take) begin
        line_open_q <= !vid_tlast[eye];
        beat_q      <= vid_tlast[eye] ? '0 : beat_q + 1'b1;
      end
    end

    // Line number and frame of the waiting and the sent line
    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        slot_line_q  <= '0;
        slot_frame_q <= '0;
      end else if (slot_accept) begin
        slot_line_q  <= seq_units_line;
        slot_frame_q <= frame_q;
      end
    end

    assign slot_current = (slot_frame_q == frame_q) && !seq_units_frame_start;

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        sending_line_q   <= '0;
        sending_frame_q  <= '0;
        sending_waited_q <= 1'b0;
      end else if (slot_handoff) begin
        sending_line_q   <= slot_line_q;
        sending_frame_q  <= slot_frame_q;
        sending_waited_q <= !slot_current;
      end
    end

    assign first_take = take && !line_open_q;
    assign first_current = (sending_frame_q == frame_q) && !seq_units_frame_start;
    assign first_take_current[eye] = first_take && first_current;
    assign first_take_old[eye] = first_take && !first_current;
    assign first_take_waited[eye] = first_take && !first_current && sending_waited_q;
    assign sending_line[eye] = sending_line_q;

    // Frame of the latest tuser
    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        tuser_taken_q <= 1'b0;
        tuser_frame_q <= '0;
      end else if (take && vid_tuser[eye]) begin
        tuser_taken_q <= 1'b1;
        tuser_frame_q <= sending_frame_q;
      end
    end

    a_tvalid_low_in_reset :
    assert property (@(posedge clk) !rst_n_sync |-> !vid_tvalid[eye]);

    a_tvalid_hold :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      vid_tvalid[eye] && !vid_tready[eye] |=> vid_tvalid[eye]);

    a_payload_hold :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      vid_tvalid[eye] && !vid_tready[eye]
        |=> $stable(
        vid_tdata[eye]
    ) && $stable(
        vid_tuser[eye]
    ) && $stable(
        vid_tlast[eye]
    ));

    a_tuser_first_beat :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      vid_tvalid[eye] && vid_tuser[eye] |-> !line_open_q);

    // The tuser of a frame is the first beat of its own line 0, also when an
    // early vsync leaves that beat to be taken after the next frame start.
    // A frame whose line 0 is dropped or ignored carries no tuser.
    a_tuser_line0 :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      first_take |-> vid_tuser[eye] == (sending_line_q == '0));

    a_one_tuser_per_frame :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      take && vid_tuser[eye] |-> !tuser_taken_q || (sending_frame_q != tuser_frame_q));

    a_beat_of_started_line :
    assert property (@(posedge clk) disable iff (!rst_n_sync) vid_tvalid[eye] |-> sending_q);

    a_tlast_at_width :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      take |-> vid_tlast[eye] == (beat_q == last_beat_q));

    // Counter events at the port
    // An underflow line is marked by its count, which is made before its
    // first beat is offered, and is timed from that offer.
    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        first_offered_q  <= 1'b0;
        underflow_mark_q <= 1'b0;
      end else begin
        first_offered_q <= vid_tvalid[eye] && !line_open_q && !take;
        if (underflow_line[eye]) begin
          underflow_mark_q <= 1'b1;
        end else if (vid_tvalid[eye] && !line_open_q) begin
          underflow_mark_q <= 1'b0;
        end
      end
    end

    assign line_sent_event[eye] = take && vid_tlast[eye];
    assign underflow_event[eye] = vid_tvalid[eye] && !line_open_q && !first_offered_q
        && underflow_mark_q;

    a_underflow_before_offer :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      underflow_line[eye] |-> !vid_tvalid[eye] && !underflow_mark_q);
  end

  // ===========================================================================
  // First beats to the sequencer
  // ===========================================================================
  // The left-eye first beat of every line of the current frame is reported
  // one cycle after it is taken, and no other beat is.
  localparam int MEASURED_EYE = 0;

  logic              report_due_q;
  logic [LINE_W-1:0] report_line_q;
  logic              frame_early_q;
  logic              start_early;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      report_due_q  <= 1'b0;
      report_line_q <= '0;
    end else begin
      report_due_q <= first_take_current[MEASURED_EYE];
      if (first_take_current[MEASURED_EYE]) begin
        report_line_q <= sending_line[MEASURED_EYE];
      end
    end
  end

  a_first_beat_report_current :
  assert property (@(posedge clk) disable iff (!rst_n_sync) first_beat |-> report_due_q);

  a_first_beat_reported :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    report_due_q |-> first_beat && first_beat_line == report_line_q);

  // Old lines after a frame start
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      frame_early_q <= 1'b0;
    end else if (seq_units_frame_start) begin
      frame_early_q <= seq_units_early_vsync;
    end
  end

  assign start_early = seq_units_frame_start ? seq_units_early_vsync : frame_early_q;

  c_old_line_first_beat :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    first_take_old[MEASURED_EYE] && !start_early);

  c_waiting_old_line_first_beat :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    first_take_waited[MEASURED_EYE] && !start_early);

  c_old_line_first_beat_early_vsync :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
    first_take_old[MEASURED_EYE] && start_early);

  // ===========================================================================
  // Counter reads
  // ===========================================================================
  // A read that completes READ_CYCLES or more cycles after an event at the
  // port sees it, and no read sees an event later than its own completion.
  // Around a counter clear the bounds leave CLEAR_MARGIN cycles each side
  // open, because an event close to the clear may count either way.
  localparam int COUNT_W = 32;
  localparam int CLEAR_MARGIN = 8;
  localparam int HISTORY = 16;
  localparam int CHECKS = 3 * NUM_EYES;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER_CLEAR = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_EYE_COUNTERS = 12'h300;
  localparam logic [APB_ADDR_W-1:0] EYE_COUNTER_STRIDE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] OFFSET_UNDERFLOW_LINES = 12'h000;
  localparam logic [APB_ADDR_W-1:0] OFFSET_FILL_ERRORS = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] OFFSET_LINES_SENT = 12'h020;
  localparam int LINES_SENT_READ_CYCLES = 3;
  localparam int UNDERFLOW_READ_CYCLES = 0;
  localparam int FILL_ERRORS_READ_CYCLES = 5;

  typedef logic [COUNT_W-1:0] count_t;

  logic              read_done;
  logic              counter_clear;
  logic [CHECKS-1:0] check_event;

  assign read_done = apb_psel && apb_penable && apb_pready && !apb_pwrite;
  assign counter_clear = apb_psel && apb_penable && apb_pready && apb_pwrite
      && (apb_paddr == ADDR_COUNTER_CLEAR) && apb_pwdata_clear;

  for (genvar check = 0; check < CHECKS; check++) begin : g_read
    localparam int EYE = check % NUM_EYES;
    localparam int KIND = check / NUM_EYES;
    localparam logic [APB_ADDR_W-1:0] OFFSET = (KIND == 0) ? OFFSET_LINES_SENT :
        (KIND == 1) ? OFFSET_UNDERFLOW_LINES : OFFSET_FILL_ERRORS;
    localparam logic [APB_ADDR_W-1:0] ADDR = ADDR_EYE_COUNTERS
        + APB_ADDR_W'(EYE) * EYE_COUNTER_STRIDE + OFFSET;
    localparam int READ_CYCLES = (KIND == 0) ? LINES_SENT_READ_CYCLES :
        (KIND == 1) ? UNDERFLOW_READ_CYCLES : FILL_ERRORS_READ_CYCLES;

    if (KIND == 0) begin : g_lines_sent
      assign check_event[check] = line_sent_event[EYE];
    end else if (KIND == 1) begin : g_underflow
      assign check_event[check] = underflow_event[EYE];
    end else begin : g_fill_errors
      assign check_event[check] = fill_error_event[EYE];
    end

    // Events up to and including this cycle, and their history
    count_t                         events_q;
    count_t                         events;
    count_t [          HISTORY-1:0] history_q;
    count_t                         seen_base_q;
    count_t                         due_base_q;
    logic   [$clog2(HISTORY+1)-1:0] since_clear_q;
    count_t                         due;
    count_t                         seen;
    logic                           due_valid;

    assign events = events_q + COUNT_W'(check_event[check]);

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        events_q  <= '0;
        history_q <= '0;
      end else begin
        events_q  <= events;
        history_q <= {history_q[HISTORY-2:0], events};
      end
    end

    // Clear window
    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        since_clear_q <= '1;
        seen_base_q   <= '0;
        due_base_q    <= '0;
      end else if (counter_clear) begin
        since_clear_q <= '0;
        seen_base_q   <= history_q[CLEAR_MARGIN-1];
      end else if (since_clear_q != '1) begin
        since_clear_q <= since_clear_q + 1'b1;
        if (32'(since_clear_q) == CLEAR_MARGIN - 1) begin
          due_base_q <= events_q;
        end
      end
    end

    if (READ_CYCLES == 0) begin : g_due_now
      assign due = events;
    end else begin : g_due_past
      assign due = history_q[READ_CYCLES-1];
    end

    assign due_valid = (since_clear_q == '1) || (32'(since_clear_q) >= CLEAR_MARGIN + READ_CYCLES);
    assign seen = events - seen_base_q;

    a_read_sees_event :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      read_done && apb_paddr == ADDR && due_valid |-> apb_prdata >= due - due_base_q);

    a_read_sees_no_later_event :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      read_done && apb_paddr == ADDR |-> apb_prdata <= seen);
  end

endmodule

bind bat_top bat_top_chk #(
    .PIX_PER_CLK(PIX_PER_CLK),
    .OUTSTANDING(OUTSTANDING)
) u_bat_top_chk (
    .clk                  (clk),
    .rst_n_sync           (rst_n_sync),
    .axi_arvalid          (axi_arvalid),
    .axi_arready          (axi_arready),
    .axi_arid             (axi_arid),
    .axi_araddr           (axi_araddr),
    .axi_arlen            (axi_arlen),
    .axi_arsize           (axi_arsize),
    .axi_arburst          (axi_arburst),
    .axi_arcache          (axi_arcache),
    .axi_arprot           (axi_arprot),
    .axi_arlock           (axi_arlock),
    .axi_arqos            (axi_arqos),
    .axi_rvalid           (axi_rvalid),
    .axi_rready           (axi_rready),
    .axi_rid              (axi_rid),
    .axi_rresp            (axi_rresp),
    .axi_rlast            (axi_rlast),
    .mesh_axi_req_valid   (mesh_axi_req_valid),
    .axi_mesh_req_ready   (axi_mesh_req_ready),
    .tag_axi_miss_valid   (tag_axi_miss_valid),
    .axi_tag_miss_ready   (axi_tag_miss_ready),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pwrite           (apb_pwrite),
    .apb_paddr            (apb_paddr),
    .apb_pwdata_clear     (apb_pwdata[0]),
    .apb_prdata           (apb_prdata),
    .apb_pready           (apb_pready),
    .vid_tdata            (vid_tdata),
    .vid_tvalid           (vid_tvalid),
    .vid_tready           (vid_tready),
    .vid_tuser            (vid_tuser),
    .vid_tlast            (vid_tlast),
    .seq_units_frame_start(seq_units_frame_start),
    .seq_units_early_vsync(seq_units_early_vsync),
    .seq_units_line_start (seq_units_line_start),
    .seq_units_line       (seq_units_line),
    .enable               (regs_frame_cfg.enable),
    .active_width         (regs_frame_cfg.active_width),
    .underflow_line       ({eye_regs_events[1].underflow_line, eye_regs_events[0].underflow_line}),
    .first_beat           (rob_seq_first_beat[0]),
    .first_beat_line      (rob_seq_first_beat_line[0])
);
