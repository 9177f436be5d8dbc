// =============================================================================
// bat_axi_rd_chk.sv: AXI read master protocol and arbitration checks
// =============================================================================

module bat_axi_rd_chk
  import bat_pkg::*;
#(
    parameter int OUTSTANDING = 512
) (
    input logic clk,
    input logic rst_n,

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
    input logic [  AXI_ID_W-1:0] axi_rid,
    input logic                  axi_rlast,

    input logic          [NUM_EYES-1:0] tag_axi_miss_valid,
    input logic          [NUM_EYES-1:0] tag_axi_miss_ready,
    input bat_miss_t     [NUM_EYES-1:0] tag_axi_miss,
    input logic          [NUM_EYES-1:0] mesh_axi_req_valid,
    input logic          [NUM_EYES-1:0] mesh_axi_req_ready,
    input bat_mesh_req_t [NUM_EYES-1:0] mesh_axi_req,

    input logic           [NUM_EYES-1:0] axi_texstore_fill_valid,
    input bat_fill_t      [NUM_EYES-1:0] axi_texstore_fill,
    input logic           [NUM_EYES-1:0] axi_tag_fill_done_valid,
    input bat_fill_done_t [NUM_EYES-1:0] axi_tag_fill_done,
    input logic           [NUM_EYES-1:0] axi_mesh_beat_valid,
    input bat_mesh_beat_t [NUM_EYES-1:0] axi_mesh_beat,

    input logic [NUM_EYES-1:0] axi_regs_texel_beat,
    input logic [NUM_EYES-1:0] axi_regs_mesh_beat,
    input logic [NUM_EYES-1:0] axi_regs_fill_error,
    input logic [NUM_EYES-1:0] axi_regs_mesh_error,
    input logic                axi_regs_fill_error_valid
);

  localparam int ID_COUNT = 1 << AXI_ID_W;
  localparam int READS_PER_ID = (OUTSTANDING > ID_COUNT) ? OUTSTANDING / ID_COUNT : 1;
  localparam int MAX_BURST_BEATS = 16;
  localparam int PAGE_BEATS = 64;
  localparam logic [TILE_TEXELS-1:0] MASK_ALL = '1;
  localparam logic [TILE_TEXELS-1:0] MASK_FIRST_HALF = 16'h00FF;
  localparam logic [TILE_TEXELS-1:0] MASK_SECOND_HALF = 16'hFF00;

  // ===========================================================================
  // Start of checking
  // ===========================================================================
  // Nothing has a defined value before the first reset edge, so the checks
  // start at the second rising clock edge.
  logic [1:0] edges_q = 2'b00;
  logic checks_on;

  always @(posedge clk) edges_q <= {edges_q[0], 1'b1};

  assign checks_on = edges_q[1];

  logic ar_fire;
  logic r_fire;
  logic [NUM_EYES-1:0] miss_fire;
  logic [NUM_EYES-1:0] mesh_fire;

  assign ar_fire   = axi_arvalid && axi_arready;
  assign r_fire    = axi_rvalid && axi_rready;
  assign miss_fire = tag_axi_miss_valid & tag_axi_miss_ready;
  assign mesh_fire = mesh_axi_req_valid & mesh_axi_req_ready;

  // ===========================================================================
  // Reset
  // ===========================================================================
  // A reset held from time zero has no falling edge before the first clock,
  // so the outputs are checked from the second cycle of a reset on.
  a_no_ar_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on) !rst_n ##1 !rst_n |-> !axi_arvalid);

  a_no_rready_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on) !rst_n ##1 !rst_n |-> !axi_rready);

  a_rready_first_cycle :
  assert property (@(posedge clk) disable iff (!checks_on) !rst_n ##1 rst_n |-> !axi_rready);

  a_rready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rst_n ##1 rst_n |-> axi_rready);

  a_no_output_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on) !rst_n ##1 !rst_n |->
    !(|{axi_texstore_fill_valid, axi_tag_fill_done_valid, axi_mesh_beat_valid, tag_axi_miss_ready,
        mesh_axi_req_ready}));

  // ===========================================================================
  // Read address channel
  // ===========================================================================
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    axi_arvalid && !axi_arready |=> axi_arvalid &&
      $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arcache, axi_arprot,
               axi_arlock, axi_arqos}
  ));

  a_ar_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    axi_arvalid |-> axi_arsize == 3'd6 && axi_arburst == 2'b01 && axi_arcache == 4'b0011 &&
      axi_arprot == 3'b000 && !axi_arlock && axi_arqos == 4'b0000);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) axi_arvalid |-> axi_araddr[5:0] == '0);

  a_ar_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    axi_arvalid |-> axi_arlen < AXI_LEN_W'(MAX_BURST_BEATS));

  a_ar_no_4k_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    axi_arvalid |-> 32'(axi_araddr[11:6]) + 32'(axi_arlen) < PAGE_BEATS);

  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) axi_arvalid |-> 32'(axi_arid) < OUTSTANDING);

  // ===========================================================================
  // Reads in flight per ID
  // ===========================================================================
  int unsigned id_reads[ID_COUNT];
  int unsigned reads_in_flight;
  int unsigned ar_id_reads;
  int unsigned r_id_reads;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (id_reads[id]) id_reads[id] = 0;
      reads_in_flight = 0;
    end else begin
      if (r_fire && axi_rlast && id_reads[axi_rid] != 0) begin
        id_reads[axi_rid]--;
        reads_in_flight--;
      end
      if (ar_fire) begin
        id_reads[axi_arid]++;
        reads_in_flight++;
      end
    end
  end

  always_comb begin
    ar_id_reads = id_reads[axi_arid];
    r_id_reads  = id_reads[axi_rid];
  end

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ar_fire |-> ar_id_reads < READS_PER_ID);

  a_ar_within_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ar_fire |-> reads_in_flight < OUTSTANDING);

  a_r_id_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) r_fire |-> r_id_reads != 0);

  // ===========================================================================
  // Requesters
  // ===========================================================================
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(
      {miss_fire, mesh_fire}
  ));

  a_mesh_first :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) |miss_fire |-> !(|mesh_axi_req_valid));

  logic last_miss_eye_q;
  logic last_mesh_eye_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_miss_eye_q <= 1'b1;
      last_mesh_eye_q <= 1'b1;
    end else begin
      if (|miss_fire) last_miss_eye_q <= miss_fire[1];
      if (|mesh_fire) last_mesh_eye_q <= mesh_fire[1];
    end
  end

  a_miss_eyes_alternate :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (&tag_axi_miss_valid) && (|miss_fire) |-> miss_fire[1] != last_miss_eye_q);

  a_mesh_eyes_alternate :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (&mesh_axi_req_valid) && (|mesh_fire) |-> mesh_fire[1] != last_mesh_eye_q);

  a_grant_issues_read :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (|{miss_fire, mesh_fire}) |=> axi_arvalid);

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_eye
    a_miss_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      tag_axi_miss_valid[eye] && !tag_axi_miss_ready[eye] |=>
        tag_axi_miss_valid[eye] && $stable(
        tag_axi_miss[eye]
    ));

    a_mesh_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      mesh_axi_req_valid[eye] && !mesh_axi_req_ready[eye] |=>
        mesh_axi_req_valid[eye] && $stable(
        mesh_axi_req[eye]
    ));

    // =========================================================================
    // Fill outputs
    // =========================================================================
    a_done_with_last_write :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      axi_tag_fill_done_valid[eye] |-> axi_texstore_fill_valid[eye] &&
        axi_texstore_fill[eye].slot == axi_tag_fill_done[eye].slot);

    a_error_fills_whole_line :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      axi_tag_fill_done_valid[eye] && axi_tag_fill_done[eye].error |->
        axi_texstore_fill[eye].texel_mask == MASK_ALL);

    a_fill_mask_shape :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      axi_texstore_fill_valid[eye] |-> axi_texstore_fill[eye].texel_mask inside
        {MASK_ALL, MASK_FIRST_HALF, MASK_SECOND_HALF});

    a_fill_error_event :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      axi_regs_fill_error[eye] == (axi_tag_fill_done_valid[eye] && axi_tag_fill_done[eye].error));

    a_mesh_error_event :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      axi_regs_mesh_error[eye] == (axi_mesh_beat_valid[eye] && axi_mesh_beat[eye].error));
  end

  a_one_beat_out :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(
      {axi_texstore_fill_valid, axi_mesh_beat_valid}
  ));

  a_beat_events :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    axi_regs_texel_beat == axi_texstore_fill_valid && axi_regs_mesh_beat == axi_mesh_beat_valid);

  a_error_address_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    axi_regs_fill_error_valid == (|axi_regs_fill_error));

