// =============================================================================
// bat_reset_sync.sv: reset synchronizer, asynchronous assert
// =============================================================================

module bat_reset_sync #(
    parameter int STAGES = 3
) (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  if (STAGES < 2) begin : g_bad_stages
    $fatal(1, "bat_reset_sync: STAGES must be at least 2");
  end

  // The last stage is kept apart from the chain, since only it drives the
  // asynchronous resets of the engine.
  logic [STAGES-2:0] sync_chain_q;
  logic              sync_out_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      sync_chain_q <= '0;
      sync_out_q   <= 1'b0;
    end else begin
      sync_chain_q <= (sync_chain_q << 1) | (STAGES - 1)'(1);
      sync_out_q   <= sync_chain_q[STAGES-2];
    end
  end

  assign rst_n_sync = sync_out_q;

endmodule
