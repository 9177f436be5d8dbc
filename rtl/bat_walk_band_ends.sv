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

  logic                             written_end_q;
  logic                             written_epoch_q;
  logic [PARITIES-1:0][COUNT_W-1:0] count_q;
  logic [PARITIES-1:0][COUNT_W-1:0] count_next;
  logic [PARITIES-1:0]              zero_q;
  logic [PARITIES-1:0]              made;
  logic [PARITIES-1:0]              written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_end_q <= 1'b0;
    end else begin
      written_end_q <= filter_walk_write_valid && filter_walk_write_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_epoch_q <= 1'b0;
    end else if (filter_walk_write_valid) begin
      written_epoch_q <= filter_walk_write_epoch;
    end
  end

  for (genvar parity = 0; parity < PARITIES; parity++) begin : g_parity
    assign made[parity] = band_end && (band_end_epoch == 1'(parity));
    assign written[parity] = written_end_q && (written_epoch_q == 1'(parity));

    always_comb begin
      count_next[parity] = count_q[parity];
      if (made[parity] && !written[parity]) begin
        count_next[parity] = count_q[parity] + COUNT_W'(1);
      end else if (written[parity] && !made[parity]) begin
        count_next[parity] = count_q[parity] - COUNT_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[parity] <= '0;
        zero_q[parity]  <= 1'b1;
      end else if (made[parity] != written[parity]) begin
        count_q[parity] <= count_next[parity];
        zero_q[parity]  <= (count_next[parity] == '0);
      end
    end
  end

  assign clear = zero_q[epoch];

endmodule
