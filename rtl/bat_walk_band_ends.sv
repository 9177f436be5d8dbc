// =============================================================================
// bat_walk_band_ends.sv: band ends in flight between walker and reorder buffer
// =============================================================================

module bat_walk_band_ends
  import bat_pkg::*;
#(
    localparam int COUNT_W = BAND_W + 2
) (
    input logic clk,
    input logic rst_n,

    // A band's last group enters the pair queue
    input logic band_end,
    input logic band_end_epoch,

    // Filter writes to the reorder buffer
    input logic filter_walk_write_valid,
    input logic filter_walk_write_last,
    input logic filter_walk_write_epoch,

    // Parity of the frame to begin, and no band end of it in flight
    input  logic epoch,
    output logic clear
);

  localparam int PARITIES = 2;

  // A band's last group reaches the reorder buffer after the rest of its
  // groups, because the pair queue, tag unit and filter keep their order and
  // drop none. A zero count of a parity therefore means that none of its
  // groups is on its way. One frame of a parity is counted at a time, and
  // a band ends at most twice in it, the second time after an abandonment
  // restarts at it, which sets the width.
  //
  // Both events are registered before they are counted, which keeps the
  // interpolator's stop and issue logic and the filter's output stage off
  // the counter. The walker reads the count only after its flush, several
  // clocks after the last band end it made, so the extra clock is never seen.

  // ===========================================================================
  // Event registers
  // ===========================================================================
  logic made_end_q;
  logic made_epoch_q;
  logic written_end_q;
  logic written_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      made_end_q    <= 1'b0;
      written_end_q <= 1'b0;
    end else begin
      made_end_q    <= band_end;
      written_end_q <= filter_walk_write_valid && filter_walk_write_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      made_epoch_q <= 1'b0;
    end else if (band_end) begin
      made_epoch_q <= band_end_epoch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_epoch_q <= 1'b0;
    end else if (filter_walk_write_valid) begin
      written_epoch_q <= filter_walk_write_epoch;
    end
  end

  // ===========================================================================
  // Counts per parity
  // ===========================================================================
  // The count moves by one at most, so it reaches zero exactly when it is one
  // and a write comes in. The zero flag is taken from that test rather than
  // from the adder's result.
  logic [PARITIES-1:0][COUNT_W-1:0] count_q;
  logic [PARITIES-1:0]              zero_q;
  logic [PARITIES-1:0]              made;
  logic [PARITIES-1:0]              written;

  for (genvar parity = 0; parity < PARITIES; parity++) begin : g_parity
    assign made[parity]    = made_end_q && (made_epoch_q == 1'(parity));
    assign written[parity] = written_end_q && (written_epoch_q == 1'(parity));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[parity] <= '0;
        zero_q[parity]  <= 1'b1;
      end else if (made[parity] != written[parity]) begin
        count_q[parity] <= made[parity] ? count_q[parity] + COUNT_W'(1) :
                                          count_q[parity] - COUNT_W'(1);
        zero_q[parity] <= written[parity] && (count_q[parity] == COUNT_W'(1));
      end
    end
  end

  assign clear = zero_q[epoch];

endmodule
