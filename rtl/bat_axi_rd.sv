// =============================================================================
// bat_axi_rd.sv: AXI4 read master and fill path
// =============================================================================

module bat_axi_rd
  import bat_pkg::*;
#(
    parameter int OUTSTANDING = 512
) (
    input logic clk,
    input logic rst_n,

    // AXI4 read address
    output logic                  axi_arvalid,
    input  logic                  axi_arready,
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [ AXI_LEN_W-1:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic [           3:0] axi_arcache,
    output logic [           2:0] axi_arprot,
    output logic                  axi_arlock,
    output logic [           3:0] axi_arqos,

    // AXI4 read data
    input  logic                  axi_rvalid,
    output logic                  axi_rready,
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,

    // Register bank
    // Only the buffer format and the border colors are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input bat_eye_buf_t   [NUM_EYES-1:0] regs_axi_eye_buf,
    input bat_frame_cfg_t                regs_axi_frame_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Texel misses
    input  logic      [NUM_EYES-1:0] tag_axi_miss_valid,
    output logic      [NUM_EYES-1:0] tag_axi_miss_ready,
    input  bat_miss_t [NUM_EYES-1:0] tag_axi_miss,

    // Mesh row reads
    input  logic          [NUM_EYES-1:0] mesh_axi_req_valid,
    output logic          [NUM_EYES-1:0] mesh_axi_req_ready,
    input  bat_mesh_req_t [NUM_EYES-1:0] mesh_axi_req,

    // Fill writes and completions
    output logic           [NUM_EYES-1:0] axi_texstore_fill_valid,
    output bat_fill_t      [NUM_EYES-1:0] axi_texstore_fill,
    output logic           [NUM_EYES-1:0] axi_tag_fill_done_valid,
    output bat_fill_done_t [NUM_EYES-1:0] axi_tag_fill_done,

    // Mesh beats
    output logic           [NUM_EYES-1:0] axi_mesh_beat_valid,
    output bat_mesh_beat_t [NUM_EYES-1:0] axi_mesh_beat,

    // Event pulses
    output logic [  NUM_EYES-1:0] axi_regs_texel_beat,
    output logic [  NUM_EYES-1:0] axi_regs_mesh_beat,
    output logic [  NUM_EYES-1:0] axi_regs_fill_error,
    output logic [  NUM_EYES-1:0] axi_regs_mesh_error,
    output logic                  axi_regs_fill_error_valid,
    output logic [AXI_ADDR_W-1:0] axi_regs_fill_error_addr
);

  localparam int INDEX_W = $clog2(OUTSTANDING);
  localparam int BEAT_CNT_W = 4;
  localparam logic [2:0] AR_SIZE_64B = 3'd6;
  localparam logic [1:0] AR_BURST_INCR = 2'b01;
  localparam logic [3:0] AR_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [2:0] AR_PROT_DATA = 3'b000;
  localparam logic [3:0] AR_QOS_NONE = 4'b0000;
  localparam int RESP_ERROR_BIT = 1;
  localparam logic [TILE_TEXELS-1:0] MASK_ALL = '1;
  localparam logic [TILE_TEXELS-1:0] MASK_FIRST_HALF = {
    {(TILE_TEXELS / 2) {1'b0}}, {(TILE_TEXELS / 2) {1'b1}}
  };
  localparam logic [TILE_TEXELS-1:0] MASK_SECOND_HALF = ~MASK_FIRST_HALF;

  typedef struct packed {
    logic                   eye;
    logic                   mesh;
    logic                   two_beats;
    bat_format_e            format;
    logic [SLOT_W-1:0]      slot;
    logic [MISS_W-1:0]      miss_seq;
    logic [1:0]             ring_slot;
    logic [MESH_BEAT_W-1:0] first_beat;
    logic [AXI_ADDR_W-1:0]  addr;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // ===========================================================================
  // Requester arbitration
  // ===========================================================================
  // Mesh rows go first, and within each kind the two eyes take turns.
  logic ar_push_ready;
  logic tracker_alloc_ready;
  // ARID keeps the low eight bits of the entry number
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INDEX_W-1:0] tracker_alloc_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic issue_ready;
  logic issue_fire;
  logic mesh_any;
  logic miss_any;
  logic mesh_turn_q;
  logic miss_turn_q;
  logic mesh_grant_eye;
  logic miss_grant_eye;
  logic grant_mesh;
  logic grant_eye;
  entry_t issue_entry;
  logic [AXI_LEN_W-1:0] issue_len;

  // Requesters see no ready until the cycle after reset release
  logic issue_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_enable_q <= 1'b0;
    end else begin
      issue_enable_q <= 1'b1;
    end
  end

  assign issue_ready = issue_enable_q && ar_push_ready && tracker_alloc_ready;

  assign mesh_any = |mesh_axi_req_valid;
  assign miss_any = |tag_axi_miss_valid;
  assign mesh_grant_eye = (&mesh_axi_req_valid) ? mesh_turn_q : mesh_axi_req_valid[1];
  assign miss_grant_eye = (&tag_axi_miss_valid) ? miss_turn_q : tag_axi_miss_valid[1];
  assign grant_mesh = mesh_any;
  assign grant_eye = mesh_any ? mesh_grant_eye : miss_grant_eye;
  assign issue_fire = issue_ready && (mesh_any || miss_any);

  for (genvar eye = 0; eye < NUM_EYES; eye++) begin : g_ready
    assign mesh_axi_req_ready[eye] = issue_ready && mesh_axi_req_valid[eye] &&
        (mesh_grant_eye == 1'(eye));
    assign tag_axi_miss_ready[eye] = issue_ready && !mesh_any && tag_axi_miss_valid[eye] &&
        (miss_grant_eye == 1'(eye));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mesh_turn_q <= 1'b0;
    end else if (issue_fire && grant_mesh) begin
      mesh_turn_q <= !grant_eye;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_turn_q <= 1'b0;
    end else if (issue_fire && !grant_mesh) begin
      miss_turn_q <= !grant_eye;
    end
  end

  // Tracker entry of the granted read, the format recorded from the buffer in use
  always_comb begin
    issue_entry            = '0;
    issue_entry.eye        = grant_eye;
    issue_entry.mesh       = grant_mesh;
    issue_entry.format     = regs_axi_eye_buf[grant_eye].format;
    issue_entry.slot       = tag_axi_miss[grant_eye].slot;
    issue_entry.miss_seq   = tag_axi_miss[grant_eye].miss_seq;
    issue_entry.ring_slot  = mesh_axi_req[grant_eye].ring_slot;
    issue_entry.first_beat = mesh_axi_req[grant_eye].first_beat;
    if (grant_mesh) begin
      issue_entry.addr = mesh_axi_req[grant_eye].addr;
      issue_len        = mesh_axi_req[grant_eye].len;
    end else begin
      issue_entry.addr      = tag_axi_miss[grant_eye].addr;
      issue_entry.two_beats = tag_axi_miss[grant_eye].two_beats;
      issue_len             = AXI_LEN_W'(tag_axi_miss[grant_eye].two_beats);
    end
  end

  // ===========================================================================
  // Read address channel
  // ===========================================================================
  // A two-entry queue keeps ARREADY out of the requesters' ready paths and
  // still issues one read per clock.
  localparam int AR_QUEUE_DEPTH = 2;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } ar_t;

  ar_t ar_push;
  ar_t ar_head;
  // The queue's fill level is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(AR_QUEUE_DEPTH + 1)-1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ar_push.id   = AXI_ID_W'(tracker_alloc_index);
  assign ar_push.addr = issue_entry.addr;
  assign ar_push.len  = issue_len;

  bat_fifo #(
      .WIDTH($bits(ar_t)),
      .DEPTH(AR_QUEUE_DEPTH)
  ) u_ar_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue_fire),
      .push_ready(ar_push_ready),
      .push_data (ar_push),
      .pop_valid (axi_arvalid),
      .pop_ready (axi_arready),
      .pop_data  (ar_head),
      .count     (ar_count)
  );

  assign axi_arid = ar_head.id;
  assign axi_araddr = ar_head.addr;
  assign axi_arlen = ar_head.len;

  assign axi_arsize = AR_SIZE_64B;
  assign axi_arburst = AR_BURST_INCR;
  assign axi_arcache = AR_CACHE_MODIFIABLE;
  assign axi_arprot = AR_PROT_DATA;
  assign axi_arlock = 1'b0;
  assign axi_arqos = AR_QOS_NONE;

  // ===========================================================================
  // Read data capture
  // ===========================================================================
  logic beat_valid_s1;
  logic [AXI_ID_W-1:0] beat_id_s1;
  logic beat_last_s1;
  logic [1:0] beat_resp_s1;
  logic [AXI_DATA_W-1:0] beat_data_s1;

  logic beat_fire;

  // RREADY comes from a flop so that the port is timed, and it rises in the
  // first cycle after reset release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rready <= 1'b0;
    end else begin
      axi_rready <= 1'b1;
    end
  end

  assign beat_fire = axi_rvalid && axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= beat_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      beat_id_s1   <= axi_rid;
      beat_last_s1 <= axi_rlast;
      beat_resp_s1 <= axi_rresp;
      beat_data_s1 <= axi_rdata;
    end
  end

  // ===========================================================================
  // Tracker
  // ===========================================================================
  logic beat_valid_s2;
  logic beat_last_s2;
  logic beat_error_s2;
  logic [ENTRY_W-1:0] beat_entry_bits_s2;
  logic [BEAT_CNT_W-1:0] beat_number_s2;
  logic beat_error_seen_s2;
  logic [AXI_DATA_W-1:0] beat_data_s2;

  bat_axi_tracker #(
      .OUTSTANDING(OUTSTANDING),
      .ENTRY_W    (ENTRY_W),
      .BEAT_CNT_W (BEAT_CNT_W)
  ) u_tracker (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_ready       (tracker_alloc_ready),
      .alloc_index       (tracker_alloc_index),
      .alloc_en          (issue_fire),
      .alloc_entry       (issue_entry),
      .beat_valid_s1     (beat_valid_s1),
      .beat_id_s1        (beat_id_s1),
      .beat_last_s1      (beat_last_s1),
      .beat_error_s1     (beat_resp_s1[RESP_ERROR_BIT]),
      .beat_valid_s2     (beat_valid_s2),
      .beat_last_s2      (beat_last_s2),
      .beat_error_s2     (beat_error_s2),
      .beat_entry_s2     (beat_entry_bits_s2),
      .beat_number_s2    (beat_number_s2),
      .beat_error_seen_s2(beat_error_seen_s2)
  );

  always_ff @(posedge clk) begin
    if (beat_valid_s1) begin
      beat_data_s2 <= beat_data_s1;
    end
  end

  // ===========================================================================
  // Texel beat
  // ===========================================================================
  entry_t beat_entry_s2;
  logic texel_beat_s2;
  logic mesh_beat_s2;
  logic fill_error_s2;
  bat_format_e unpack_format_s2;
  bat_lin_rgb_t [TILE_TEXELS-1:0] unpack_texel_s2;
  logic [PIXEL_W-1:0] border_code_s2;
  bat_lin_rgb_t border_s2;
  bat_fill_t fill_s2;
  bat_fill_done_t fill_done_s2;

  assign beat_entry_s2 = entry_t'(beat_entry_bits_s2);
  assign texel_beat_s2 = beat_valid_s2 && !beat_entry_s2.mesh;
  assign mesh_beat_s2  = beat_valid_s2 && beat_entry_s2.mesh;
  assign fill_error_s2 = beat_error_s2 || beat_error_seen_s2;

  // The burst length follows the miss, so a tile fetched as one beat is never
  // unpacked as half floats even if the buffer format changed since.
  always_comb begin
    if (beat_entry_s2.two_beats) begin
      unpack_format_s2 = FMT_RGBA16F;
    end else if (beat_entry_s2.format == FMT_RGBA16F) begin
      unpack_format_s2 = FMT_RGBA8_UNORM;
    end else begin
      unpack_format_s2 = beat_entry_s2.format;
    end
  end

  bat_unpack u_unpack (
      .format(unpack_format_s2),
      .data  (beat_data_s2),
      .texel (unpack_texel_s2)
  );

  // Border color in 16 bits, c * 64 + c / 16
  function automatic logic [LIN_W-1:0] expand_border(logic [COMP_W-1:0] component);
    return {component, component[COMP_W-1-:LIN_W-COMP_W]};
  endfunction

  assign border_code_s2  = regs_axi_frame_cfg.border_color[beat_entry_s2.eye];
  assign border_s2.red   = expand_border(border_code_s2[2*COMP_W+:COMP_W]);
  assign border_s2.green = expand_border(border_code_s2[COMP_W+:COMP_W]);
  assign border_s2.blue  = expand_border(border_code_s2[0+:COMP_W]);

  always_comb begin
    fill_s2.slot = beat_entry_s2.slot;
    if (fill_error_s2) begin
      fill_s2.texel_mask = MASK_ALL;
      fill_s2.texel      = {TILE_TEXELS{border_s2}};
    end else begin
      fill_s2.texel = unpack_texel_s2;
      if (!beat_entry_s2.two_beats) begin
        fill_s2.texel_mask = MASK_ALL;
      end else if (beat_number_s2[0]) begin
        fill_s2.texel_mask = MASK_SECOND_HALF;
      end else begin
        fill_s2.texel_mask = MASK_FIRST_HALF;
      end
    end
  end

  assign fill_done_s2.slot     = beat_entry_s2.slot;
  assign fill_done_s2.miss_seq = beat_entry_s2.miss_seq;
  assign fill_done_s2.error    = fill_error_s2;

  // ===========================================================================
  // Output registers
  // ===========================================================================
  logic [NUM_EYES-1:0] eye_sel_s2;
  bat_fill_t fill_s3;
  bat_fill_done_t fill_done_s3;
  bat_mesh_beat_t mesh_beat_s3;
  logic [AXI_ADDR_W-1:0] fill_error_addr_s3;

  assign eye_sel_s2 = NUM_EYES'(1) << beat_entry_s2.eye;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_texstore_fill_valid   <= '0;
      axi_tag_fill_done_valid   <= '0;
      axi_mesh_beat_valid       <= '0;
      axi_regs_texel_beat       <= '0;
      axi_regs_mesh_beat        <= '0;
      axi_regs_fill_error       <= '0;
      axi_regs_mesh_error       <= '0;
      axi_regs_fill_error_valid <= 1'b0;
    end else begin
      axi_texstore_fill_valid <= texel_beat_s2 ? eye_sel_s2 : '0;
      axi_tag_fill_done_valid <= (texel_beat_s2 && beat_last_s2) ? eye_sel_s2 : '0;
      axi_mesh_beat_valid <= mesh_beat_s2 ? eye_sel_s2 : '0;
      axi_regs_texel_beat <= texel_beat_s2 ? eye_sel_s2 : '0;
      axi_regs_mesh_beat <= mesh_beat_s2 ? eye_sel_s2 : '0;
      axi_regs_fill_error <= (texel_beat_s2 && beat_last_s2 && fill_error_s2) ? eye_sel_s2 : '0;
      axi_regs_mesh_error <= (mesh_beat_s2 && beat_error_s2) ? eye_sel_s2 : '0;
      axi_regs_fill_error_valid <= texel_beat_s2 && beat_last_s2 && fill_error_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (texel_beat_s2) begin
      fill_s3            <= fill_s2;
      fill_done_s3       <= fill_done_s2;
      fill_error_addr_s3 <= beat_entry_s2.addr;
    end
  end

  always_ff @(posedge clk) begin
    if (mesh_beat_s2) begin
      mesh_beat_s3.ring_slot <= beat_entry_s2.ring_slot;
      mesh_beat_s3.beat      <= beat_entry_s2.first_beat + MESH_BEAT_W'(beat_number_s2);
      mesh_beat_s3.error     <= beat_error_s2;
      mesh_beat_s3.data      <= beat_data_s2;
    end
  end

  assign axi_texstore_fill        = {NUM_EYES{fill_s3}};
  assign axi_tag_fill_done        = {NUM_EYES{fill_done_s3}};
  assign axi_mesh_beat            = {NUM_EYES{mesh_beat_s3}};
  assign axi_regs_fill_error_addr = fill_error_addr_s3;

endmodule
