// =============================================================================
// bat_texstore_lane.sv: one texel-store lane in four one-port sub-banks
// =============================================================================

module bat_texstore_lane
  import bat_pkg::*;
#(
    parameter  int CACHE_LINES = 8192,
    parameter  int QUEUE_DEPTH = 8,
    parameter  int WIDTH       = LIN_W,
    localparam int ADDR_W      = $clog2(CACHE_LINES),
    localparam int SUB_BANKS   = 4,
    localparam int SUB_W       = $clog2(SUB_BANKS),
    localparam int SUB_ADDR_W  = ADDR_W - SUB_W,
    localparam int HEAD_W      = $clog2(QUEUE_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Read, data one cycle after the enable
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,

    // Queue head of the next clock, kept here in a copy of the head register
    input logic [HEAD_W-1:0] queue_head_next,

    // Queued writes of this lane, entries in queue order from the head
    input  logic [QUEUE_DEPTH-1:0]                 entry_pending,
    input  logic [QUEUE_DEPTH-1:0][ SUB_BANKS-1:0] entry_sub,
    input  logic [QUEUE_DEPTH-1:0][SUB_ADDR_W-1:0] entry_addr,
    input  logic [QUEUE_DEPTH-1:0][     WIDTH-1:0] entry_data,
    output logic [QUEUE_DEPTH-1:0]                 entry_written
);

  localparam int SUB_LINES = CACHE_LINES / SUB_BANKS;

  function automatic logic [QUEUE_DEPTH-1:0] lowest_one(logic [QUEUE_DEPTH-1:0] bits);
    return bits & (~bits + QUEUE_DEPTH'(1));
  endfunction

  logic [HEAD_W-1:0] queue_head_q;
  logic [QUEUE_DEPTH-1:0] entry_after_head;
  logic [SUB_W-1:0] rd_sub;
  logic [SUB_W-1:0] rd_sub_q;
  logic [SUB_BANKS-1:0] sub_write;
  logic [SUB_BANKS-1:0][QUEUE_DEPTH-1:0] sub_pick;
  logic [SUB_BANKS-1:0][WIDTH-1:0] sub_rd_data;

  assign rd_sub = rd_addr[ADDR_W-1-:SUB_W];

  // ===========================================================================
  // Lane copy of the queue head
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q <= '0;
    end else begin
      queue_head_q <= queue_head_next;
    end
  end

  assign entry_after_head = ~((QUEUE_DEPTH'(1) << queue_head_q) - QUEUE_DEPTH'(1));

  // ===========================================================================
  // Sub-banks
  // ===========================================================================
  for (genvar sub = 0; sub < SUB_BANKS; sub++) begin : g_sub
    logic [QUEUE_DEPTH-1:0] candidate;
    logic [QUEUE_DEPTH-1:0] candidate_late;
    logic                   read_hit;
    logic [ SUB_ADDR_W-1:0] write_addr;
    logic [      WIDTH-1:0] write_data;
    logic                   ram_en;
    logic [ SUB_ADDR_W-1:0] ram_addr;

    for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_candidate
      assign candidate[entry] = entry_pending[entry] && entry_sub[entry][sub];
    end

    // Oldest candidate, entries at or after the head come first
    assign candidate_late = candidate & entry_after_head;
    assign sub_pick[sub] = (candidate_late != '0) ? lowest_one(
        candidate_late
    ) : lowest_one(
        candidate
    );

    // Read first
    assign read_hit = rd_en && (rd_sub == SUB_W'(sub));
    assign sub_write[sub] = (candidate != '0) && !read_hit;

    always_comb begin
      write_addr = '0;
      write_data = '0;
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (sub_pick[sub][entry]) begin
          write_addr |= entry_addr[entry];
          write_data |= entry_data[entry];
        end
      end
    end

    assign ram_en   = read_hit || sub_write[sub];
    assign ram_addr = read_hit ? rd_addr[SUB_ADDR_W-1:0] : write_addr;

    bat_ram_1rw #(
        .DEPTH(SUB_LINES),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .en     (ram_en),
        .wr_en  (sub_write[sub]),
        .addr   (ram_addr),
        .wr_data(write_data),
        .rd_data(sub_rd_data[sub])
    );
  end

  always_comb begin
    entry_written = '0;
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      if (sub_write[sub]) begin
        entry_written |= sub_pick[sub];
      end
    end
  end

  // ===========================================================================
  // Read data of the sub-bank last read
  // ===========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_sub_q <= '0;
    end else if (rd_en) begin
      rd_sub_q <= rd_sub;
    end
  end

  assign rd_data = sub_rd_data[rd_sub_q];

endmodule
