// =============================================================================
// bat_budget_receiver.sv: receiving unit of the port budget check
// =============================================================================

module bat_budget_receiver (
    input  logic clk,
    input  logic driver_receiver_direct,
    input  logic driver_receiver_inverted,
    output logic receiver_sink_direct,
    output logic receiver_sink_inverted
);

  // Input flops
  logic direct_q;
  logic inverted_q;

  always_ff @(posedge clk) begin
    direct_q   <= driver_receiver_direct;
    inverted_q <= ~driver_receiver_inverted;
  end

  assign receiver_sink_direct   = direct_q;
  assign receiver_sink_inverted = inverted_q;

endmodule
