// =============================================================================
// bat_tag_queue.sv: request queue with frontier gate
// =============================================================================

module bat_tag_queue
  import bat_pkg::*;
  import bat_tag_pkg::*;
#(
    parameter int REQ_DEPTH = 1024
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             push_valid,
    output logic                             push_ready,
    input  bat_request_t                     push_request,
    input  logic             [   MISS_W-1:0] frontier,
    output logic                             req_valid,
    input  logic                             req_ready,
    output bat_request_t                     request,
    output bat_tag_release_t [TAG_BANKS-1:0] release_lanes,
    output logic                             empty
);

  localparam int QUEUE_COUNT_W = $clog2(REQ_DEPTH + 1);

  logic head_valid;
  logic passed;
  logic pop;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [MISS_W-1:0] lead;

  bat_fifo #(
      .WIDTH($bits(bat_request_t)),
      .DEPTH(REQ_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_request),
      .pop_valid (head_valid),
      .pop_ready (pop),
      .pop_data  (request),
      .count     (queue_count)
  );

  // ===========================================================================
  // Frontier gate, serial number compare
  // ===========================================================================
  assign lead = frontier - request.miss_seq;
  assign passed = !lead[MISS_W-1];
  assign req_valid = head_valid && passed;
  assign pop = req_valid && req_ready;
  assign empty = (queue_count == '0);

  // ===========================================================================
  // Releases of the popped request, one cycle later
  // ===========================================================================
  logic [TAG_BANKS-1:0][NUM_CHANNELS-1:0] release_valid_q;
  logic [TAG_BANKS-1:0][NUM_CHANNELS-1:0][SLOT_W-1:0] release_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= '0;
    end else begin
      for (int bank = 0; bank < TAG_BANKS; bank++) begin
        for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
          release_valid_q[bank][chan] <= pop && request.release_lane[chan*TAG_BANKS+bank];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int bank = 0; bank < TAG_BANKS; bank++) begin
        for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
          release_slot_q[bank][chan] <= request.lane[chan*TAG_BANKS+bank].slot;
        end
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < TAG_BANKS; bank++) begin
      release_lanes[bank] = '0;
      release_lanes[bank].valid[NUM_CHANNELS-1:0] = release_valid_q[bank];
      release_lanes[bank].slot[NUM_CHANNELS-1:0] = release_slot_q[bank];
    end
  end

endmodule
