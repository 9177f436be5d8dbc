// =============================================================================
// bat_budget_driver.sv: driving unit of the port budget check
// =============================================================================

module bat_budget_driver (
    input  logic clk,
    input  logic source_driver_direct,
    input  logic source_driver_inverted,
    output logic driver_receiver_direct,
    output logic driver_receiver_inverted
);

  // Output flops
  logic direct_q;
  logic inverted_q;

  always_ff @(posedge clk) begin
    direct_q   <= source_driver_direct;
    inverted_q <= source_driver_inverted;
  end

  assign driver_receiver_direct   = direct_q;
  assign driver_receiver_inverted = inverted_q;

endmodule
