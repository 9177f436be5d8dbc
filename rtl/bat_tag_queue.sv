// =============================================================================
// bat_tag_queue.sv: request queue with frontier gate
// =============================================================================

module bat_tag_queue
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter  int REQ_DEPTH   = 1024,
    parameter  int PIX_PER_CLK = 2,
    parameter  int SLOTS       = 2048,
    localparam int PAIR_LANES  = pair_lanes(PIX_PER_CLK),
    localparam int LANE_PIXELS = lane_pixels(PIX_PER_CLK)
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    input  logic                                                                 samp_valid,
    output logic                                                                 samp_ready,
    input  bat_samp_t        [PAIR_LANES-1:0][LANE_PIXELS-1:0][NUM_CHANNELS-1:0] samp,
    input  logic                                                                 push_valid,
    output logic                                                                 push_ready,
    // Samples come in through samp, and only the local bits of a slot are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  bat_request_t     [PAIR_LANES-1:0]                                    push_request,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [    MISS_W-1:0]                                    frontier,
    input  logic             [ TAG_BANKS-1:0]                                    release_ready,
    output logic                                                                 req_valid,
    input  logic                                                                 req_ready,
    output bat_request_t     [PAIR_LANES-1:0]                                    request,
    output bat_tag_release_t [ TAG_BANKS-1:0]                                    release_lanes,
    output logic                                                                 empty
);

  localparam int QUEUE_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int REFS = NUM_CHANNELS * PAIR_LANES;
  localparam int LOCAL_W = $clog2(SLOTS);
  localparam int BANK_W = $clog2(TAG_BANKS);

  typedef bat_samp_t [LANE_PIXELS-1:0][NUM_CHANNELS-1:0] lane_samp_t;
  typedef lane_samp_t [PAIR_LANES-1:0] samp_entry_t;

  // ===========================================================================
  // Queue entry, one per group with the fields shared by its lanes once
  // ===========================================================================
  // A lane's slot always lies in the bank of its tile class, so only the
  // slot within the bank is stored
  typedef struct packed {
    logic               valid;
    logic [LOCAL_W-1:0] local_slot;
  } local_lane_t;

  typedef struct packed {
    logic [1:0]                  pix_valid;
    logic [XPAIR_W-1:0]          xpair;
    logic [NUM_LANES-1:0]        release_lane;
    local_lane_t [NUM_LANES-1:0] lane;
  } lane_entry_t;

  typedef struct packed {
    logic                         epoch;
    logic                         last_of_band;
    logic                         empty;
    logic [BAND_W-1:0]            band;
    logic [1:0]                   line;
    logic [MISS_W-1:0]            miss_seq;
    lane_entry_t [PAIR_LANES-1:0] lane;
  } entry_t;

  entry_t push_entry;
  entry_t head_entry;
  samp_entry_t samp_head;

  always_comb begin
    push_entry.epoch = push_request[0].epoch;
    push_entry.last_of_band = push_request[0].last_of_band;
    push_entry.empty = push_request[0].empty;
    push_entry.band = push_request[0].band;
    push_entry.line = push_request[0].line;
    push_entry.miss_seq = push_request[0].miss_seq;
    for (int pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin
      push_entry.lane[pair_lane].pix_valid = push_request[pair_lane].pix_valid;
      push_entry.lane[pair_lane].xpair = push_request[pair_lane].xpair;
      push_entry.lane[pair_lane].release_lane = push_request[pair_lane].release_lane;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        push_entry.lane[pair_lane].lane[lane].valid = push_request[pair_lane].lane[lane].valid;
        push_entry.lane[pair_lane].lane[lane].local_slot =
            push_request[pair_lane].lane[lane].slot[LOCAL_W-1:0];
      end
    end
  end

  always_comb begin
    for (int pair_lane = 0; pair_lane < PAIR_LANES; pair_lane++) begin
      request[pair_lane].epoch = head_entry.epoch;
      request[pair_lane].last_of_band = head_entry.last_of_band;
      request[pair_lane].empty = head_entry.empty;
      request[pair_lane].pix_valid = head_entry.lane[pair_lane].pix_valid;
      request[pair_lane].band = head_entry.band;
      request[pair_lane].line = head_entry.line;
      request[pair_lane].xpair = head_entry.lane[pair_lane].xpair;
      request[pair_lane].miss_seq = head_entry.miss_seq;
      request[pair_lane].release_lane = head_entry.lane[pair_lane].release_lane;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        request[pair_lane].lane[lane].valid = head_entry.lane[pair_lane].lane[lane].valid;
        request[pair_lane].lane[lane].slot = SLOT_W'({
          BANK_W'(lane % TAG_BANKS), head_entry.lane[pair_lane].lane[lane].local_slot
        });
      end
      request[pair_lane].samp = '0;
      request[pair_lane].samp[LANE_PIXELS-1:0] = samp_head[pair_lane];
    end
  end

  logic head_valid;
  logic samp_head_valid;
  logic passed;
  logic pop;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [QUEUE_COUNT_W-1:0] samp_count;
  logic [MISS_W-1:0] lead;

  // ===========================================================================
  // Sample queue
  // ===========================================================================
  // Samples are queued as the request leaves the mapper, ahead of its
  // lookups, so this queue is never shorter than the slot queue and holds at
  // most REQ_DEPTH requests past the mapper.
  bat_fifo #(
      .WIDTH($bits(samp_entry_t)),
      .DEPTH(REQ_DEPTH)
  ) u_samp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(samp_valid),
      .push_ready(samp_ready),
      .push_data (samp),
      .pop_valid (samp_head_valid),
      .pop_ready (pop),
      .pop_data  (samp_head),
      .count     (samp_count)
  );

  // ===========================================================================
  // Slot queue
  // ===========================================================================
  bat_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(REQ_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_entry),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (head_entry),
      .count     (queue_count)
  );

  // ===========================================================================
  // Frontier gate, serial number compare
  // ===========================================================================
  assign lead   = frontier - head_entry.miss_seq;
  assign passed = !lead[MISS_W-1];
  // A request waits while a bank that it releases into has no room
  logic [TAG_BANKS-1:0] head_release_bank;

  always_comb begin
    head_release_bank = '0;
    for (int bank = 0; bank < TAG_BANKS; bank++) begin
      for (int ref_index = 0; ref_index < REFS; ref_index++) begin
        if (head_entry.lane[ref_index/NUM_CHANNELS]
            .release_lane[(ref_index%NUM_CHANNELS)*TAG_BANKS+bank]) begin
          head_release_bank[bank] = 1'b1;
        end
      end
    end
  end

  assign req_valid = head_valid && samp_head_valid && passed
      && ((head_release_bank & ~release_ready) == '0);
  assign pop = req_valid && req_ready;
  assign empty = (queue_count == '0) && (samp_count == '0);

  // ===========================================================================
  // Releases of the popped group, one cycle later
  // ===========================================================================
  logic [TAG_BANKS-1:0][REFS-1:0] release_valid_q;
  logic [TAG_BANKS-1:0][REFS-1:0][LOCAL_W-1:0] release_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= '0;
    end else begin
      for (int bank = 0; bank < TAG_BANKS; bank++) begin
        for (int ref_index = 0; ref_index < REFS; ref_index++) begin
          release_valid_q[bank][ref_index] <= pop && head_entry.lane[ref_index/NUM_CHANNELS]
              .release_lane[(ref_index%NUM_CHANNELS)*TAG_BANKS+bank];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int bank = 0; bank < TAG_BANKS; bank++) begin
        for (int ref_index = 0; ref_index < REFS; ref_index++) begin
          release_slot_q[bank][ref_index] <= head_entry.lane[ref_index/NUM_CHANNELS]
              .lane[(ref_index%NUM_CHANNELS)*TAG_BANKS+bank].local_slot;
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < TAG_BANKS; bank++) begin
      release_lanes[bank] = '0;
      release_lanes[bank].valid[REFS-1:0] = release_valid_q[bank];
      for (int ref_index = 0; ref_index < REFS; ref_index++) begin
        release_lanes[bank].slot[ref_index] = SLOT_W'(release_slot_q[bank][ref_index]);
      end
    end
  end

endmodule
