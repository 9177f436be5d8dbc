// =============================================================================
// bat_tag_bank_formal.sv: tag bank line state properties
// =============================================================================

module bat_tag_bank_formal
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter  int SLOTS   = 2048,
    localparam int LOCAL_W = $clog2(SLOTS),
    localparam int WAY_W   = $clog2(TAG_WAYS)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         alloc,
    input logic                                         lookup_take,
    input logic             [   WAY_W-1:0]              victim_way,
    input logic             [ LOCAL_W-1:0]              local_slot_s1,
    input logic             [         2:0]              refs,
    input bat_tag_release_t                             release_lanes,
    input logic                                         fill_valid,
    input logic             [ LOCAL_W-1:0]              fill_slot,
    input logic             [   SLOTS-1:0]              line_pending_q,
    input logic             [   SLOTS-1:0][COUNT_W-1:0] line_count_q,
    input logic             [   SLOTS-1:0]              line_valid_q,
    input logic                                         valid_s1,
    input bat_tag_lookup_t                              lookup_s1,
    input bat_tile_t        [TAG_WAYS-1:0]              tag_row_s1
);

  localparam int WIDE_W = COUNT_W + 1;

  function automatic logic [2:0] drops_on(bat_tag_release_t lanes, logic [LOCAL_W-1:0] slot);
    logic [2:0] drops;
    drops = '0;
    for (int index = 0; index < LANE_REFS; index++) begin
      if (lanes.valid[index] && lanes.slot[index][LOCAL_W-1:0] == slot) begin
        drops = drops + 3'd1;
      end
    end
    return drops;
  endfunction

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  // The proof starts from an arbitrary state, so these initial values only
  // select the reset cycle and are not relied on by the design.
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
  // A release returns a reference taken earlier, and a fill answers a miss of
  // the line it names.
  for (genvar index = 0; index < LANE_REFS; index++) begin : g_release
    logic [LOCAL_W-1:0] slot;

    assign slot = release_lanes.slot[index][LOCAL_W-1:0];

    always_comb begin
      assume (!checks_on || !release_lanes.valid[index] ||
              line_count_q[slot] >= COUNT_W'(drops_on(release_lanes, slot)));
    end
  end

  always_comb begin
    assume (!checks_on || !fill_valid || line_pending_q[fill_slot]);
  end

  // ===========================================================================
  // Allocation and count range
  // ===========================================================================
  logic [LOCAL_W-1:0] victim_slot;

  assign victim_slot = {local_slot_s1[LOCAL_W-1:WAY_W], victim_way};

  always_comb begin
    a_alloc_free_line : assert (!checks_on || !alloc || line_count_q[victim_slot] == '0);
  end

  always_comb begin
    a_alloc_not_pending : assert (!checks_on || !alloc || !line_pending_q[victim_slot]);
  end

  always_comb begin
    a_alloc_at_victim : assert (!checks_on || !alloc || local_slot_s1 == victim_slot);
  end

  always_comb begin
    a_take_no_overflow :
    assert (!checks_on || !lookup_take
                                 || {1'b0, line_count_q[local_slot_s1]} + WIDE_W'(refs)
                                 <= WIDE_W'(COUNT_MAX));
  end

  // ===========================================================================
  // Watched line
  // ===========================================================================
  // One line, chosen freely, keeps a wide shadow of its count and its pending
  // flag. The shadow adds every reference taken and subtracts every release,
  // so a lost update, a wrap or a stray pending change shows as a mismatch.
  // The watched line is a flop without reset that holds its value, so the
  // solver picks it once at the start.
  logic [LOCAL_W-1:0] watch_slot;
  logic [WIDE_W-1:0] watch_count_q;
  logic watch_pending_q;
  logic [WIDE_W-1:0] watch_count_next;

  always_comb begin
    watch_count_next = watch_count_q - WIDE_W'(drops_on(release_lanes, watch_slot));
    if (lookup_take && local_slot_s1 == watch_slot) begin
      watch_count_next = watch_count_next + WIDE_W'(refs);
    end
  end

  always_ff @(posedge clk) watch_slot <= watch_slot;

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      watch_count_q   <= '0;
      watch_pending_q <= 1'b0;
    end else begin
      watch_count_q <= watch_count_next;
      if (alloc && local_slot_s1 == watch_slot) begin
        watch_pending_q <= 1'b1;
      end else if (fill_valid && fill_slot == watch_slot) begin
        watch_pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    a_watch_count : assert (!checks_on || {1'b0, line_count_q[watch_slot]} == watch_count_q);
  end

  always_comb begin
    a_watch_count_range : assert (!checks_on || watch_count_q <= WIDE_W'(COUNT_MAX));
  end

  always_comb begin
    a_watch_pending : assert (!checks_on || line_pending_q[watch_slot] == watch_pending_q);
  end

  // ===========================================================================
  // Watched line's tag through the one-port RAM and the row buffer
  // ===========================================================================
  // PDR does not close this property within the time limit, so it is checked
  // by a bounded task of its own.
`ifdef BAT_WATCH_TAG
  logic watch_known_q;
  bat_tile_t watch_tile_q;

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      watch_known_q <= 1'b0;
    end else if (alloc && local_slot_s1 == watch_slot) begin
      watch_known_q <= 1'b1;
      watch_tile_q  <= lookup_s1.tile;
    end
  end

  always_comb begin
    a_watch_tag :
    assert (!checks_on || !valid_s1 || !watch_known_q || !line_valid_q[watch_slot]
                          || local_slot_s1[LOCAL_W-1:WAY_W] != watch_slot[LOCAL_W-1:WAY_W]
                          || tag_row_s1[watch_slot[WAY_W-1:0]] == watch_tile_q);
  end

  always_comb begin
    a_watch_valid_known : assert (!checks_on || !line_valid_q[watch_slot] || watch_known_q);
  end

`endif

endmodule

bind bat_tag_bank bat_tag_bank_formal #(
    .SLOTS(SLOTS)
) u_bat_tag_bank_formal (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc         (alloc),
    .lookup_take   (lookup_take),
    .victim_way    (victim_way),
    .local_slot_s1 (local_slot_s1),
    .refs          (refs),
    .release_lanes (release_q),
    .fill_valid    (fill_valid),
    .fill_slot     (fill_slot),
    .line_pending_q(line_pending_q),
    .line_count_q  (line_count_q),
    .line_valid_q  (line_valid_q),
    .valid_s1      (valid_s1),
    .lookup_s1     (lookup_s1),
    .tag_row_s1    (tag_row_s1)
);
