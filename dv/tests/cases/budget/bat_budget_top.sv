// =============================================================================
// bat_budget_top.sv: driving and receiving units joined
// =============================================================================

module bat_budget_top (
    input  logic clk,
    input  logic source_driver_direct,
    input  logic source_driver_inverted,
    output logic receiver_sink_direct,
    output logic receiver_sink_inverted
);

  logic driver_receiver_direct;
  logic driver_receiver_inverted;

  bat_budget_driver u_driver (
      .clk                     (clk),
      .source_driver_direct    (source_driver_direct),
      .source_driver_inverted  (source_driver_inverted),
      .driver_receiver_direct  (driver_receiver_direct),
      .driver_receiver_inverted(driver_receiver_inverted)
  );

  bat_budget_receiver u_receiver (
      .clk                     (clk),
      .driver_receiver_direct  (driver_receiver_direct),
      .driver_receiver_inverted(driver_receiver_inverted),
      .receiver_sink_direct    (receiver_sink_direct),
      .receiver_sink_inverted  (receiver_sink_inverted)
  );

endmodule
