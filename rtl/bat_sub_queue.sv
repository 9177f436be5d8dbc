// =============================================================================
// bat_sub_queue.sv: submission queue, buffer in use and retire FIFO
// =============================================================================

module bat_sub_queue
  import bat_pkg::*;
#(
    parameter  int PENDING_DEPTH  = 4,
    parameter  int RETIRE_DEPTH   = 8,
    localparam int PENDING_PTR_W  = $clog2(PENDING_DEPTH),
    localparam int PENDING_CNT_W  = $clog2(PENDING_DEPTH + 1),
    localparam int RETIRE_PTR_W   = $clog2(RETIRE_DEPTH),
    localparam int RETIRE_CNT_W   = $clog2(RETIRE_DEPTH + 1),
    localparam int RETIRE_BURST   = PENDING_DEPTH,
    localparam int RETIRE_BURST_W = $clog2(RETIRE_BURST + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic            regs_sub_submit,
    input bat_submission_t regs_sub_entry,
    input logic            seq_regs_frame_start,
    input logic            regs_retire_pop,

    output bat_submission_t                      sub_regs_current,
    output logic                                 sub_regs_current_valid,
    output logic                                 sub_regs_buffer_changed,
    output logic            [ PENDING_CNT_W-1:0] sub_regs_pending_count,
    output logic                                 sub_regs_retire_valid,
    output logic            [      SUB_ID_W-1:0] sub_regs_retire_id,
    output logic            [  RETIRE_CNT_W-1:0] sub_regs_retire_count,
    output logic                                 sub_regs_drop,
    output logic                                 sub_regs_retire_event,
    output logic            [RETIRE_BURST_W-1:0] sub_regs_retire_lost
);

  logic            [     SUB_ID_W-1:0] pending_id_q    [PENDING_DEPTH];
  bat_submission_t                     newest_q;
  logic            [PENDING_PTR_W-1:0] pending_head_q;
  logic            [PENDING_CNT_W-1:0] pending_count_q;
  bat_submission_t                     current_q;
  logic                                current_valid_q;
  logic                                changed_q;

  // ===========================================================================
  // Selection at a frame start
  // ===========================================================================
  // The frame start acts before a submission of the same cycle, so the new
  // entry stays pending and a frame start never meets a full queue on push.
  logic                                frame_take;
  logic            [PENDING_PTR_W-1:0] newest_slot;
  logic            [PENDING_CNT_W-1:0] older_count;

  assign frame_take  = seq_regs_frame_start && (pending_count_q != '0);
  assign newest_slot = pending_head_q + PENDING_PTR_W'(pending_count_q - PENDING_CNT_W'(1));
  assign older_count = pending_count_q - PENDING_CNT_W'(1);

  logic [PENDING_PTR_W-1:0] head_after_frame;
  logic [PENDING_CNT_W-1:0] count_after_frame;
  logic                     submit_drop;
  logic [PENDING_PTR_W-1:0] submit_slot;
  logic [PENDING_PTR_W-1:0] head_next;
  logic [PENDING_CNT_W-1:0] count_next;

  assign head_after_frame = frame_take ? newest_slot + PENDING_PTR_W'(1) : pending_head_q;
  assign count_after_frame = frame_take ? '0 : pending_count_q;
  assign submit_drop = regs_sub_submit && (count_after_frame == PENDING_CNT_W'(PENDING_DEPTH));
  assign submit_slot = head_after_frame + PENDING_PTR_W'(count_after_frame);

  always_comb begin
    head_next  = head_after_frame;
    count_next = count_after_frame;
    if (regs_sub_submit) begin
      if (submit_drop) begin
        head_next = head_after_frame + PENDING_PTR_W'(1);
      end else begin
        count_next = count_after_frame + PENDING_CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_head_q  <= '0;
      pending_count_q <= '0;
    end else if (seq_regs_frame_start || regs_sub_submit) begin
      pending_head_q  <= head_next;
      pending_count_q <= count_next;
    end
  end

  // A frame start takes the newest entry and retires the older ones by ID, so
  // only the newest entry is kept whole and the others keep just their IDs.
  always_ff @(posedge clk) begin
    if (regs_sub_submit) begin
      pending_id_q[submit_slot] <= regs_sub_entry.id;
      newest_q                  <= regs_sub_entry;
    end
  end

  // ===========================================================================
  // Buffer in use
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
      current_q       <= '0;
    end else if (frame_take) begin
      current_valid_q <= 1'b1;
      current_q       <= newest_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      changed_q <= 1'b0;
    end else begin
      changed_q <= frame_take;
    end
  end

  // ===========================================================================
  // Retirements of this cycle
  // ===========================================================================
  // A frame start retires the older pending entries oldest first and then the
  // buffer it replaces. A drop retires the oldest pending entry.
  logic [  RETIRE_BURST-1:0][SUB_ID_W-1:0] retire_ids;
  logic [RETIRE_BURST_W-1:0]               retire_new;

  always_comb begin
    retire_ids = '0;
    retire_new = '0;
    if (frame_take) begin
      for (int item = 0; item < RETIRE_BURST; item++) begin
        if (PENDING_CNT_W'(item) < older_count) begin
          retire_ids[item] = pending_id_q[pending_head_q+PENDING_PTR_W'(item)];
        end else if (PENDING_CNT_W'(item) == older_count) begin
          retire_ids[item] = current_q.id;
        end
      end
      retire_new = older_count + RETIRE_BURST_W'(current_valid_q);
    end else if (submit_drop) begin
      retire_ids[0] = pending_id_q[head_after_frame];
      retire_new    = RETIRE_BURST_W'(1);
    end
  end

  // ===========================================================================
  // Retire FIFO
  // ===========================================================================
  // A pop of the same cycle frees its slot before the new IDs are placed.
  logic [      SUB_ID_W-1:0] retire_q       [RETIRE_DEPTH];
  logic [  RETIRE_PTR_W-1:0] retire_head_q;
  logic [  RETIRE_CNT_W-1:0] retire_count_q;
  logic                      retire_pop;
  logic [  RETIRE_CNT_W-1:0] retire_space;
  logic [RETIRE_BURST_W-1:0] retire_accept;
  logic [  RETIRE_PTR_W-1:0] retire_tail;

  assign retire_pop = regs_retire_pop && (retire_count_q != '0);
  assign retire_space = RETIRE_CNT_W'(RETIRE_DEPTH) - retire_count_q + RETIRE_CNT_W'(retire_pop);
  assign retire_accept = (RETIRE_CNT_W'(retire_new) > retire_space) ?
      RETIRE_BURST_W'(retire_space) : retire_new;
  assign retire_tail = retire_head_q + RETIRE_PTR_W'(retire_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_head_q  <= '0;
      retire_count_q <= '0;
    end else if (retire_pop || (retire_new != '0)) begin
      retire_head_q  <= retire_head_q + RETIRE_PTR_W'(retire_pop);
      retire_count_q <= retire_count_q - RETIRE_CNT_W'(retire_pop) + RETIRE_CNT_W'(retire_accept);
    end
  end

  always_ff @(posedge clk) begin
    for (int item = 0; item < RETIRE_BURST; item++) begin
      if (RETIRE_BURST_W'(item) < retire_accept) begin
        retire_q[retire_tail+RETIRE_PTR_W'(item)] <= retire_ids[item];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign sub_regs_current        = current_q;
  assign sub_regs_current_valid  = current_valid_q;
  assign sub_regs_buffer_changed = changed_q;
  assign sub_regs_pending_count  = pending_count_q;
  assign sub_regs_retire_valid   = (retire_count_q != '0);
  assign sub_regs_retire_id      = retire_q[retire_head_q];
  assign sub_regs_retire_count   = retire_count_q;
  assign sub_regs_drop           = submit_drop;
  assign sub_regs_retire_event   = (retire_new != '0);
  assign sub_regs_retire_lost    = retire_new - retire_accept;

endmodule
