// =============================================================================
// bat_texstore_chk.sv: texel store write queue, fill-done and read checks
// =============================================================================

module bat_texstore_chk
  import bat_pkg::*;
#(
    parameter  int CACHE_LINES   = 8192,
    parameter  int QUEUE_DEPTH   = 8,
    parameter  int STALL_LEVEL   = 6,
    parameter  int DONE_DEPTH    = 8,
    parameter  int HEAD_WAIT     = 16,
    parameter  int PIX_PER_CLK   = 2,
    localparam int PAIR_LANES    = pair_lanes(PIX_PER_CLK),
    localparam bit NARROW        = (PIX_PER_CLK == 1),
    localparam int STORE_BANKS   = NARROW ? 4 : TEXSTORE_BANKS,
    localparam int HALVES        = NARROW ? 2 : 1,
    localparam int GROUP_TEXELS  = NUM_CHANNELS * TEXSTORE_BANKS,
    localparam int GROUP_LANES   = NUM_CHANNELS * STORE_BANKS * HALVES,
    localparam int LANES         = PAIR_LANES * GROUP_LANES,
    localparam int TEXEL_LANES   = PAIR_LANES * GROUP_TEXELS,
    localparam int ADDR_W        = $clog2(CACHE_LINES),
    localparam int SUB_BANKS     = 4,
    localparam int SUB_ADDR_W    = ADDR_W - $clog2(SUB_BANKS),
    localparam int QUEUE_INDEX_W = $clog2(QUEUE_DEPTH),
    localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int DONE_COUNT_W  = $clog2(DONE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic axi_texstore_fill_valid,
    input bat_fill_t axi_texstore_fill,
    input logic axi_texstore_fill_done_valid,
    input bat_fill_done_t axi_texstore_fill_done,
    input logic texstore_tag_fill_done_valid,
    input bat_fill_done_t texstore_tag_fill_done,
    input logic filter_texstore_rd_en,
    input logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0] filter_texstore_rd_lane,
    input logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][SLOT_W-1:0]
        filter_texstore_rd_slot,
    input logic texstore_filter_rd_stall,
    input logic [PAIR_LANES-1:0][NUM_CHANNELS-1:0][TEXSTORE_BANKS-1:0][LIN_W-1:0]
        texstore_filter_rd_data,
    input logic [QUEUE_COUNT_W-1:0] queue_count_q,
    input logic [QUEUE_INDEX_W-1:0] queue_head_q,
    input logic [DONE_COUNT_W-1:0] done_count_q,
    input logic [LANES-1:0][QUEUE_DEPTH-1:0] lane_written,
    input logic [QUEUE_DEPTH-1:0][SUB_BANKS-1:0] entry_sub_q,
    input logic [QUEUE_DEPTH-1:0][SUB_ADDR_W-1:0] entry_addr_q
);

  // Slot of a queue entry from its decoded sub-bank and address
  function automatic int entry_slot(int entry);
    int sub = 0;
    for (int index = 0; index < SUB_BANKS; index++) begin
      if (entry_sub_q[entry][index]) begin
        sub = index;
      end
    end
    return (sub << SUB_ADDR_W) + 32'(entry_addr_q[entry]);
  endfunction

  // ===========================================================================
  // Port rules
  // ===========================================================================
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        axi_texstore_fill_valid,
        axi_texstore_fill_done_valid,
        filter_texstore_rd_en,
        texstore_filter_rd_stall,
        texstore_tag_fill_done_valid
      }
  ));

  a_fill_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_texstore_fill_valid |-> 32'(axi_texstore_fill.slot) < CACHE_LINES);

  // ===========================================================================
  // Read lanes, index group * 48 + channel * 16 + bank
  // ===========================================================================
  logic [TEXEL_LANES-1:0] read_lane;
  logic [TEXEL_LANES-1:0][SLOT_W-1:0] read_slot;
  logic [TEXEL_LANES-1:0][LIN_W-1:0] read_data;

  assign read_lane = filter_texstore_rd_lane;
  assign read_slot = filter_texstore_rd_slot;
  assign read_data = texstore_filter_rd_data;

  // Physical lane of a texel lane, from the bank rule of the pixel rate
  function automatic int physical_lane(int texel_lane);
    int group;
    int channel;
    int x;
    int y;
    group   = texel_lane / GROUP_TEXELS;
    channel = (texel_lane % GROUP_TEXELS) / TEXSTORE_BANKS;
    x       = texel_lane % 4;
    y       = (texel_lane % TEXSTORE_BANKS) / 4;
    if (!NARROW) begin
      return texel_lane;
    end
    return group * GROUP_LANES + channel * STORE_BANKS * HALVES + (y / 2) * STORE_BANKS
        + 2 * (y % 2) + x % 2;
  endfunction

  for (genvar lane = 0; lane < TEXEL_LANES; lane++) begin : g_lane_range
    a_read_slot_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      filter_texstore_rd_en && read_lane[lane] |-> 32'(read_slot[lane]) < CACHE_LINES);
  end

  // With one pixel per clock a physical bank serves one texel per read, and
  // a fill writes whole words of two texels
  if (NARROW) begin : g_narrow
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel
      for (genvar bank = 0; bank < STORE_BANKS; bank++) begin : g_bank
        logic [3:0] bank_lanes;

        for (genvar index = 0; index < 4; index++) begin : g_index
          localparam int X = bank % 2 + 2 * (index % 2);
          localparam int Y = bank / 2 + 2 * (index / 2);

          assign bank_lanes[index] = filter_texstore_rd_lane[0][channel][4*Y+X];
        end

        a_one_lane_per_bank :
        assert property (@(posedge clk) disable iff (!rst_n) filter_texstore_rd_en |-> $onehot0(
            bank_lanes
        ));
      end
    end

    for (genvar texel = 0; texel < TEXSTORE_BANKS; texel++) begin : g_word_mask
      if (texel % 4 < 2) begin : g_low_x
        a_mask_whole_word :
        assert property (@(posedge clk) disable iff (!rst_n)
          axi_texstore_fill_valid
            |-> axi_texstore_fill.texel_mask[texel] == axi_texstore_fill.texel_mask[texel+2]);
      end
    end
  end

  // The fill-done comes with the last beat of its fill
  a_done_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_texstore_fill_done_valid |-> axi_texstore_fill_valid
      && axi_texstore_fill_done.slot == axi_texstore_fill.slot);

  // An error fill ends with a whole-line border beat, which lands last
  a_error_done_full_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_texstore_fill_done_valid && axi_texstore_fill_done.error
      |-> axi_texstore_fill.texel_mask == '1);

  a_no_read_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
    texstore_filter_rd_stall |-> !filter_texstore_rd_en);

  // ===========================================================================
  // Queue levels
  // ===========================================================================
  a_queue_peak :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count_q) <= STALL_LEVEL + 1);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_texstore_fill_valid |-> 32'(queue_count_q) < QUEUE_DEPTH);

  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_texstore_fill_done_valid
      |-> 32'(done_count_q) < DONE_DEPTH || texstore_tag_fill_done_valid);

  a_stall_at_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(queue_count_q) >= STALL_LEVEL |-> texstore_filter_rd_stall);

  // An entry leaves the head within the wait limit, one stalled clock to
  // write and one to retire
  int unsigned head_age_q;
  logic [QUEUE_INDEX_W-1:0] head_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_age_q <= 0;
    end else if (queue_count_q == '0 || queue_head_q != head_last_q) begin
      head_age_q <= (queue_count_q == '0) ? 0 : 1;
    end else begin
      head_age_q <= head_age_q + 1;
    end
  end

  always_ff @(posedge clk) head_last_q <= queue_head_q;

  a_head_age :
  assert property (@(posedge clk) disable iff (!rst_n) head_age_q <= HEAD_WAIT + 2);

  // ===========================================================================
  // Shadow store and queued writes
  // ===========================================================================
  // A slot is known once a beat has written it. The queued count of a lane
  // and slot rises with each beat and falls as the write lands. A read
  // expects the last beat's data and must find nothing queued.
  logic [LIN_W-1:0] shadow[TEXEL_LANES][CACHE_LINES];
  logic known[TEXEL_LANES][CACHE_LINES];
  int unsigned queued[TEXEL_LANES][CACHE_LINES];
  int unsigned queued_total;

  logic read_pending_q;
  logic [TEXEL_LANES-1:0] expect_known_q;
  logic [TEXEL_LANES-1:0][LIN_W-1:0] expect_data_q;
  logic [TEXEL_LANES-1:0] lane_match;
  logic read_clear_q;
  logic done_clear_q;
  logic done_order_q;
  logic done_checked_q;

  bat_fill_done_t done_expected[$];

  initial begin
    foreach (known[lane, slot]) begin
      known[lane][slot]  = 1'b0;
      queued[lane][slot] = 0;
    end
    queued_total   = 0;
    read_pending_q = 1'b0;
    read_clear_q   = 1'b1;
    done_clear_q   = 1'b1;
    done_order_q   = 1'b1;
    done_checked_q = 1'b0;
  end

  function automatic logic [LIN_W-1:0] channel_of(bat_lin_rgb_t texel, int channel);
    return (channel == 0) ? texel.red : (channel == 1) ? texel.green : texel.blue;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // Writes still queued are dropped, so their slots are unknown again
      if (queued_total != 0) begin
        foreach (queued[lane, slot]) begin
          if (queued[lane][slot] != 0) begin
            queued[lane][slot] = 0;
            known[lane][slot]  = 1'b0;
          end
        end
        queued_total = 0;
      end
      done_expected.delete();
      read_pending_q = 1'b0;
      read_clear_q   = 1'b1;
      done_checked_q = 1'b0;
    end else begin
      // Reads, checked against the state before this clock
      read_pending_q = filter_texstore_rd_en;
      read_clear_q   = 1'b1;
      for (int lane = 0; lane < TEXEL_LANES; lane++) begin
        automatic int   slot = 32'(read_slot[lane]) % CACHE_LINES;
        automatic logic used = filter_texstore_rd_en && read_lane[lane];
        expect_known_q[lane] = used && known[lane][slot];
        expect_data_q[lane]  = shadow[lane][slot];
        if (used && queued[lane][slot] != 0) begin
          read_clear_q = 1'b0;
        end
      end

      // Fill-done leaving for the tag unit
      done_checked_q = texstore_tag_fill_done_valid;
      if (texstore_tag_fill_done_valid) begin
        automatic int slot = 32'(texstore_tag_fill_done.slot) % CACHE_LINES;
        done_clear_q = 1'b1;
        for (int lane = 0; lane < TEXEL_LANES; lane++) begin
          if (queued[lane][slot] != 0) begin
            done_clear_q = 1'b0;
          end
        end
        done_order_q = done_expected.size() != 0 && done_expected[0] == texstore_tag_fill_done;
        if (done_expected.size() != 0) begin
          void'(done_expected.pop_front());
        end
      end

      // Writes landed this clock, a word write lands both of its texels
      for (int lane = 0; lane < TEXEL_LANES; lane++) begin
        for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
          if (lane_written[physical_lane(lane)][entry]) begin
            automatic int slot = entry_slot(entry);
            if (queued[lane][slot] != 0) begin
              queued[lane][slot] = queued[lane][slot] - 1;
              queued_total = queued_total - 1;
            end
          end
        end
      end

      // New beat and fill-done
      if (axi_texstore_fill_valid) begin
        automatic int slot = 32'(axi_texstore_fill.slot) % CACHE_LINES;
        for (int lane = 0; lane < TEXEL_LANES; lane++) begin
          automatic int channel = (lane % GROUP_TEXELS) / TEXSTORE_BANKS;
          automatic int bank = lane % TEXSTORE_BANKS;
          if (axi_texstore_fill.texel_mask[bank]) begin
            shadow[lane][slot] = channel_of(axi_texstore_fill.texel[bank], channel);
            known[lane][slot] = 1'b1;
            queued[lane][slot] = queued[lane][slot] + 1;
            queued_total = queued_total + 1;
          end
        end
      end
      if (axi_texstore_fill_done_valid) begin
        done_expected.push_back(axi_texstore_fill_done);
      end
    end
  end

  for (genvar lane = 0; lane < TEXEL_LANES; lane++) begin : g_lane_match
    assign lane_match[lane] = !expect_known_q[lane] || read_data[lane] == expect_data_q[lane];
  end

  a_read_returns_last_fill :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q |-> &lane_match);

  a_read_finds_nothing_queued :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q |-> read_clear_q);

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) done_checked_q |-> done_clear_q);

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) done_checked_q |-> done_order_q);

  // ===========================================================================
  // Stall figures
  // ===========================================================================
  longint unsigned active_cycles;
  longint unsigned stall_cycles;
  longint unsigned conflict_cycles;
  int unsigned stall_run;
  int unsigned stall_run_longest;

  initial begin
    active_cycles = 0;
    stall_cycles = 0;
    conflict_cycles = 0;
    stall_run = 0;
    stall_run_longest = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      active_cycles = active_cycles + 1;
      if (texstore_filter_rd_stall) begin
        stall_cycles = stall_cycles + 1;
        stall_run = stall_run + 1;
        if (stall_run > stall_run_longest) begin
          stall_run_longest = stall_run;
        end
      end else begin
        stall_run = 0;
      end
      if (queue_count_q != '0 && filter_texstore_rd_en) begin
        conflict_cycles = conflict_cycles + 1;
      end
    end
  end

  c_stall_at_level :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(queue_count_q) == STALL_LEVEL + 1);

  final begin
    $display(
        "%m: read stalled %0d of %0d cycles, longest stall %0d, reads while writes were queued %0d",
        stall_cycles, active_cycles, stall_run_longest, conflict_cycles);
  end

