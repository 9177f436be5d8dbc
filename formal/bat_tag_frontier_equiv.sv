// =============================================================================
// bat_tag_frontier_equiv.sv: miter against the directly added miss count
// =============================================================================

module bat_tag_frontier_equiv
  import bat_pkg::*;
#(
    parameter  int WINDOW  = 1024,
    localparam int INDEX_W = $clog2(WINDOW)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [TAG_BANKS-1:0]             alloc,
    input logic [TAG_BANKS-1:0][MISS_W-1:0] alloc_seq,
    input logic                             fill_valid,
    input logic [  INDEX_W-1:0]             fill_index,
    input logic [   MISS_W-1:0]             newest,
    input logic [   MISS_W-1:0]             frontier,
    input logic                             window_open,
    input logic [   WINDOW-1:0]             done_q
);

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  // Only the first step is tied to reset. Afterwards reset is a free input
  // like the others, since both sides share it.
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (!first_q || !rst_n);
  end

  // ===========================================================================
  // Reference
  // ===========================================================================
  logic [TAG_BANKS-1:0][MISS_W-1:0] ref_alloc_seq;
  logic [MISS_W-1:0] ref_newest;
  logic [MISS_W-1:0] ref_frontier;
  logic ref_window_open;
  logic [WINDOW-1:0] ref_done;

  bat_tag_frontier_ref #(
      .WINDOW(WINDOW)
  ) u_reference (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (alloc),
      .alloc_seq  (ref_alloc_seq),
      .fill_valid (fill_valid),
      .fill_index (fill_index),
      .newest     (ref_newest),
      .frontier   (ref_frontier),
      .window_open(ref_window_open),
      .done       (ref_done)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    a_same_newest : assert (newest == ref_newest);
  end

  always_comb begin
    a_same_frontier : assert (frontier == ref_frontier);
  end

  always_comb begin
    a_same_window_open : assert (window_open == ref_window_open);
  end

  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_bank
    always_comb begin
      a_same_alloc_seq : assert (alloc_seq[bank] == ref_alloc_seq[bank]);
    end
  end

  // Induction lemma, the completion maps agree
  always_comb begin
    a_same_done : assert (done_q == ref_done);
  end

endmodule

bind bat_tag_frontier bat_tag_frontier_equiv #(
    .WINDOW(WINDOW)
) u_bat_tag_frontier_equiv (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc      (alloc),
    .alloc_seq  (alloc_seq),
    .fill_valid (fill_valid),
    .fill_index (fill_index),
    .newest     (newest),
    .frontier   (frontier),
    .window_open(window_open),
    .done_q     (done_q)
);
