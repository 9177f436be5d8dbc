// =============================================================================
// bat_eye_chk.sv: frame of every band buffer write
// =============================================================================

module bat_eye_chk
  import bat_pkg::*;
#(
    parameter  int PIX_PER_CLK = 2,
    parameter  int REQ_DEPTH   = 1024,
    localparam int BUFFERS     = band_buffers(PIX_PER_CLK)
) (
    input logic clk,
    input logic rst_n,

    input logic seq_eye_frame_start,
    input logic walk_frame_begin,

    // Groups entering the pair queue
    input logic            interp_group_write,
    input logic            interp_group_last,
    input logic [BAND_W:0] interp_group_band,

    // Filter writes, lane 0
    input logic              filter_rob_write_valid,
    input logic              filter_rob_write_last,
    input logic              filter_rob_write_epoch,
    input logic [BAND_W-1:0] filter_rob_write_band,

    // Reorder buffer
    input logic               rob_ram_wr_en,
    input logic [BUFFERS-1:0] rob_buf_claim,
    input logic [BUFFERS-1:0] rob_buf_complete,
    input logic [BUFFERS-1:0] rob_buf_complete_q
);

  // ===========================================================================
  // Path capacity
  // ===========================================================================
  // Groups the path holds between the pair queue's tag write and the filter's
  // write: pair queue, mapper stages, held request, pending queue, request
  // queue and filter stages. Every band end is one group.
  localparam int PAIR_QUEUE_DEPTH = 16;
  localparam int MAP_STAGES = 3;
  localparam int HELD_REQUESTS = 1;
  localparam int PENDING_DEPTH = 16;
  localparam int FILTER_STAGES = 8;
  localparam int PATH_GROUPS = PAIR_QUEUE_DEPTH + MAP_STAGES + HELD_REQUESTS + PENDING_DEPTH
      + REQ_DEPTH + FILTER_STAGES;
  localparam int ENDS_W = $clog2(PATH_GROUPS + 1);
  localparam int ENDS_DEPTH = 1 << ENDS_W;
  localparam int COUNT_W = ENDS_W + 1;
  localparam int FRAME_W = 32;

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [BAND_W:0]    band;
  } band_end_t;

  // ===========================================================================
  // Frame count
  // ===========================================================================
  // A walker frame begin in the frame-start cycle takes the old count, as the
  // walker flushes again at once and creates no group under it.
  logic [FRAME_W-1:0] frame_q;
  logic [FRAME_W-1:0] walk_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else if (seq_eye_frame_start) begin
      frame_q <= frame_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_frame_q <= '0;
    end else if (walk_frame_begin) begin
      walk_frame_q <= frame_q;
    end
  end

  // ===========================================================================
  // Band ends in flight
  // ===========================================================================
  band_end_t               ends_q        [ENDS_DEPTH];
  logic      [ ENDS_W-1:0] write_ptr_q;
  logic      [ ENDS_W-1:0] read_ptr_q;
  logic      [COUNT_W-1:0] count_q;
  logic                    end_made;
  logic                    end_written;
  band_end_t               head;
  logic      [FRAME_W-1:0] written_frame;

  assign end_made = interp_group_write && interp_group_last;
  assign end_written = filter_rob_write_valid && filter_rob_write_last && (count_q != '0);
  assign head = ends_q[read_ptr_q];

  always_ff @(posedge clk) begin
    if (end_made) begin
      ends_q[write_ptr_q] <= '{frame: walk_frame_q, band: interp_group_band};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (end_made) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (end_written) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (end_made != end_written) begin
        count_q <= end_made ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Groups keep their order, so a write belongs to the oldest band end not
  // yet written. With none recorded, its band is still being interpolated,
  // and a stop ends such a band with a marker before the walker can begin
  // another frame.
  assign written_frame = (count_q != '0) ? head.frame : walk_frame_q;

  a_band_ends_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(PATH_GROUPS));

  a_band_end_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
    filter_rob_write_valid && filter_rob_write_last |-> count_q != '0);

  a_band_end_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_written |-> head.band == {filter_rob_write_epoch, filter_rob_write_band});

  // ===========================================================================
  // Band buffer writes
  // ===========================================================================
  a_write_current_frame :
  assert property (@(posedge clk) disable iff (!rst_n) rob_ram_wr_en |-> written_frame == frame_q);

  a_complete_current_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    rob_buf_complete != '0 |-> written_frame == frame_q);

  // A buffer turns complete one cycle after its last write, which may fall
  // after a frame start, so it is held to the frame of its claim
  logic [BUFFERS-1:0][FRAME_W-1:0] claim_frame_q;
  logic [BUFFERS-1:0][FRAME_W-1:0] complete_frame_q;

  for (genvar index = 0; index < BUFFERS; index++) begin : g_buffer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        claim_frame_q[index] <= '0;
      end else if (rob_buf_claim[index]) begin
        claim_frame_q[index] <= frame_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        complete_frame_q[index] <= '0;
      end else if (rob_buf_complete[index]) begin
        complete_frame_q[index] <= written_frame;
      end
    end

    a_complete_claim_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
      rob_buf_complete_q[index] |-> complete_frame_q[index] == claim_frame_q[index]);
  end

endmodule

bind bat_eye bat_eye_chk #(
    .PIX_PER_CLK(PIX_PER_CLK),
    .REQ_DEPTH  (REQ_DEPTH)
) u_bat_eye_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .seq_eye_frame_start   (seq_eye_frame_start),
    .walk_frame_begin      (u_walk.frame_begin),
    .interp_group_write    (u_walk.u_interp.issue || u_walk.u_interp.marker_issue),
    .interp_group_last     (u_walk.u_interp.issue_tag.last_of_band),
    .interp_group_band     (u_walk.u_interp.issue_tag.band),
    .filter_rob_write_valid(filter_rob_write_valid),
    .filter_rob_write_last (filter_rob_write[0].last_of_band),
    .filter_rob_write_epoch(filter_rob_write[0].epoch),
    .filter_rob_write_band (filter_rob_write[0].band),
    .rob_ram_wr_en         (u_rob.ram_wr_en),
    .rob_buf_claim         (u_rob.buf_claim),
    .rob_buf_complete      (u_rob.buf_complete),
    .rob_buf_complete_q    (u_rob.buf_complete_q)
);
