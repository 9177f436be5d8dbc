// =============================================================================
// bat_axi_tracker_formal.sv: tracker entry and free list properties
// =============================================================================

module bat_axi_tracker_formal
  import bat_pkg::*;
#(
    parameter  int OUTSTANDING = 512,
    parameter  int ENTRY_W     = 64,
    parameter  int BEAT_CNT_W  = 4,
    localparam int INDEX_W     = $clog2(OUTSTANDING)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  alloc_ready,
    input logic [   INDEX_W-1:0] alloc_index,
    input logic                  alloc_en,
    input logic [   ENTRY_W-1:0] alloc_entry,
    input logic                  beat_valid_s1,
    input logic [  AXI_ID_W-1:0] beat_id_s1,
    input logic                  beat_last_s1,
    input logic [   INDEX_W-1:0] lookup_index_s1,
    input logic                  beat_valid_s2,
    input logic [   ENTRY_W-1:0] beat_entry_s2,
    input logic [BEAT_CNT_W-1:0] beat_number_s2,
    input logic                  free_push_valid,
    input logic [   INDEX_W-1:0] beat_index_s2
);

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  // The proof starts from an arbitrary state, so the initial value here only
  // selects the reset cycle and is not relied on by the design.
  logic first_q = 1'b1;
  logic checks_on;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (first_q != rst_n);
  end

  assign checks_on = !first_q;

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reads are issued only when an entry is ready. A beat carries the ID of a
  // read still on the bus and belongs to the oldest such read, as AXI orders
  // the data of one ID, and the last beat ends that read. The ID of an entry
  // is its low index bits, so at most two reads share an ID.
  localparam int ID_COUNT = 1 << AXI_ID_W;
  localparam int IDS_USED = (OUTSTANDING < ID_COUNT) ? OUTSTANDING : ID_COUNT;
  localparam int USED_W = (IDS_USED > 1) ? $clog2(IDS_USED) : 1;

  logic [IDS_USED-1:0][1:0] reads_q;
  logic [IDS_USED-1:0][INDEX_W-1:0] oldest_q;
  logic [IDS_USED-1:0][INDEX_W-1:0] newest_q;
  logic [USED_W-1:0] beat_slot_s1;
  logic [USED_W-1:0] alloc_slot;
  logic [INDEX_W-1:0] beat_index_s1;
  logic beat_end_s1;

  assign beat_slot_s1 = USED_W'(beat_id_s1);
  assign alloc_slot = USED_W'(alloc_index);
  assign beat_index_s1 = oldest_q[beat_slot_s1];
  assign beat_end_s1 = beat_valid_s1 && beat_last_s1;

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      reads_q <= '0;
    end else begin
      for (int slot = 0; slot < IDS_USED; slot++) begin
        logic ends;
        logic starts;
        ends   = beat_end_s1 && beat_slot_s1 == USED_W'(slot);
        starts = alloc_en && alloc_slot == USED_W'(slot);
        if (ends) begin
          oldest_q[slot] <= newest_q[slot];
        end
        if (starts && (reads_q[slot] == 2'd0 || (reads_q[slot] == 2'd1 && ends))) begin
          oldest_q[slot] <= alloc_index;
        end
        if (starts) begin
          newest_q[slot] <= alloc_index;
        end
        reads_q[slot] <= reads_q[slot] + 2'(starts) - 2'(ends);
      end
    end
  end

  always_comb begin
    assume (!checks_on || !alloc_en || alloc_ready);
  end

  always_comb begin
    assume (!checks_on || !beat_valid_s1 || int'(beat_id_s1) < IDS_USED);
  end

  always_comb begin
    assume (!checks_on || !beat_valid_s1 || reads_q[beat_slot_s1] != 2'd0);
  end

  // ===========================================================================
  // Return order per ID
  // ===========================================================================
  always_comb begin
    a_beat_to_oldest : assert (!checks_on || !beat_valid_s1 || lookup_index_s1 == beat_index_s1);
  end

  // Shows that the environment lets two reads of one ID be in flight when a
  // beat returns, so the order check above is not vacuous
  always_comb begin
    c_beat_with_two_reads : cover (checks_on && beat_valid_s1 && reads_q[beat_slot_s1] == 2'd2);
  end

  // ===========================================================================
  // Allocation and release
  // ===========================================================================
  // An entry is held from its allocation until its index enters the free list
  logic [OUTSTANDING-1:0] held_q;

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      held_q <= '0;
    end else begin
      if (free_push_valid) begin
        held_q[beat_index_s2] <= 1'b0;
      end
      if (alloc_en) begin
        held_q[alloc_index] <= 1'b1;
      end
    end
  end

  always_comb begin
    a_alloc_free_entry : assert (!checks_on || !alloc_en || !held_q[alloc_index]);
  end

  always_comb begin
    a_release_held_entry : assert (!checks_on || !free_push_valid || held_q[beat_index_s2]);
  end

  always_comb begin
    a_ready_while_free : assert (!checks_on || held_q == '1 || alloc_ready);
  end

  // ===========================================================================
  // Watched entry
  // ===========================================================================
  // One entry, chosen by the solver at the start, keeps the record written at
  // its allocation and counts its beats. Every beat that lands in it must
  // return that record and its own beat number.
  logic [INDEX_W-1:0] watch_index;
  logic [ENTRY_W-1:0] watch_entry_q;
  logic [BEAT_CNT_W-1:0] watch_beats_q;
  logic watch_beat_s2;

  always_ff @(posedge clk) watch_index <= watch_index;

  assign watch_beat_s2 = beat_valid_s2 && beat_index_s2 == watch_index;

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      watch_beats_q <= '0;
    end else if (watch_beat_s2) begin
      watch_beats_q <= free_push_valid ? '0 : watch_beats_q + BEAT_CNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_en && alloc_index == watch_index) begin
      watch_entry_q <= alloc_entry;
    end
  end

  always_comb begin
    a_watch_held : assert (!checks_on || !watch_beat_s2 || held_q[watch_index]);
  end

  always_comb begin
    a_watch_entry : assert (!checks_on || !watch_beat_s2 || beat_entry_s2 == watch_entry_q);
  end

  always_comb begin
    a_watch_beat_number : assert (!checks_on || !watch_beat_s2 || beat_number_s2 == watch_beats_q);
  end

endmodule

bind bat_axi_tracker bat_axi_tracker_formal #(
    .OUTSTANDING(OUTSTANDING),
    .ENTRY_W    (ENTRY_W),
    .BEAT_CNT_W (BEAT_CNT_W)
) u_bat_axi_tracker_formal (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_ready    (alloc_ready),
    .alloc_index    (alloc_index),
    .alloc_en       (alloc_en),
    .alloc_entry    (alloc_entry),
    .beat_valid_s1  (beat_valid_s1),
    .beat_id_s1     (beat_id_s1),
    .beat_last_s1   (beat_last_s1),
    .lookup_index_s1(lookup_index_s1),
    .beat_valid_s2  (beat_valid_s2),
    .beat_entry_s2  (beat_entry_s2),
    .beat_number_s2 (beat_number_s2),
    .free_push_valid(free_push_valid),
    .beat_index_s2  (beat_index_s2)
);
