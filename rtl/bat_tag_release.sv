// =============================================================================
// bat_tag_release.sv: tag bank release counts and their queue
// =============================================================================

module bat_tag_release
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter  int PAIR_LANES    = 1,
    parameter  int SLOTS         = 2048,
    parameter  int RELEASE_DEPTH = 1 << $clog2(NUM_CHANNELS * PAIR_LANES + 1),
    localparam int LOCAL_W       = $clog2(SLOTS),
    localparam int SET_W         = LOCAL_W - $clog2(TAG_WAYS)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  bat_tag_release_t                             release_lanes,
    output logic                                         release_ready,
    input  logic                                         init_valid,
    input  logic             [   SET_W-1:0]              init_set,
    input  logic                                         view_read,
    input  logic             [   SET_W-1:0]              view_set,
    output logic             [TAG_WAYS-1:0][COUNT_W-1:0] view_row,
    output logic                                         write_valid,
    output logic             [   SET_W-1:0]              write_set,
    output logic             [TAG_WAYS-1:0][COUNT_W-1:0] write_row
);

  localparam int WAYS = TAG_WAYS;
  localparam int WAY_W = $clog2(WAYS);
  localparam int SETS = SLOTS / WAYS;
  localparam int REFS = NUM_CHANNELS * PAIR_LANES;
  localparam int STEP_W = $clog2(LANE_REFS + 1);
  localparam int ROW_W = WAYS * COUNT_W;
  localparam int QUEUE_COUNT_W = $clog2(RELEASE_DEPTH + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef count_t [WAYS-1:0] count_row_t;

  typedef struct packed {
    logic [REFS-1:0]              valid;
    logic [REFS-1:0][LOCAL_W-1:0] slot;
  } entry_t;

  // ===========================================================================
  // Release queue
  // ===========================================================================
  entry_t push_entry;
  entry_t head;
  logic push_valid;
  logic head_valid;
  logic head_pop;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  // Room is kept by release_ready, and the bound checker reads push_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  always_comb begin
    for (int index = 0; index < REFS; index++) begin
      push_entry.valid[index] = release_lanes.valid[index];
      push_entry.slot[index]  = release_lanes.slot[index][LOCAL_W-1:0];
    end
  end

  assign push_valid = (release_lanes.valid[REFS-1:0] != '0);

  bat_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(RELEASE_DEPTH)
  ) u_release_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_entry),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (queue_count)
  );

  // The releases of a pop arrive a cycle after it, so a push in this cycle
  // counts against the room for the next pop
  assign release_ready = ({1'b0, queue_count} + (QUEUE_COUNT_W + 1)'(push_valid))
      < (QUEUE_COUNT_W + 1)'(RELEASE_DEPTH);

  // ===========================================================================
  // Stage R0: one set of the queue head
  // ===========================================================================
  logic [REFS-1:0] applied_q;
  logic [REFS-1:0] remaining;
  logic [REFS-1:0] first;
  logic [REFS-1:0] group;
  logic [SET_W-1:0] group_set;
  logic [WAYS-1:0][STEP_W-1:0] group_step;

  always_comb begin
    remaining = head.valid & ~applied_q;
    first = remaining & ~(remaining - REFS'(1));
    group_set = '0;
    for (int index = 0; index < REFS; index++) begin
      if (first[index]) begin
        group_set = head.slot[index][LOCAL_W-1:WAY_W];
      end
    end
    for (int index = 0; index < REFS; index++) begin
      group[index] = remaining[index] && (head.slot[index][LOCAL_W-1:WAY_W] == group_set);
    end
  end

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      group_step[way] = '0;
      for (int index = 0; index < REFS; index++) begin
        if (group[index] && head.slot[index][WAY_W-1:0] == WAY_W'(way)) begin
          group_step[way] = group_step[way] + STEP_W'(1);
        end
      end
    end
  end

  assign head_pop = head_valid && (group == remaining);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q <= '0;
    end else if (head_valid) begin
      applied_q <= head_pop ? '0 : (applied_q | group);
    end
  end

  // ===========================================================================
  // Stage R1: add and write back
  // ===========================================================================
  logic apply_valid_q;
  logic [SET_W-1:0] apply_set_q;
  logic [WAYS-1:0][STEP_W-1:0] apply_step_q;
  logic last_valid_q;
  logic [SET_W-1:0] last_set_q;
  count_row_t last_row_q;
  count_row_t ram_row;
  count_row_t base_row;
  count_row_t apply_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid_q <= 1'b0;
      last_valid_q  <= 1'b0;
    end else begin
      apply_valid_q <= head_valid;
      last_valid_q  <= apply_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid) begin
      apply_set_q  <= group_set;
      apply_step_q <= group_step;
    end
  end

  always_ff @(posedge clk) begin
    if (apply_valid_q) begin
      last_set_q <= apply_set_q;
      last_row_q <= apply_row;
    end
  end

  // R0 read the RAM while the previous write to the set was going in
  always_comb begin
    base_row = (last_valid_q && last_set_q == apply_set_q) ? last_row_q : ram_row;
    for (int way = 0; way < WAYS; way++) begin
      apply_row[way] = base_row[way] + COUNT_W'(apply_step_q[way]);
    end
  end

  // ===========================================================================
  // Release RAM and the lookup's copy
  // ===========================================================================
  logic ram_write;
  logic [SET_W-1:0] ram_write_set;
  count_row_t ram_write_row;

  assign ram_write     = apply_valid_q || init_valid;
  assign ram_write_set = init_valid ? init_set : apply_set_q;
  assign ram_write_row = init_valid ? '0 : apply_row;

  bat_ram_1r1w #(
      .DEPTH    (SETS),
      .WIDTH    (ROW_W),
      .READ_HOLD(1'b0)
  ) u_release_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(ram_write_set),
      .wr_mask(1'b1),
      .wr_data(ram_write_row),
      .rd_en  (head_valid),
      .rd_addr(group_set),
      .rd_data(ram_row)
  );

  bat_ram_1r1w #(
      .DEPTH    (SETS),
      .WIDTH    (ROW_W),
      .READ_HOLD(1'b0)
  ) u_view_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(ram_write_set),
      .wr_mask(1'b1),
      .wr_data(ram_write_row),
      .rd_en  (view_read),
      .rd_addr(view_set),
      .rd_data(view_row)
  );

  // The lookup copies each write to the set it holds
  assign write_valid = apply_valid_q;
  assign write_set   = apply_set_q;
  assign write_row   = apply_row;

endmodule
