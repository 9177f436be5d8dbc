// =============================================================================
// bat_texstore.sv: per-eye texel store with write queue
// =============================================================================

module bat_texstore
  import bat_pkg::*;
#(
    parameter  int CACHE_LINES = 4096,
    parameter  int PIX_PER_CLK = 2,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK)
) (
    input logic clk,
    input logic rst_n,

    // Fill beats and fill-done, the fill-done with the last beat of its fill
    input logic           axi_texstore_fill_valid,
    // Slot bits above the cache size are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input bat_fill_t      axi_texstore_fill,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           axi_texstore_fill_done_valid,
    input bat_fill_done_t axi_texstore_fill_done,

    // Fill-done once every write of the fill has landed
    output logic           texstore_tag_fill_done_valid,
    output bat_fill_done_t texstore_tag_fill_done,

    // Filter reads, data one cycle after the enable
    input logic filter_texstore_rd_en,
    input logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0] filter_texstore_rd_lane,
    // Slot bits above the cache size are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][SLOT_W-1:0] filter_texstore_rd_slot,
    /* verilator lint_on UNUSEDSIGNAL */

    // No read may enter in a cycle with the stall high
    output logic texstore_filter_rd_stall,
    output logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][LIN_W-1:0] texstore_filter_rd_data
);

  localparam int ADDR_W = $clog2(CACHE_LINES);
  localparam int SUB_BANKS = 4;
  localparam int SUB_W = $clog2(SUB_BANKS);
  localparam int SUB_ADDR_W = ADDR_W - SUB_W;

  // ===========================================================================
  // Bank organisation
  // ===========================================================================
  // With one pixel per clock a bank holds the texels of one x mod 2 and
  // y mod 2, two to a word, with rows 0 and 1 in one RAM and rows 2 and 3 in
  // the other. A lane is then one channel, bank and RAM.
  localparam bit NARROW = (PIX_PER_CLK == 1);
  localparam int STORE_BANKS = NARROW ? 4 : TEXSTORE_BANKS;
  localparam int HALVES = NARROW ? 2 : 1;
  localparam int WORD_TEXELS = NARROW ? 2 : 1;
  localparam int WORD_W = WORD_TEXELS * LIN_W;
  localparam int WORDS = STORE_BANKS * HALVES;
  localparam int GROUP_LANES = NUM_CHANNELS * WORDS;
  localparam int LANES = PAIR_LANES * GROUP_LANES;

  // ===========================================================================
  // Queue sizes
  // ===========================================================================
  localparam int QUEUE_DEPTH = 8;
  localparam int STALL_LEVEL = 6;
  localparam int HEAD_WAIT = 16;
  localparam int DONE_DEPTH = 8;

  localparam int QUEUE_INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int DONE_INDEX_W = $clog2(DONE_DEPTH);
  localparam int DONE_COUNT_W = $clog2(DONE_DEPTH + 1);
  localparam int WAIT_W = $clog2(HEAD_WAIT + 2);

  if (CACHE_LINES != (1 << ADDR_W) || ADDR_W > SLOT_W || ADDR_W <= SUB_W) begin : g_bad_lines
    $fatal(1, "bat_texstore: CACHE_LINES must be a power of two from 8 to 2^SLOT_W");
  end

  if (PIX_PER_CLK != 1 && PIX_PER_CLK != 2 && PIX_PER_CLK != 4) begin : g_bad_rate
    $fatal(1, "bat_texstore: PIX_PER_CLK must be 1, 2 or 4");
  end

  // Tile texel 4y + x held in texel k of a word
  function automatic int word_texel(int word, int texel);
    int bank = word % STORE_BANKS;
    int half = word / STORE_BANKS;
    return NARROW ? 4 * (bank / 2 + 2 * half) + bank % 2 + 2 * texel : word;
  endfunction

  // ===========================================================================
  // Beat unpacked by lane, lane = group * GROUP_LANES + channel * WORDS + word
  // ===========================================================================
  // Every group takes every beat, so the data is stored once per entry. A
  // word is pending when its texels are in the mask, and the fill masks
  // never split a word.
  logic [GROUP_LANES-1:0] push_pending_group;
  logic [LANES-1:0] push_pending;
  logic [GROUP_LANES-1:0][WORD_W-1:0] push_texel;

  for (genvar column = 0; column < GROUP_LANES; column++) begin : g_push
    localparam int CHANNEL = column / WORDS;
    localparam int WORD = column % WORDS;

    logic [WORD_TEXELS-1:0] word_mask;

    for (genvar texel = 0; texel < WORD_TEXELS; texel++) begin : g_texel
      localparam int TILE_TEXEL = word_texel(WORD, texel);

      assign word_mask[texel] = axi_texstore_fill.texel_mask[TILE_TEXEL];
      if (CHANNEL == 0) begin : g_red
        assign push_texel[column][texel*LIN_W+:LIN_W] = axi_texstore_fill.texel[TILE_TEXEL].red;
      end else if (CHANNEL == 1) begin : g_green
        assign push_texel[column][texel*LIN_W+:LIN_W] = axi_texstore_fill.texel[TILE_TEXEL].green;
      end else begin : g_blue
        assign push_texel[column][texel*LIN_W+:LIN_W] = axi_texstore_fill.texel[TILE_TEXEL].blue;
      end
    end

    assign push_pending_group[column] = |word_mask;
  end

  assign push_pending = {PAIR_LANES{push_pending_group}};

  // ===========================================================================
  // Write queue
  // ===========================================================================
  logic [QUEUE_DEPTH-1:0] entry_valid_q;
  logic [QUEUE_DEPTH-1:0][LANES-1:0] entry_pending_q;
  logic [QUEUE_DEPTH-1:0][SUB_BANKS-1:0] entry_sub_q;
  logic [QUEUE_DEPTH-1:0][SUB_ADDR_W-1:0] entry_addr_q;
  logic [QUEUE_DEPTH-1:0][GROUP_LANES-1:0][WORD_W-1:0] entry_texel_q;
  logic [QUEUE_DEPTH-1:0] entry_done_q;
  logic [QUEUE_DEPTH-1:0][DONE_INDEX_W-1:0] entry_record_q;

  logic [QUEUE_INDEX_W-1:0] queue_head_q;
  logic [QUEUE_INDEX_W-1:0] queue_tail_q;
  logic [QUEUE_COUNT_W-1:0] queue_count_q;
  logic [QUEUE_COUNT_W-1:0] queue_count_next;
  logic [QUEUE_INDEX_W-1:0] queue_head_second;
  logic [QUEUE_INDEX_W-1:0] queue_head_next;

  logic [LANES-1:0][QUEUE_DEPTH-1:0] lane_written;
  logic [QUEUE_DEPTH-1:0][LANES-1:0] entry_written;
  logic [QUEUE_DEPTH-1:0] entry_clear;
  logic retire_first;
  logic retire_second;
  logic [QUEUE_DEPTH-1:0] entry_retire;
  logic [1:0] retire_count;
  logic push;

  logic [DONE_INDEX_W-1:0] done_tail_q;

  assign push = axi_texstore_fill_valid;

  always_comb begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        entry_written[entry][lane] = lane_written[lane][entry];
      end
    end
  end

  // Retirement from registered state, up to two entries per clock
  assign queue_head_second = queue_head_q + QUEUE_INDEX_W'(1);

  for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_clear
    assign entry_clear[entry] = entry_valid_q[entry] && (entry_pending_q[entry] == '0);
  end

  assign retire_first  = entry_clear[queue_head_q];
  assign retire_second = retire_first && entry_clear[queue_head_second];
  assign retire_count  = 2'(retire_first) + 2'(retire_second);

  always_comb begin
    entry_retire = '0;
    entry_retire[queue_head_q] = retire_first;
    entry_retire[queue_head_second] = retire_second;
  end

  assign queue_head_next  = queue_head_q + QUEUE_INDEX_W'(retire_count);
  assign queue_count_next = queue_count_q + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(retire_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q   <= '0;
      entry_pending_q <= '0;
      entry_done_q    <= '0;
      queue_head_q    <= '0;
      queue_tail_q    <= '0;
      queue_count_q   <= '0;
    end else begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (push && queue_tail_q == QUEUE_INDEX_W'(entry)) begin
          entry_valid_q[entry]   <= 1'b1;
          entry_pending_q[entry] <= push_pending;
          entry_done_q[entry]    <= axi_texstore_fill_done_valid;
        end else begin
          if (entry_retire[entry]) begin
            entry_valid_q[entry] <= 1'b0;
          end
          entry_pending_q[entry] <= entry_pending_q[entry] & ~entry_written[entry];
        end
      end
      queue_head_q  <= queue_head_next;
      queue_tail_q  <= queue_tail_q + QUEUE_INDEX_W'(push);
      queue_count_q <= queue_count_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (push && queue_tail_q == QUEUE_INDEX_W'(entry)) begin
        entry_sub_q[entry]    <= SUB_BANKS'(1) << axi_texstore_fill.slot[ADDR_W-1-:SUB_W];
        entry_addr_q[entry]   <= axi_texstore_fill.slot[SUB_ADDR_W-1:0];
        entry_texel_q[entry]  <= push_texel;
        entry_record_q[entry] <= done_tail_q;
      end
    end
  end

  // ===========================================================================
  // Read stall
  // ===========================================================================
  // The head wait restarts with every retirement. Its stall clock writes the
  // head in every lane, so it fires once per head.
  logic [WAIT_W-1:0] head_wait_q;
  logic [WAIT_W-1:0] head_wait_next;
  logic stall_q;

  assign head_wait_next = (queue_count_q == '0 || retire_first) ? '0 : head_wait_q + WAIT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait_q <= '0;
      stall_q     <= 1'b0;
    end else begin
      head_wait_q <= head_wait_next;
      stall_q     <= (32'(queue_count_next) >= STALL_LEVEL) || (32'(head_wait_next) == HEAD_WAIT);
    end
  end

  assign texstore_filter_rd_stall = stall_q;

  // ===========================================================================
  // Fill-done records
  // ===========================================================================
  bat_fill_done_t [DONE_DEPTH-1:0] record_q;
  logic [DONE_DEPTH-1:0] record_landed_q;
  logic [DONE_DEPTH-1:0] record_land;
  logic [DONE_INDEX_W-1:0] done_head_q;
  logic [DONE_COUNT_W-1:0] done_count_q;
  logic done_push;
  logic done_pop;

  assign done_push = axi_texstore_fill_done_valid;
  // A record leaves in the clock its entry retires or later
  assign done_pop = (done_count_q != '0)
      && (record_landed_q[done_head_q] || record_land[done_head_q]);

  always_comb begin
    record_land = '0;
    if (retire_first && entry_done_q[queue_head_q]) begin
      record_land[entry_record_q[queue_head_q]] = 1'b1;
    end
    if (retire_second && entry_done_q[queue_head_second]) begin
      record_land[entry_record_q[queue_head_second]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_landed_q <= '0;
      done_head_q     <= '0;
      done_tail_q     <= '0;
      done_count_q    <= '0;
    end else begin
      for (int record = 0; record < DONE_DEPTH; record++) begin
        if (done_push && done_tail_q == DONE_INDEX_W'(record)) begin
          record_landed_q[record] <= 1'b0;
        end else if (record_land[record]) begin
          record_landed_q[record] <= 1'b1;
        end
      end
      done_head_q  <= done_head_q + DONE_INDEX_W'(done_pop);
      done_tail_q  <= done_tail_q + DONE_INDEX_W'(done_push);
      done_count_q <= done_count_q + DONE_COUNT_W'(done_push) - DONE_COUNT_W'(done_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (done_push) begin
      record_q[done_tail_q] <= axi_texstore_fill_done;
    end
  end

  assign texstore_tag_fill_done_valid = done_pop;
  assign texstore_tag_fill_done = record_q[done_head_q];

  // ===========================================================================
  // Lanes
  // ===========================================================================
  // The sub-bank is held decoded and every lane keeps its own copy of the
  // queue head, so that no gate drives the write selects of all lanes.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int GROUP = lane / GROUP_LANES;
    localparam int COLUMN = lane % GROUP_LANES;
    localparam int CHANNEL = COLUMN / WORDS;
    localparam int WORD = COLUMN % WORDS;

    logic                               lane_rd_en;
    logic [     ADDR_W-1:0]             lane_rd_addr;
    logic [     WORD_W-1:0]             lane_rd_data;
    logic [QUEUE_DEPTH-1:0]             lane_pending;
    logic [QUEUE_DEPTH-1:0][WORD_W-1:0] lane_data;

    // Read port lanes of this word, at most one of them enabled
    if (WORD_TEXELS == 1) begin : g_one_texel
      assign lane_rd_en   = filter_texstore_rd_en && filter_texstore_rd_lane[GROUP][CHANNEL][WORD];
      assign lane_rd_addr = filter_texstore_rd_slot[GROUP][CHANNEL][WORD][ADDR_W-1:0];
    end else begin : g_two_texels
      localparam int TEXEL_LOW = word_texel(WORD, 0);
      localparam int TEXEL_HIGH = word_texel(WORD, 1);

      logic high_enabled;

      assign high_enabled = filter_texstore_rd_lane[GROUP][CHANNEL][TEXEL_HIGH];
      assign lane_rd_en = filter_texstore_rd_en
          && (filter_texstore_rd_lane[GROUP][CHANNEL][TEXEL_LOW] || high_enabled);
      assign lane_rd_addr = high_enabled
          ? filter_texstore_rd_slot[GROUP][CHANNEL][TEXEL_HIGH][ADDR_W-1:0]
          : filter_texstore_rd_slot[GROUP][CHANNEL][TEXEL_LOW][ADDR_W-1:0];
    end

    for (genvar texel = 0; texel < WORD_TEXELS; texel++) begin : g_rd_texel
      assign texstore_filter_rd_data[GROUP][CHANNEL][word_texel(
          WORD, texel
      )] = lane_rd_data[texel*LIN_W+:LIN_W];
    end

    for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_entry_lane
      assign lane_pending[entry] = entry_pending_q[entry][lane];
      assign lane_data[entry]    = entry_texel_q[entry][COLUMN];
    end

    bat_texstore_lane #(
        .CACHE_LINES(CACHE_LINES),
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .WIDTH      (WORD_W)
    ) u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .rd_en          (lane_rd_en),
        .rd_addr        (lane_rd_addr),
        .rd_data        (lane_rd_data),
        .queue_head_next(queue_head_next),
        .entry_pending  (lane_pending),
        .entry_sub      (entry_sub_q),
        .entry_addr     (entry_addr_q),
        .entry_data     (lane_data),
        .entry_written  (lane_written[lane])
    );
  end

endmodule
