// =============================================================================
// bat_axi_tracker_chk.sv: tracker entry and per-ID order checks
// =============================================================================

module bat_axi_tracker_chk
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
    input logic                  beat_valid_s1,
    input logic [  AXI_ID_W-1:0] beat_id_s1,
    input logic                  beat_last_s1,
    input logic [   INDEX_W-1:0] lookup_index_s1,
    input logic                  free_push_valid,
    input logic [   INDEX_W-1:0] beat_index_s2,
    input logic [   ENTRY_W-1:0] alloc_entry,
    input logic                  beat_valid_s2,
    input logic [   ENTRY_W-1:0] beat_entry_s2,
    input logic [BEAT_CNT_W-1:0] beat_number_s2,
    input logic                  read_copy_s1,
    input logic                  write_copy
);

  localparam int ID_COUNT = 1 << AXI_ID_W;

  // ===========================================================================
  // Start of checking
  // ===========================================================================
  // Nothing has a defined value before the first reset edge, so the checks
  // start at the second rising clock edge.
  logic [1:0] edges_q = 2'b00;
  logic checks_on;

  always @(posedge clk) edges_q <= {edges_q[0], 1'b1};

  assign checks_on = edges_q[1];

  // ===========================================================================
  // Shadow of busy entries and per-ID issue order
  // ===========================================================================
  logic [OUTSTANDING-1:0] busy_q;
  int unsigned id_order[ID_COUNT][$];
  int unsigned oldest_of_beat_id;
  int unsigned reads_of_beat_id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q = '0;
      foreach (id_order[id]) id_order[id].delete();
    end else begin
      if (beat_valid_s1 && beat_last_s1 && id_order[beat_id_s1].size() != 0) begin
        void'(id_order[beat_id_s1].pop_front());
      end
      if (free_push_valid) begin
        busy_q[beat_index_s2] = 1'b0;
      end
      if (alloc_en) begin
        busy_q[alloc_index] = 1'b1;
        id_order[32'(alloc_index)%ID_COUNT].push_back(32'(alloc_index));
      end
    end
  end

  always_comb begin
    reads_of_beat_id  = id_order[beat_id_s1].size();
    oldest_of_beat_id = (reads_of_beat_id != 0) ? id_order[beat_id_s1][0] : 0;
  end

  // ===========================================================================
  // Allocation and release
  // ===========================================================================
  a_alloc_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) alloc_en |-> alloc_ready);

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) alloc_en |-> !busy_q[alloc_index]);

  a_release_busy_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) free_push_valid |-> busy_q[beat_index_s2]);

  a_ready_while_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (busy_q != '1) |-> alloc_ready);

  // ===========================================================================
  // Entry store copies
  // ===========================================================================
  // A record is written into the copy the beat of that cycle does not read
  a_write_other_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    alloc_en && beat_valid_s1 |-> write_copy != read_copy_s1);

  // Issues beside a beat read, counted for the test in a tracker that issued
  longint unsigned alloc_count = 0;
  longint unsigned split_count = 0;

  always @(posedge clk) begin
    if (rst_n && checks_on && alloc_en) begin
      alloc_count <= alloc_count + 1;
      if (beat_valid_s1) begin
        split_count <= split_count + 1;
      end
    end
  end

  final begin
    if ($test$plusargs("need_copy_split") && alloc_count != 0) begin
      $display("bat_axi_tracker_chk: %0d of %0d issues beside a beat read", split_count,
               alloc_count);
      if (split_count == 0) begin
        $error("bat_axi_tracker_chk: no issue met a beat read");
      end
    end
  end

  // ===========================================================================
  // Beat to entry
  // ===========================================================================
  a_beat_has_read :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) beat_valid_s1 |-> reads_of_beat_id != 0);

  a_beat_to_oldest :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    beat_valid_s1 && reads_of_beat_id != 0 |-> 32'(lookup_index_s1) == oldest_of_beat_id);

  // ===========================================================================
  // Properties shared with the formal proof
  // ===========================================================================
  // Each entry keeps the record written at its allocation and counts its
  // beats, and every beat that lands in it returns both.
  logic [OUTSTANDING-1:0][ENTRY_W-1:0] entry_record_q;
  logic [OUTSTANDING-1:0][BEAT_CNT_W-1:0] entry_beats_q;

  always_ff @(posedge clk) begin
    if (alloc_en) begin
      entry_record_q[alloc_index] <= alloc_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_beats_q <= '0;
    end else if (beat_valid_s2) begin
      entry_beats_q[beat_index_s2] <= free_push_valid ? '0 : entry_beats_q[beat_index_s2] + 1'b1;
    end
  end

  a_beat_busy_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    beat_valid_s2 |-> busy_q[beat_index_s2]);

  a_beat_entry_record :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    beat_valid_s2 |-> beat_entry_s2 == entry_record_q[beat_index_s2]);

  a_beat_number :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    beat_valid_s2 |-> beat_number_s2 == entry_beats_q[beat_index_s2]);

endmodule

bind bat_axi_tracker bat_axi_tracker_chk #(
    .OUTSTANDING(OUTSTANDING),
    .ENTRY_W    (ENTRY_W),
    .BEAT_CNT_W (BEAT_CNT_W)
) u_bat_axi_tracker_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_ready    (alloc_ready),
    .alloc_index    (alloc_index),
    .alloc_en       (alloc_en),
    .beat_valid_s1  (beat_valid_s1),
    .beat_id_s1     (beat_id_s1),
    .beat_last_s1   (beat_last_s1),
    .lookup_index_s1(lookup_index_s1),
    .free_push_valid(free_push_valid),
    .beat_index_s2  (beat_index_s2),
    .alloc_entry    (alloc_entry),
    .beat_valid_s2  (beat_valid_s2),
    .beat_entry_s2  (beat_entry_s2),
    .beat_number_s2 (beat_number_s2),
    .read_copy_s1   (read_copy_s1),
    .write_copy     (write_copy)
);
