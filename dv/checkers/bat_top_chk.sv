// =============================================================================
// bat_top_chk.sv: AXI read and video stream port checks
// =============================================================================

module bat_top_chk
  import bat_pkg::*;
#(
    parameter int PIX_PER_CLK = 2,
    parameter int OUTSTANDING = 512
) (
    input logic clk,
    input logic rst_n_sync,

    // AXI read
    input logic                  axi_arvalid,
    input logic                  axi_arready,
    input logic [  AXI_ID_W-1:0] axi_arid,
    input logic [AXI_ADDR_W-1:0] axi_araddr,
    input logic [ AXI_LEN_W-1:0] axi_arlen,
    input logic [           2:0] axi_arsize,
    input logic [           1:0] axi_arburst,
    input logic [           3:0] axi_arcache,
    input logic [           2:0] axi_arprot,
    input logic                  axi_arlock,
    input logic [           3:0] axi_arqos,
    input logic                  axi_rvalid,
    input logic                  axi_rready,
    input logic                  axi_rlast,

    // Video streams
    input logic [NUM_EYES-1:0][PIXEL_W*PIX_PER_CLK-1:0] vid_tdata,
    input logic [NUM_EYES-1:0]                          vid_tvalid,
    input logic [NUM_EYES-1:0]                          vid_tready,
    input logic [NUM_EYES-1:0]                          vid_tuser,
    input logic [NUM_EYES-1:0]                          vid_tlast,

    // Frame
    input logic              seq_units_frame_start,
    input logic [XPOS_W-1:0] active_width
);

  localparam logic [2:0] SIZE_64B = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam int PAGE_BEATS = 4096 / AXI_BEAT_B;
  localparam int OUT_W = $clog2(OUTSTANDING + 2) + 1;
  localparam int PIX_SHIFT = $clog2(PIX_PER_CLK);

  // ===========================================================================
  // Read address channel
  // ===========================================================================
  a_ar_low_in_reset :
  assert property (@(posedge clk) !rst_n_sync |-> !axi_arvalid && !axi_rready);

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    axi_arvalid && !axi_arready |=> axi_arvalid
      && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ));

  a_ar_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    axi_arvalid |-> axi_arsize == SIZE_64B && axi_arburst == BURST_INCR
      && axi_arcache == CACHE_MODIFIABLE && axi_arprot == '0 && !axi_arlock && axi_arqos == '0);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n_sync) axi_arvalid |-> axi_araddr[5:0] == '0);

  a_ar_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    axi_arvalid |-> (32'(axi_araddr[11:6]) + 32'(axi_arlen)) < PAGE_BEATS);

  // ===========================================================================
  // Read data channel and reads in flight
  // ===========================================================================
  a_rready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n_sync) rst_n_sync ##1 rst_n_sync |-> axi_rready);

  logic [OUT_W-1:0] in_flight_q;
  logic             ar_fire;
  logic             r_last_fire;

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_last_fire = axi_rvalid && axi_rready && axi_rlast;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      in_flight_q <= '0;
    end else if (ar_fire != r_last_fire) begin
      in_flight_q <= ar_fire ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
    end
  end

  a_in_flight_limit :
  assert property (@(posedge clk) disable iff (!rst_n_sync) in_flight_q <= OUT_W'(OUTSTANDING));

  a_r_has_read :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
    axi_rvalid && axi_rready |-> in_flight_q != '0 || ar_fire);

  // ===========================================================================
  // Video streams
  // ===========================================================================
  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_eye
    logic              take;
    logic              line_open_q;
    logic              tuser_seen_q;
    logic [XPOS_W-1:0] beat_q;
    logic [XPOS_W-1:0] line_beats_q;

    assign take = vid_tvalid[eye] && vid_tready[eye];

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        line_open_q  <= 1'b0;
        beat_q       <= '0;
        line_beats_q <= '0;
      end else if (take) begin
        line_open_q <= !vid_tlast[eye];
        beat_q      <= vid_tlast[eye] ? '0 : beat_q + 1'b1;
        if (!line_open_q) begin
          line_beats_q <= active_width >> PIX_SHIFT;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        tuser_seen_q <= 1'b0;
      end else if (seq_units_frame_start) begin
        tuser_seen_q <= 1'b0;
      end else if (take && vid_tuser[eye]) begin
        tuser_seen_q <= 1'b1;
      end
    end

    a_tvalid_low_in_reset :
    assert property (@(posedge clk) !rst_n_sync |-> !vid_tvalid[eye]);

    a_tvalid_hold :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      vid_tvalid[eye] && !vid_tready[eye] |=> vid_tvalid[eye]);

    a_payload_hold :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      vid_tvalid[eye] && !vid_tready[eye]
        |=> $stable(
        vid_tdata[eye]
    ) && $stable(
        vid_tuser[eye]
    ) && $stable(
        vid_tlast[eye]
    ));

    a_tuser_first_beat :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      vid_tvalid[eye] && vid_tuser[eye] |-> !line_open_q);

    a_one_tuser_per_frame :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      take && vid_tuser[eye] |-> !tuser_seen_q);

    a_tlast_at_width :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      take && line_open_q |-> vid_tlast[eye] == (beat_q + 1'b1 == line_beats_q));
  end

endmodule

bind bat_top bat_top_chk #(
    .PIX_PER_CLK(PIX_PER_CLK),
    .OUTSTANDING(OUTSTANDING)
) u_bat_top_chk (
    .clk                  (clk),
    .rst_n_sync           (rst_n_sync),
    .axi_arvalid          (axi_arvalid),
    .axi_arready          (axi_arready),
    .axi_arid             (axi_arid),
    .axi_araddr           (axi_araddr),
    .axi_arlen            (axi_arlen),
    .axi_arsize           (axi_arsize),
    .axi_arburst          (axi_arburst),
    .axi_arcache          (axi_arcache),
    .axi_arprot           (axi_arprot),
    .axi_arlock           (axi_arlock),
    .axi_arqos            (axi_arqos),
    .axi_rvalid           (axi_rvalid),
    .axi_rready           (axi_rready),
    .axi_rlast            (axi_rlast),
    .vid_tdata            (vid_tdata),
    .vid_tvalid           (vid_tvalid),
    .vid_tready           (vid_tready),
    .vid_tuser            (vid_tuser),
    .vid_tlast            (vid_tlast),
    .seq_units_frame_start(seq_units_frame_start),
    .active_width         (regs_frame_cfg.active_width)
);