endmodule

bind bat_texstore bat_texstore_chk #(
    .CACHE_LINES(CACHE_LINES),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .STALL_LEVEL(STALL_LEVEL),
    .DONE_DEPTH (DONE_DEPTH),
    .HEAD_WAIT  (HEAD_WAIT),
    .PIX_PER_CLK(PIX_PER_CLK)
) u_bat_texstore_chk (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .axi_texstore_fill_valid     (axi_texstore_fill_valid),
    .axi_texstore_fill           (axi_texstore_fill),
    .axi_texstore_fill_done_valid(axi_texstore_fill_done_valid),
    .axi_texstore_fill_done      (axi_texstore_fill_done),
    .texstore_tag_fill_done_valid(texstore_tag_fill_done_valid),
    .texstore_tag_fill_done      (texstore_tag_fill_done),
    .filter_texstore_rd_en       (filter_texstore_rd_en),
    .filter_texstore_rd_lane     (filter_texstore_rd_lane),
    .filter_texstore_rd_slot     (filter_texstore_rd_slot),
    .texstore_filter_rd_stall    (texstore_filter_rd_stall),
    .texstore_filter_rd_data     (texstore_filter_rd_data),
    .queue_count_q               (queue_count_q),
    .queue_head_q                (queue_head_q),
    .done_count_q                (done_count_q),
    .lane_written                (lane_written),
    .entry_sub_q                 (entry_sub_q),
    .entry_addr_q                (entry_addr_q)
);
