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
  localparam int FREE_COUNT_W = $clog2(OUTSTANDING + 1);

  if (OUTSTANDING != (1 << INDEX_W) || OUTSTANDING < 2 || OUTSTANDING > 2 * ID_COUNT)
  begin : g_bad_outstanding
    $fatal(1, "bat_axi_tracker: OUTSTANDING must be a power of two up to 512");
  end

  // ===========================================================================
  // Free list
  // ===========================================================================
  // Entries are first handed out from a counter and return through the FIFO,
  // so the list needs no fill sweep after reset.
  logic [INDEX_W-1:0] beat_index_s2;
  logic [INDEX_W:0] fresh_next_q;
  logic fresh_available;
  logic free_pop_valid;
  logic free_pop_ready;
  logic [INDEX_W-1:0] free_pop_index;
  logic free_push_valid;
  // Only the checker reads these, since every entry fits the list and a push
  // always finds room
  /* verilator lint_off UNUSEDSIGNAL */
  logic free_push_ready;
  logic [FREE_COUNT_W-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fresh_available = (fresh_next_q != (INDEX_W + 1)'(OUTSTANDING));
  assign alloc_ready = fresh_available || free_pop_valid;
  assign alloc_index = fresh_available ? fresh_next_q[INDEX_W-1:0] : free_pop_index;
  assign free_pop_ready = alloc_en && !fresh_available;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_next_q <= '0;
    end else if (alloc_en && fresh_available) begin
      fresh_next_q <= fresh_next_q + 1'b1;
    end
  end

  assign free_push_valid = beat_valid_s2 && beat_last_s2;

  bat_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(OUTSTANDING)
  ) u_free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(free_push_valid),
      .push_ready(free_push_ready),
      .push_data (beat_index_s2),
      .pop_valid (free_pop_valid),
      .pop_ready (free_pop_ready),
      .pop_data  (free_pop_index),
      .count     (free_count)
  );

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
  // Beat count and sticky error per entry
  // ===========================================================================
  logic [OUTSTANDING-1:0][BEAT_CNT_W-1:0] beat_count_q;
  logic [OUTSTANDING-1:0] error_seen_q;

  for (genvar entry = 0; entry < OUTSTANDING; entry++) begin : g_entry
    logic beat_hit;

    assign beat_hit = beat_valid_s2 && (beat_index_s2 == INDEX_W'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_count_q[entry] <= '0;
        error_seen_q[entry] <= 1'b0;
      end else if (beat_hit) begin
        beat_count_q[entry] <= beat_last_s2 ? '0 : beat_count_q[entry] + 1'b1;
        error_seen_q[entry] <= !beat_last_s2 && (error_seen_q[entry] || beat_error_s2);
      end
    end
  end

  assign beat_number_s2 = beat_count_q[beat_index_s2];
  assign beat_error_seen_s2 = error_seen_q[beat_index_s2];

endmodule
