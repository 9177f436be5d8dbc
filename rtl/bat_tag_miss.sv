// =============================================================================
// bat_tag_miss.sv: miss arbiter and tile address pipeline
// =============================================================================

module bat_tag_miss
  import bat_pkg::*;
  import bat_tag_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic               [ TAG_BANKS-1:0] bank_valid,
    output logic               [ TAG_BANKS-1:0] bank_ready,
    input  bat_tag_bank_miss_t [ TAG_BANKS-1:0] bank_miss,
    input  logic               [AXI_ADDR_W-1:0] buf_base,
    input  logic               [          23:0] buf_pitch,
    input  bat_format_e                         buf_format,
    output logic                                miss_valid,
    input  logic                                miss_ready,
    output bat_miss_t                           miss,
    output logic                                busy
);

  localparam int OUT_DEPTH = 8;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int PITCH_W = 24;
  localparam int ROW_W = TILE_W + PITCH_W;
  localparam int BANK_W = $clog2(TAG_BANKS);
  localparam int STAGES = MUL_LATENCY + 3;
  localparam int NARROW_TILE_LOG2 = 6;
  localparam int WIDE_TILE_LOG2 = 7;

  typedef struct packed {
    logic [TILE_W-1:0] tx;
    logic [SLOT_W-1:0] slot;
    logic [MISS_W-1:0] miss_seq;
  } carry_t;

  // ===========================================================================
  // Round-robin pick with output credit
  // ===========================================================================
  logic [BANK_W-1:0] last_q;
  logic [BANK_W-1:0] pick;
  logic pick_found;
  logic [STAGES-1:0] stage_valid_q;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [OUT_COUNT_W:0] committed;
  logic admit;

  always_comb begin
    pick_found = 1'b0;
    pick = '0;
    for (int step = TAG_BANKS; step >= 1; step--) begin
      logic [BANK_W-1:0] bank;
      bank = last_q + BANK_W'(step);
      if (bank_valid[bank]) begin
        pick_found = 1'b1;
        pick = bank;
      end
    end
  end

  always_comb begin
    committed = (OUT_COUNT_W + 1)'(out_count);
    for (int stage = 0; stage < STAGES; stage++) begin
      committed = committed + (OUT_COUNT_W + 1)'(stage_valid_q[stage]);
    end
  end

  assign admit = pick_found && (committed < (OUT_COUNT_W + 1)'(OUT_DEPTH));
  assign bank_ready = admit ? (TAG_BANKS'(1) << pick) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (admit) begin
      last_q <= pick;
    end
  end

  // ===========================================================================
  // Address pipeline
  // ===========================================================================
  carry_t [STAGES-1:0] carry_q;
  logic [TILE_W-1:0] row_s1;
  logic [ROW_W-1:0] row_offset;
  logic [AXI_ADDR_W-1:0] tile_offset_s5;
  logic [AXI_ADDR_W-1:0] address_s6;
  logic wide;
  logic row_mul_en;

  assign wide = (buf_format == FMT_RGBA16F);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], admit};
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      carry_q[0].tx <= bank_miss[pick].tile.tx;
      carry_q[0].slot <= bank_miss[pick].slot;
      carry_q[0].miss_seq <= bank_miss[pick].miss_seq;
      row_s1 <= bank_miss[pick].tile.ty;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (stage_valid_q[stage-1]) begin
        carry_q[stage] <= carry_q[stage-1];
      end
    end
  end

  // Row offset from stage 1 operands, ready in stage 4
  assign row_mul_en = |stage_valid_q[MUL_LATENCY-1:0];

  bat_mul #(
      .A_W     (TILE_W),
      .B_W     (PITCH_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0)
  ) u_row_mul (
      .clk    (clk),
      .en     (row_mul_en),
      .a      (row_s1),
      .b      (buf_pitch),
      .product(row_offset)
  );

  // Stage 4 adds the column, stage 5 the base
  always_ff @(posedge clk) begin
    if (stage_valid_q[MUL_LATENCY]) begin
      tile_offset_s5 <= AXI_ADDR_W'(row_offset) + (wide
          ? (AXI_ADDR_W'(carry_q[MUL_LATENCY].tx) << WIDE_TILE_LOG2)
          : (AXI_ADDR_W'(carry_q[MUL_LATENCY].tx) << NARROW_TILE_LOG2));
    end
    if (stage_valid_q[MUL_LATENCY+1]) begin
      address_s6 <= buf_base + tile_offset_s5;
    end
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================
  bat_miss_t out_push;

  assign out_push.addr = address_s6;
  assign out_push.two_beats = wide;
  assign out_push.slot = carry_q[STAGES-1].slot;
  assign out_push.miss_seq = carry_q[STAGES-1].miss_seq;

  // Credits keep the queue from overflowing, so its ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bat_fifo #(
      .WIDTH($bits(bat_miss_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stage_valid_q[STAGES-1]),
      .push_ready(out_push_ready),
      .push_data (out_push),
      .pop_valid (miss_valid),
      .pop_ready (miss_ready),
      .pop_data  (miss),
      .count     (out_count)
  );

  assign busy = (stage_valid_q != '0);

endmodule
