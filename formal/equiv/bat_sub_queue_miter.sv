// =============================================================================
// bat_sub_queue_miter.sv: product against head-reset mutant
// =============================================================================

module bat_sub_queue_miter
  import bat_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            regs_sub_submit,
    input bat_submission_t regs_sub_entry,
    input logic            seq_regs_frame_start,
    input logic            regs_retire_pop
);

  localparam int PENDING_DEPTH = 4;
  localparam int RETIRE_DEPTH = 8;
  localparam int PENDING_CNT_W = $clog2(PENDING_DEPTH + 1);
  localparam int RETIRE_CNT_W = $clog2(RETIRE_DEPTH + 1);
  localparam int RETIRE_BURST_W = $clog2(PENDING_DEPTH + 1);

  typedef struct packed {
    bat_submission_t           current;
    logic                      current_valid;
    logic                      buffer_changed;
    logic [PENDING_CNT_W-1:0]  pending_count;
    logic                      retire_valid;
    logic [SUB_ID_W-1:0]       retire_id;
    logic [RETIRE_CNT_W-1:0]   retire_count;
    logic                      drop;
    logic                      retire_event;
    logic [RETIRE_BURST_W-1:0] retire_lost;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  // The initial value selects the reset step of the proof only.
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (!first_q || !rst_n);
  end

  // ===========================================================================
  // Both copies on the same inputs
  // ===========================================================================
  bat_sub_queue_gold u_gold (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_sub_submit        (regs_sub_submit),
      .regs_sub_entry         (regs_sub_entry),
      .seq_regs_frame_start   (seq_regs_frame_start),
      .regs_retire_pop        (regs_retire_pop),
      .sub_regs_current       (gold.current),
      .sub_regs_current_valid (gold.current_valid),
      .sub_regs_buffer_changed(gold.buffer_changed),
      .sub_regs_pending_count (gold.pending_count),
      .sub_regs_retire_valid  (gold.retire_valid),
      .sub_regs_retire_id     (gold.retire_id),
      .sub_regs_retire_count  (gold.retire_count),
      .sub_regs_drop          (gold.drop),
      .sub_regs_retire_event  (gold.retire_event),
      .sub_regs_retire_lost   (gold.retire_lost)
  );

  bat_sub_queue_gate u_gate (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_sub_submit        (regs_sub_submit),
      .regs_sub_entry         (regs_sub_entry),
      .seq_regs_frame_start   (seq_regs_frame_start),
      .regs_retire_pop        (regs_retire_pop),
      .sub_regs_current       (gate.current),
      .sub_regs_current_valid (gate.current_valid),
      .sub_regs_buffer_changed(gate.buffer_changed),
      .sub_regs_pending_count (gate.pending_count),
      .sub_regs_retire_valid  (gate.retire_valid),
      .sub_regs_retire_id     (gate.retire_id),
      .sub_regs_retire_count  (gate.retire_count),
      .sub_regs_drop          (gate.drop),
      .sub_regs_retire_event  (gate.retire_event),
      .sub_regs_retire_lost   (gate.retire_lost)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // The retire FIFO storage has no reset, so its head is compared only while
  // the FIFO holds an ID.
  always_comb begin
    if (!first_q && rst_n) begin
      a_current : assert (gold.current == gate.current);
      a_current_valid : assert (gold.current_valid == gate.current_valid);
      a_buffer_changed : assert (gold.buffer_changed == gate.buffer_changed);
      a_pending_count : assert (gold.pending_count == gate.pending_count);
      a_retire_valid : assert (gold.retire_valid == gate.retire_valid);
      a_retire_id : assert (!gold.retire_valid || gold.retire_id == gate.retire_id);
      a_retire_count : assert (gold.retire_count == gate.retire_count);
      a_drop : assert (gold.drop == gate.drop);
      a_retire_event : assert (gold.retire_event == gate.retire_event);
      a_retire_lost : assert (gold.retire_lost == gate.retire_lost);
    end
  end

  // ===========================================================================
  // Invariant relating the two copies
  // ===========================================================================
  // The mutant keeps every entry three slots further round the ring. These
  // lemmas make the output checks provable by induction.
  localparam int PENDING_PTR_W = $clog2(PENDING_DEPTH);
  localparam int RETIRE_PTR_W = $clog2(RETIRE_DEPTH);
  localparam logic [PENDING_PTR_W-1:0] HEAD_OFFSET = PENDING_PTR_W'(PENDING_DEPTH - 1);

  always_comb begin
    if (!first_q) begin
      l_head : assert (u_gate.pending_head_q == u_gold.pending_head_q + HEAD_OFFSET);
      l_count : assert (u_gate.pending_count_q == u_gold.pending_count_q);
      l_current : assert (u_gate.current_q == u_gold.current_q);
      l_current_valid : assert (u_gate.current_valid_q == u_gold.current_valid_q);
      l_changed : assert (u_gate.changed_q == u_gold.changed_q);
      l_retire_head : assert (u_gate.retire_head_q == u_gold.retire_head_q);
      l_retire_count : assert (u_gate.retire_count_q == u_gold.retire_count_q);
      l_count_range : assert (u_gold.pending_count_q <= PENDING_CNT_W'(PENDING_DEPTH));
      l_retire_range : assert (u_gold.retire_count_q <= RETIRE_CNT_W'(RETIRE_DEPTH));
    end
  end

  for (genvar slot = 0; slot < PENDING_DEPTH; slot++) begin : g_pending
    logic [PENDING_PTR_W-1:0] gold_slot;
    logic [PENDING_PTR_W-1:0] gate_slot;

    assign gold_slot = u_gold.pending_head_q + PENDING_PTR_W'(slot);
    assign gate_slot = u_gate.pending_head_q + PENDING_PTR_W'(slot);

    always_comb begin
      if (!first_q && PENDING_CNT_W'(slot) < u_gold.pending_count_q) begin
        l_entry_id : assert (u_gate.pending_id_q[gate_slot] == u_gold.pending_id_q[gold_slot]);
      end
    end
  end

  // Every pending entry follows a submit, which writes the newest entry
  always_comb begin
    if (!first_q && (u_gold.pending_count_q != '0)) begin
      l_newest : assert (u_gate.newest_q == u_gold.newest_q);
    end
  end

  for (genvar slot = 0; slot < RETIRE_DEPTH; slot++) begin : g_retire
    logic [RETIRE_PTR_W-1:0] place;

    assign place = u_gold.retire_head_q + RETIRE_PTR_W'(slot);

    always_comb begin
      if (!first_q && RETIRE_CNT_W'(slot) < u_gold.retire_count_q) begin
        l_retire : assert (u_gate.retire_q[place] == u_gold.retire_q[place]);
      end
    end
  end

endmodule