endmodule

bind bat_axi_rd bat_axi_rd_chk #(
    .OUTSTANDING(OUTSTANDING)
) u_bat_axi_rd_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .axi_arvalid              (axi_arvalid),
    .axi_arready              (axi_arready),
    .axi_arid                 (axi_arid),
    .axi_araddr               (axi_araddr),
    .axi_arlen                (axi_arlen),
    .axi_arsize               (axi_arsize),
    .axi_arburst              (axi_arburst),
    .axi_arcache              (axi_arcache),
    .axi_arprot               (axi_arprot),
    .axi_arlock               (axi_arlock),
    .axi_arqos                (axi_arqos),
    .axi_rvalid               (axi_rvalid),
    .axi_rready               (axi_rready),
    .axi_rid                  (axi_rid),
    .axi_rlast                (axi_rlast),
    .tag_axi_miss_valid       (tag_axi_miss_valid),
    .tag_axi_miss_ready       (tag_axi_miss_ready),
    .tag_axi_miss             (tag_axi_miss),
    .mesh_axi_req_valid       (mesh_axi_req_valid),
    .mesh_axi_req_ready       (mesh_axi_req_ready),
    .mesh_axi_req             (mesh_axi_req),
    .axi_texstore_fill_valid  (axi_texstore_fill_valid),
    .axi_texstore_fill        (axi_texstore_fill),
    .axi_tag_fill_done_valid  (axi_tag_fill_done_valid),
    .axi_tag_fill_done        (axi_tag_fill_done),
    .axi_mesh_beat_valid      (axi_mesh_beat_valid),
    .axi_mesh_beat            (axi_mesh_beat),
    .axi_regs_texel_beat      (axi_regs_texel_beat),
    .axi_regs_mesh_beat       (axi_regs_mesh_beat),
    .axi_regs_fill_error      (axi_regs_fill_error),
    .axi_regs_mesh_error      (axi_regs_mesh_error),
    .axi_regs_fill_error_valid(axi_regs_fill_error_valid)
);
