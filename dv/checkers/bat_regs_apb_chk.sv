// =============================================================================
// bat_regs_apb_chk.sv: APB completer and requester protocol checks
// =============================================================================

module bat_regs_apb_chk
  import bat_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  apb_ready_q
);

  // ===========================================================================
  // Completer outputs
  // ===========================================================================
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  a_rdata_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_pready |-> apb_prdata == '0);

  // One wait state follows the reset release, none later
  a_no_wait_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_ready_q && apb_psel && apb_penable |-> apb_pready);

  a_ready_after_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> apb_ready_q);

  // ===========================================================================
  // Requester rules seen at the port
  // ===========================================================================
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable |-> $past(apb_psel));

  a_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready |=>
      apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable);

endmodule

bind bat_regs_apb bat_regs_apb_chk u_regs_apb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_prdata (apb_prdata),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr),
    .apb_ready_q(apb_ready_q)
);
