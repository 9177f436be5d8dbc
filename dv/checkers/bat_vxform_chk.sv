// =============================================================================
// bat_vxform_chk.sv: corner transform handshake and ordering checks
// =============================================================================

module bat_vxform_chk
  import bat_pkg::*;
#(
    parameter int LATENCY = 30
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic            [NUM_EYES-1:0]      walk_vxform_corner_req_valid,
    input logic            [NUM_EYES-1:0]      vxform_walk_corner_req_ready,
    input bat_corner_req_t [NUM_EYES-1:0]      walk_vxform_corner_req,
    input logic            [NUM_EYES-1:0]      vxform_walk_corner_valid,
    input bat_corner_t     [NUM_EYES-1:0]      vxform_walk_corner,
    input bat_hbuf_t       [NUM_EYES-1:0][1:0] homography_vxform_hbuf
);

  logic [NUM_EYES-1:0] take;

  assign take = walk_vxform_corner_req_valid & vxform_walk_corner_req_ready;

  // ===========================================================================
  // Request handshake
  // ===========================================================================
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(vxform_walk_corner_req_ready));

  a_grant_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (vxform_walk_corner_req_ready & ~walk_vxform_corner_req_valid) == '0);

  a_grant_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    (walk_vxform_corner_req_valid != '0) |-> (vxform_walk_corner_req_ready != '0));

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_eye
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_vxform_corner_req_valid[eye] && !vxform_walk_corner_req_ready[eye]
      |=> walk_vxform_corner_req_valid[eye] && $stable(
        walk_vxform_corner_req[eye]
    ));

    a_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n)
      (walk_vxform_corner_req_valid == '1) && vxform_walk_corner_req_ready[eye]
      ##1 (walk_vxform_corner_req_valid == '1) |-> !vxform_walk_corner_req_ready[eye]);

    a_invalid_point_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      vxform_walk_corner_valid[eye] && !vxform_walk_corner[eye].valid_point
      |-> vxform_walk_corner[eye].u == '0 && vxform_walk_corner[eye].v == '0);

    c_take_hbuf_invalid :
    cover property (@(posedge clk) disable iff (!rst_n)
      take[eye] && !homography_vxform_hbuf[eye][walk_vxform_corner_req[eye].hsel].valid);
  end

  // ===========================================================================
  // One result per request, in order, at the fixed latency
  // ===========================================================================
  logic [NUM_EYES-1:0][LATENCY:1] take_history_q;
  localparam int FLIGHT_W = $clog2(LATENCY + 2);

  logic [NUM_EYES-1:0][FLIGHT_W-1:0] in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_history_q <= '0;
      in_flight_q    <= '0;
    end else begin
      for (int eye = 0; eye < NUM_EYES; eye++) begin
        take_history_q[eye] <= {take_history_q[eye][LATENCY-1:1], take[eye]};
        in_flight_q[eye] <= in_flight_q[eye] + FLIGHT_W'(take[eye])
                            - FLIGHT_W'(vxform_walk_corner_valid[eye]);
      end
    end
  end

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(vxform_walk_corner_valid));

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_order
    a_push_at_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
      vxform_walk_corner_valid[eye] == take_history_q[eye][LATENCY]);

    a_in_flight_bound :
    assert property (@(posedge clk) disable iff (!rst_n) in_flight_q[eye] <= FLIGHT_W'(LATENCY));

    a_no_push_without_request :
    assert property (@(posedge clk) disable iff (!rst_n)
      vxform_walk_corner_valid[eye] |-> in_flight_q[eye] != '0);
  end

endmodule

bind bat_vxform bat_vxform_chk #(
    .LATENCY(LATENCY)
) u_bat_vxform_chk (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .walk_vxform_corner_req_valid(walk_vxform_corner_req_valid),
    .vxform_walk_corner_req_ready(vxform_walk_corner_req_ready),
    .walk_vxform_corner_req      (walk_vxform_corner_req),
    .vxform_walk_corner_valid    (vxform_walk_corner_valid),
    .vxform_walk_corner          (vxform_walk_corner),
    .homography_vxform_hbuf      (homography_vxform_hbuf)
);
