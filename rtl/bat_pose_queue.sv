// =============================================================================
// bat_pose_queue.sv: eight-entry timestamped pose queue
// =============================================================================

module bat_pose_queue
  import bat_pkg::*;
#(
    parameter  int DEPTH   = 8,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                         regs_pose_push,
    input bat_pose_entry_t              regs_pose_entry,
    input logic                         seq_regs_latch,
    input logic            [TIME_W-1:0] regs_pose_time_next,

    output bat_pose_t               pose_regs_latched,
    output logic                    pose_regs_stale,
    output logic                    pose_regs_drop,
    output logic      [COUNT_W-1:0] pose_regs_count
);

  localparam logic signed [QUAT_W-1:0] QUAT_ONE = {2'b01, {QUAT_FRAC{1'b0}}};

  bat_pose_entry_t               entry_q       [DEPTH];
  logic            [  DEPTH-1:0] due_q;
  logic            [  PTR_W-1:0] head_q;
  logic            [COUNT_W-1:0] count_q;
  bat_pose_t                     latched_q;

  // ===========================================================================
  // Selection at a latch
  // ===========================================================================
  // Due flags are computed one cycle ahead against the next time base value,
  // so the latch only rotates and priority-encodes them.
  logic            [  DEPTH-1:0] due_ordered;
  logic                          select_found;
  logic            [  PTR_W-1:0] select_offset;
  logic            [  PTR_W-1:0] select_slot;

  always_comb begin
    for (int position = 0; position < DEPTH; position++) begin
      due_ordered[position] = due_q[head_q+PTR_W'(position)] && (COUNT_W'(position) < count_q);
    end
  end

  always_comb begin
    select_found  = 1'b0;
    select_offset = '0;
    for (int position = 0; position < DEPTH; position++) begin
      if (due_ordered[position]) begin
        select_found  = 1'b1;
        select_offset = PTR_W'(position);
      end
    end
  end

  assign select_slot = head_q + select_offset;

  // ===========================================================================
  // Queue pointers
  // ===========================================================================
  // The latch removes its entries before a push of the same cycle is placed,
  // so a push into a full queue drops an entry only if the latch freed none.
  logic               latch_take;
  logic [COUNT_W-1:0] remove_count;
  logic [  PTR_W-1:0] head_after_latch;
  logic [COUNT_W-1:0] count_after_latch;
  logic               push_drop;
  logic [  PTR_W-1:0] push_slot;
  logic [  PTR_W-1:0] head_next;
  logic [COUNT_W-1:0] count_next;

  assign latch_take        = seq_regs_latch && select_found;
  assign remove_count      = latch_take ? COUNT_W'(select_offset) + COUNT_W'(1) : '0;
  assign head_after_latch  = head_q + PTR_W'(remove_count);
  assign count_after_latch = count_q - remove_count;
  assign push_drop         = regs_pose_push && (count_after_latch == COUNT_W'(DEPTH));
  assign push_slot         = head_after_latch + PTR_W'(count_after_latch);

  always_comb begin
    head_next  = head_after_latch;
    count_next = count_after_latch;
    if (regs_pose_push) begin
      if (push_drop) begin
        head_next = head_after_latch + PTR_W'(1);
      end else begin
        count_next = count_after_latch + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (seq_regs_latch || regs_pose_push) begin
      head_q  <= head_next;
      count_q <= count_next;
    end
  end

  // ===========================================================================
  // Entry storage
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (regs_pose_push) begin
      entry_q[push_slot] <= regs_pose_entry;
    end
  end

  // ===========================================================================
  // Due flags
  // ===========================================================================
  // The time base steps by one every cycle, so a stored entry becomes due in
  // the cycle its timestamp equals the next time value and stays due until
  // the time base wraps to zero. An equality per entry replaces a magnitude
  // compare, and only a push needs one.
  logic push_due;
  logic time_wrap;

  assign push_due  = (regs_pose_entry.timestamp <= regs_pose_time_next);
  assign time_wrap = (regs_pose_time_next == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (regs_pose_push && (push_slot == PTR_W'(slot))) begin
          due_q[slot] <= push_due;
        end else begin
          due_q[slot] <= (due_q[slot] && !time_wrap) ||
              (entry_q[slot].timestamp == regs_pose_time_next);
        end
      end
    end
  end

  // ===========================================================================
  // Latched pose
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latched_q    <= '0;
      latched_q.qw <= QUAT_ONE;
    end else if (latch_take) begin
      latched_q <= entry_q[select_slot].pose;
    end
  end

  assign pose_regs_latched = latched_q;
  assign pose_regs_stale   = seq_regs_latch && !select_found;
  assign pose_regs_drop    = push_drop;
  assign pose_regs_count   = count_q;

endmodule
