// =============================================================================
// bat_tag_frontier_ref.sv: miss numbering with the count added directly
// =============================================================================

module bat_tag_frontier_ref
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
    output logic                             window_open,
    output logic [   WINDOW-1:0]             done
);

  localparam int WORD_W = 8;
  localparam int WORDS = WINDOW / WORD_W;
  localparam int WORD_INDEX_W = $clog2(WORDS);
  localparam int BIT_W = $clog2(WORD_W);
  localparam int RUN_W = $clog2(WORD_W + 1);

  logic [MISS_W-1:0] newest_q;
  logic [MISS_W-1:0] frontier_q;
  logic [WINDOW-1:0] done_q;

  // ===========================================================================
  // Miss numbering
  // ===========================================================================
  logic [ALLOC_W-1:0] alloc_count;
  logic [TAG_BANKS-1:0][MISS_W-1:0] newest_ahead;

  always_comb begin
    for (int rank = 0; rank < TAG_BANKS; rank++) begin
      newest_ahead[rank] = newest_q + MISS_W'(rank + 1);
    end
  end

  always_comb begin
    logic [ALLOC_W-1:0] earlier;
    earlier = '0;
    for (int bank = 0; bank < TAG_BANKS; bank++) begin
      alloc_seq[bank] = newest_ahead[earlier[1:0]];
      earlier = earlier + ALLOC_W'(alloc[bank]);
    end
    alloc_count = earlier;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_q <= '0;
    end else if (alloc_count != '0) begin
      newest_q <= newest_q + MISS_W'(alloc_count);
    end
  end

  logic [MISS_W-1:0] in_flight;
  logic window_open_q;

  assign in_flight = newest_q + MISS_W'(alloc_count) - frontier_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q <= 1'b1;
    end else begin
      window_open_q <= in_flight <= MISS_W'(WINDOW - 2 * TAG_BANKS);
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

  assign newest   = newest_q + MISS_W'(alloc_count);
  assign frontier = frontier_q;
  assign done     = done_q;

endmodule
