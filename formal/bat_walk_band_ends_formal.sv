// =============================================================================
// bat_walk_band_ends_formal.sv: band end count against made less written
// =============================================================================

module bat_walk_band_ends_formal
  import bat_pkg::*;
#(
    localparam int COUNT_W = BAND_W + 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    band_end,
    input logic                    band_end_epoch,
    input logic                    filter_walk_write_valid,
    input logic                    filter_walk_write_last,
    input logic                    filter_walk_write_epoch,
    input logic                    epoch,
    input logic                    clear,
    input logic                    made_end_q,
    input logic                    made_epoch_q,
    input logic                    written_end_q,
    input logic                    written_epoch_q,
    input logic [1:0]              zero_q,
    input logic [1:0][COUNT_W-1:0] count_q
);

  localparam int OPEN_W = COUNT_W + 1;
  localparam logic [OPEN_W-1:0] OPEN_LIMIT = OPEN_W'((1 << COUNT_W) - 2);

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  logic first_q = 1'b1;
  logic checks_on;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    assume (first_q != rst_n);
  end

  assign checks_on = !first_q;

  // ===========================================================================
  // Band ends made and not yet written, per parity
  // ===========================================================================
  // Counted at the inputs, so a band end is open from the cycle after its
  // pulse to the cycle after its write. The environment writes a band end
  // only while one of its parity is open, and opens at most OPEN_LIMIT.
  logic [1:0]             made_in;
  logic [1:0]             written_in;
  logic [1:0]             made_wait;
  logic [1:0]             written_wait;
  logic [1:0][OPEN_W-1:0] open_q;

  for (genvar parity = 0; parity < 2; parity++) begin : g_parity
    assign made_in[parity] = band_end && (band_end_epoch == 1'(parity));
    assign written_in[parity] = filter_walk_write_valid && filter_walk_write_last
                             && (filter_walk_write_epoch == 1'(parity));
    assign made_wait[parity] = made_end_q && (made_epoch_q == 1'(parity));
    assign written_wait[parity] = written_end_q && (written_epoch_q == 1'(parity));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_q[parity] <= '0;
      end else begin
        open_q[parity] <= open_q[parity] + OPEN_W'(made_in[parity]) - OPEN_W'(written_in[parity]);
      end
    end

    always_comb begin
      if (checks_on) begin
        assume (!written_in[parity] || (open_q[parity] != '0));
        assume (!made_in[parity] || (open_q[parity] < OPEN_LIMIT));
      end
    end

    // The count holds the open band ends, less a pulse not yet counted and
    // plus a write not yet counted
    always_comb begin
      a_count_open :
      assert (!checks_on || (OPEN_W'(count_q[parity]) + OPEN_W'(made_wait[parity])
                             == open_q[parity] + OPEN_W'(written_wait[parity])));
    end

    always_comb begin
      a_zero_flag : assert (!checks_on || (zero_q[parity] == (count_q[parity] == '0)));
    end
  end

  // ===========================================================================
  // Clear flag
  // ===========================================================================
  always_comb begin
    a_clear_zero : assert (!checks_on || (clear == (count_q[epoch] == '0)));
  end

  // With no pulse of its parity waiting to be counted, a clear parity has no
  // band end open
  always_comb begin
    a_clear_none_open : assert (!checks_on || !clear || made_wait[epoch] || (open_q[epoch] == '0));
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // Both parities hold band ends at once, and a parity drains from three to
  // clear
  logic three_seen_q;

  always_ff @(posedge clk) begin
    if (!checks_on) begin
      three_seen_q <= 1'b0;
    end else if (count_q[epoch] == COUNT_W'(3)) begin
      three_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (checks_on) begin
      c_both_open : cover ((count_q[0] != '0) && (count_q[1] != '0));
      c_clear_after_three : cover (three_seen_q && clear && (count_q[!epoch] != '0));
    end
  end

endmodule

bind bat_walk_band_ends bat_walk_band_ends_formal u_bat_walk_band_ends_formal (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .band_end               (band_end),
    .band_end_epoch         (band_end_epoch),
    .filter_walk_write_valid(filter_walk_write_valid),
    .filter_walk_write_last (filter_walk_write_last),
    .filter_walk_write_epoch(filter_walk_write_epoch),
    .epoch                  (epoch),
    .clear                  (clear),
    .made_end_q             (made_end_q),
    .made_epoch_q           (made_epoch_q),
    .written_end_q          (written_end_q),
    .written_epoch_q        (written_epoch_q),
    .zero_q                 (zero_q),
    .count_q                (count_q)
);
