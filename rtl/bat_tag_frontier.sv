// =============================================================================
// bat_tag_frontier.sv: miss numbering, fill bitmap and frontier
// =============================================================================

module bat_tag_frontier
  import bat_pkg::*;
#(
    parameter  int WINDOW  = 1024,
    localparam int ALLOC_W = $clog2(TAG_BANKS + 1),
    localparam int INDEX_W = $clog2(WINDOW)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [TAG_BANKS-1:0]             alloc,
    output logic [TAG_BANKS-1:0][MISS_W-1:0] alloc_seq,
    input  logic                             fill_valid,
    input  logic [  INDEX_W-1:0]             fill_index,
    output logic [   MISS_W-1:0]             newest,
    output logic [   MISS_W-1:0]             frontier,
    output logic                             window_open
);

  localparam int WORD_W = 8;
  localparam int WORDS = WINDOW / WORD_W;
  localparam int WORD_INDEX_W = $clog2(WORDS);
  localparam int BIT_W = $clog2(WORD_W);
  localparam int RUN_W = $clog2(WORD_W + 1);
  localparam int OPEN_MAX = WINDOW - 2 * TAG_BANKS;
  localparam int COUNT_CASES = 1 << ALLOC_W;

  if (WINDOW < 2 * WORD_W || (1 << INDEX_W) != WINDOW || WINDOW > (1 << (MISS_W - 2)))
  begin : g_bad_window
    $fatal(1, "bat_tag_frontier: WINDOW must be a power of two from 16 to 2^14");
  end

  logic [ MISS_W-1:0] newest_q;
  logic [ MISS_W-1:0] frontier_q;
  logic [ WINDOW-1:0] done_q;

  // ===========================================================================
  // Miss numbering
  // ===========================================================================
  // Every bank registers its allocation before it reaches here, so the
  // numbers of a cycle are those of the previous cycle's decisions. newest
  // adds them to the base, which is the number a request made in this cycle
  // records.
  logic [ALLOC_W-1:0] alloc_count;

  assign alloc_count = ALLOC_W'($countones(alloc));
  assign newest      = newest_q + MISS_W'(alloc_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_q <= '0;
    end else if (alloc_count != '0) begin
      newest_q <= newest;
    end
  end

  // Misses are numbered in bank order within a cycle. The candidate is picked
  // with an AND-OR select rather than an indexed one, because synthesis merges
  // adders that feed a multiplexer back into one add after the select.
  logic [TAG_BANKS-1:0][MISS_W-1:0] candidate;

  always_comb begin
    for (int rank = 0; rank < TAG_BANKS; rank++) begin
      candidate[rank] = newest_q + MISS_W'(rank + 1);
    end
  end

  always_comb begin
    for (int bank = 0; bank < TAG_BANKS; bank++) begin
      logic [ALLOC_W-1:0] earlier;
      earlier = '0;
      for (int other = 0; other < bank; other++) begin
        earlier = earlier + ALLOC_W'(alloc[other]);
      end
      alloc_seq[bank] = '0;
      for (int rank = 0; rank <= bank; rank++) begin
        alloc_seq[bank] = alloc_seq[bank] | (candidate[rank] & {MISS_W{earlier == ALLOC_W'(rank)}});
      end
    end
  end

  // Window test one cycle ahead. The register is used by the decisions of the
  // next cycle, which are numbered one cycle later still, so the limit leaves
  // room for two cycles of banks. The count of this cycle selects one of the
  // compares, so that no add lies ahead of the subtract. The second range of
  // each compare covers a difference that wraps when the count is added.
  logic [MISS_W-1:0] base_in_flight;
  logic [COUNT_CASES-1:0] open_by_count;
  logic window_open_q;

  assign base_in_flight = newest_q - frontier_q;

  always_comb begin
    for (int count = 0; count < COUNT_CASES; count++) begin
      open_by_count[count] = (base_in_flight <= MISS_W'(OPEN_MAX - count))
          || (count != 0 && base_in_flight >= MISS_W'((1 << MISS_W) - count));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q <= 1'b1;
    end else begin
      window_open_q <= open_by_count[alloc_count];
    end
  end

  assign window_open = window_open_q;

  // ===========================================================================
  // Frontier advance over the word of the next miss
  // ===========================================================================
  logic [INDEX_W-1:0] next_index;
  logic [WORD_INDEX_W-1:0] word_index;
  logic [BIT_W-1:0] bit_offset;
  logic [WORD_W-1:0] word;
  logic [WORD_W-1:0] ahead;
  logic [RUN_W-1:0] run;
  logic [WORD_W-1:0] run_mask;

  assign next_index = frontier_q[INDEX_W-1:0] + INDEX_W'(1);
  assign word_index = next_index[BIT_W+:WORD_INDEX_W];
  assign bit_offset = next_index[BIT_W-1:0];
  assign word       = done_q[word_index*WORD_W+:WORD_W];
  assign ahead      = word >> bit_offset;

  always_comb begin
    logic open_run;
    run = '0;
    open_run = 1'b1;
    for (int index = 0; index < WORD_W; index++) begin
      open_run = open_run && ahead[index];
      if (open_run) begin
        run = RUN_W'(index + 1);
      end
    end
  end

  assign run_mask = ((WORD_W'(1) << run) - WORD_W'(1)) << bit_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frontier_q <= '0;
    end else if (run != '0) begin
      frontier_q <= frontier_q + MISS_W'(run);
    end
  end

  // ===========================================================================
  // Completion bitmap
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      if (run != '0) begin
        done_q[word_index*WORD_W+:WORD_W] <= word & ~run_mask;
      end
      if (fill_valid) begin
        done_q[fill_index] <= 1'b1;
      end
    end
  end

  assign frontier = frontier_q;

endmodule
