// =============================================================================
// bat_axi_tracker.sv: read tracker, free list and per-ID order
// =============================================================================

module bat_axi_tracker
  import bat_pkg::*;
#(
    parameter  int OUTSTANDING = 512,
    parameter  int ENTRY_W     = 64,
    parameter  int BEAT_CNT_W  = 4,
    localparam int INDEX_W     = $clog2(OUTSTANDING)
) (
    input logic clk,
    input logic rst_n,

    // Allocation at issue
    output logic               alloc_ready,
    output logic [INDEX_W-1:0] alloc_index,
    input  logic               alloc_en,
    input  logic [ENTRY_W-1:0] alloc_entry,

    // Returning beat
    input logic                beat_valid_s1,
    input logic [AXI_ID_W-1:0] beat_id_s1,
    input logic                beat_last_s1,
    input logic                beat_error_s1,

    // Entry of the beat
    output logic                  beat_valid_s2,
    output logic                  beat_last_s2,
    output logic                  beat_error_s2,
    output logic [   ENTRY_W-1:0] beat_entry_s2,
    output logic [BEAT_CNT_W-1:0] beat_number_s2,
    output logic                  beat_error_seen_s2
);

  localparam int ID_COUNT = 1 << AXI_ID_W;
  localparam bit ID_SHARED = OUTSTANDING > ID_COUNT;

  if (OUTSTANDING != (1 << INDEX_W) || OUTSTANDING < 2 || OUTSTANDING > 2 * ID_COUNT)
  begin : g_bad_outstanding
    $fatal(1, "bat_axi_tracker: OUTSTANDING must be a power of two up to 512");
  end

  // ===========================================================================
  // Free entries
  // ===========================================================================
  // One flag per entry. The lowest free entry is picked from the flags of the
  // next cycle and registered, so an issue sees its entry number and ready
  // straight from flops.
  logic [INDEX_W-1:0] beat_index_s2;
  logic [OUTSTANDING-1:0] free_q;
  logic [OUTSTANDING-1:0] free_next;
  logic free_push_valid;
  logic alloc_ready_q;
  logic [INDEX_W-1:0] alloc_index_q;

  // Lowest set flag by a tree of pairs, each node written over its left child
  function automatic logic [INDEX_W:0] lowest_free(logic [OUTSTANDING-1:0] flags);
    logic [OUTSTANDING-1:0] node_valid;
    logic [OUTSTANDING-1:0][INDEX_W-1:0] node_index;

    node_valid = flags;
    for (int leaf = 0; leaf < OUTSTANDING; leaf++) begin
      node_index[leaf] = INDEX_W'(leaf);
    end

    for (int level = 0; level < INDEX_W; level++) begin
      for (int node = 0; node < (OUTSTANDING >> (level + 1)); node++) begin
        node_index[node] = node_valid[2*node] ? node_index[2*node] : node_index[2*node+1];
        node_valid[node] = node_valid[2*node] || node_valid[2*node+1];
      end
    end

    return {node_valid[0], node_index[0]};
  endfunction

  assign free_push_valid = beat_valid_s2 && beat_last_s2;

  always_comb begin
    free_next = free_q;
    if (alloc_en) begin
      free_next[alloc_index] = 1'b0;
    end
    if (free_push_valid) begin
      free_next[beat_index_s2] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q        <= '1;
      alloc_ready_q <= 1'b1;
      alloc_index_q <= '0;
    end else begin
      free_q                         <= free_next;
      {alloc_ready_q, alloc_index_q} <= lowest_free(free_next);
    end
  end

  assign alloc_ready = alloc_ready_q;
  assign alloc_index = alloc_index_q;

  // ===========================================================================
  // Beat to entry
  // ===========================================================================
  logic [INDEX_W-1:0] lookup_index_s1;

  if (ID_SHARED) begin : g_shared_id

    // Two entries share each ID, and the head bit names the older of them
    logic [ID_COUNT-1:0] order_head_q;
    logic [AXI_ID_W-1:0] issue_id;
    logic issue_half;

    assign issue_id = alloc_index[AXI_ID_W-1:0];
    assign issue_half = alloc_index[INDEX_W-1];
    assign lookup_index_s1 = {order_head_q[beat_id_s1], beat_id_s1};

    for (genvar id = 0; id < ID_COUNT; id++) begin : g_id
      logic [1:0] order_count_q;
      logic issue_hit;
      logic retire_hit;

      assign issue_hit  = alloc_en && (issue_id == AXI_ID_W'(id));
      assign retire_hit = beat_valid_s1 && beat_last_s1 && (beat_id_s1 == AXI_ID_W'(id));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          order_count_q <= '0;
        end else if (issue_hit != retire_hit) begin
          order_count_q <= issue_hit ? order_count_q + 1'b1 : order_count_q - 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          order_head_q[id] <= 1'b0;
        end else if (retire_hit) begin
          order_head_q[id] <= !order_head_q[id];
        end else if (issue_hit && order_count_q == '0) begin
          order_head_q[id] <= issue_half;
        end
      end
    end

  end else begin : g_unique_id

    // The ID is the entry number, its upper bits are zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic [AXI_ID_W-1:0] beat_id_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign beat_id_unused  = beat_id_s1;
    assign lookup_index_s1 = beat_id_s1[INDEX_W-1:0];

  end

  // ===========================================================================
  // Entry store
  // ===========================================================================
  // Two one-port copies of the store. A record is written into the copy the
  // returning beat of that cycle does not read, and one bit per entry
  // remembers which copy holds it, so an issue and a beat never wait.
  localparam int COPIES = 2;

  logic [OUTSTANDING-1:0] entry_copy_q;
  logic read_copy_s1;
  logic read_copy_s2;
  logic write_copy;
  logic [COPIES-1:0][ENTRY_W-1:0] copy_rd_data;

  assign read_copy_s1 = entry_copy_q[lookup_index_s1];
  assign write_copy   = beat_valid_s1 && !read_copy_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_copy_q <= '0;
    end else if (alloc_en) begin
      entry_copy_q[alloc_index] <= write_copy;
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    logic copy_read;
    logic copy_write;

    assign copy_read  = beat_valid_s1 && (read_copy_s1 == 1'(copy));
    assign copy_write = alloc_en && (write_copy == 1'(copy));

    bat_ram_1rw #(
        .DEPTH    (OUTSTANDING),
        .WIDTH    (ENTRY_W),
        .READ_HOLD(1'b0)
    ) u_entry_ram (
        .clk    (clk),
        .en     (copy_read || copy_write),
        .wr_en  (copy_write),
        .addr   (copy_write ? alloc_index : lookup_index_s1),
        .wr_data(alloc_entry),
        .rd_data(copy_rd_data[copy])
    );
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s1) begin
      read_copy_s2 <= read_copy_s1;
    end
  end

  assign beat_entry_s2 = copy_rd_data[read_copy_s2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2 <= 1'b0;
    end else begin
      beat_valid_s2 <= beat_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s1) begin
      beat_index_s2 <= lookup_index_s1;
      beat_last_s2  <= beat_last_s1;
      beat_error_s2 <= beat_error_s1;
    end
  end

  // ===========================================================================
  // Beat count and sticky error per ID
  // ===========================================================================
  // Only the oldest read of an ID takes beats, and its count and flag are
  // cleared by its last beat before the next read of that ID takes one, so
  // one record per ID serves every entry. The record is read in stage 1 and
  // updated in stage 2 by one shared incrementer, and a beat of the same ID
  // in stage 2 is forwarded to the read.
  localparam int RECORDS = ID_SHARED ? ID_COUNT : OUTSTANDING;
  localparam int RECORD_W = $clog2(RECORDS);

  typedef struct packed {
    logic                  error_seen;
    logic [BEAT_CNT_W-1:0] count;
  } beat_record_t;

  beat_record_t [RECORDS-1:0] record_q;
  logic [RECORD_W-1:0] record_index_s1;
  logic [RECORD_W-1:0] record_index_s2;
  beat_record_t record_s1;
  beat_record_t record_s2;
  beat_record_t record_next_s2;

  assign record_index_s1 = lookup_index_s1[RECORD_W-1:0];

  assign record_next_s2.count = beat_last_s2 ? '0 : record_s2.count + 1'b1;
  assign record_next_s2.error_seen = !beat_last_s2 && (record_s2.error_seen || beat_error_s2);

  assign record_s1 = (beat_valid_s2 && record_index_s2 == record_index_s1) ? record_next_s2
      : record_q[record_index_s1];

  always_ff @(posedge clk) begin
    if (beat_valid_s1) begin
      record_index_s2 <= record_index_s1;
      record_s2       <= record_s1;
    end
  end

  for (genvar record = 0; record < RECORDS; record++) begin : g_record
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_q[record] <= '0;
      end else if (beat_valid_s2 && record_index_s2 == RECORD_W'(record)) begin
        record_q[record] <= record_next_s2;
      end
    end
  end

  assign beat_number_s2 = record_s2.count;
  assign beat_error_seen_s2 = record_s2.error_seen;

endmodule
