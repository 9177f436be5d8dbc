// =============================================================================
// bat_mesh_chk.sv: mesh fetch handshake, burst and ring checks
// =============================================================================

module bat_mesh_chk
  import bat_pkg::*;
#(
    parameter int ROW_CNT_W     = 10,
    parameter int BEATS_W       = 8,
    parameter int OUTSTANDING_W = 10,
    parameter int RING_ENTRIES  = 46
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            mesh_axi_req_valid,
    input logic                                            axi_mesh_req_ready,
    input bat_mesh_req_t                                   mesh_axi_req,
    input logic                                            axi_mesh_beat_valid,
    input logic                                            fetching,
    input logic                                            frame_start,
    input logic                                            req_load,
    input logic          [     ROW_CNT_W-1:0]              fetch_row_q,
    input logic          [     ROW_CNT_W-1:0]              rows_total_q,
    input logic          [     ROW_CNT_W-1:0]              ready_rows_q,
    input logic          [    MESH_ROW_W-1:0]              walk_mesh_base_row,
    input logic          [       BEATS_W-1:0]              beats_per_row_q,
    input logic          [MESH_RING_ROWS-1:0][BEATS_W-1:0] slot_beats_q,
    input logic          [ OUTSTANDING_W-1:0]              outstanding_q,
    input logic          [               1:0]              beat_ring_slot,
    input logic                                            walk_mesh_rd_en,
    input logic          [    MESH_ROW_W-1:0]              walk_mesh_rd_row
);

  // ===========================================================================
  // Request channel
  // ===========================================================================
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_axi_req_valid && !axi_mesh_req_ready
    |=> mesh_axi_req_valid && $stable(
      mesh_axi_req
  ));

  a_req_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_axi_req_valid |-> mesh_axi_req.addr[5:0] == '0);

  a_req_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_axi_req_valid |-> mesh_axi_req.len < AXI_LEN_W'(16));

  a_req_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_axi_req_valid |-> {1'b0, mesh_axi_req.addr[11:6]} + 7'(mesh_axi_req.len) < 7'd64);

  a_req_ring_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_axi_req_valid
    |-> 32'(mesh_axi_req.first_beat) + 32'(mesh_axi_req.len) < 32'(RING_ENTRIES));

  a_load_only_fetching :
  assert property (@(posedge clk) disable iff (!rst_n) req_load |-> fetching);

  // A burst whose row the ring takes follows the taken one in the next cycle
  logic next_row_allowed;

  assign next_row_allowed = (fetch_row_q < rows_total_q)
      && (fetch_row_q < ROW_CNT_W'(walk_mesh_base_row) + ROW_CNT_W'(MESH_RING_ROWS))
      && (fetch_row_q < ready_rows_q + ROW_CNT_W'(MESH_RING_ROWS));

  a_req_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    mesh_axi_req_valid && axi_mesh_req_ready && fetching && !frame_start && next_row_allowed
    |=> mesh_axi_req_valid);

  // ===========================================================================
  // Data return
  // ===========================================================================
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) axi_mesh_beat_valid |-> outstanding_q != '0);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(outstanding_q) <= 32'(MESH_RING_ROWS * RING_ENTRIES));

  // ===========================================================================
  // Ring
  // ===========================================================================
  a_ready_behind_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) fetching |-> ready_rows_q <= fetch_row_q);

  a_ring_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_load |-> fetch_row_q < ROW_CNT_W'(walk_mesh_base_row) + ROW_CNT_W'(MESH_RING_ROWS));

  // A started row never counts more beats than a row holds
  a_slot_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetching && (ready_rows_q < fetch_row_q)
    |-> slot_beats_q[ready_rows_q[1:0]] <= beats_per_row_q);

  // ===========================================================================
  // Ring ports
  // ===========================================================================
  // A beat write takes the port of its slot, so a read of that slot in the
  // same cycle may only be of a row that has not fully arrived
  logic [1:0][ROW_CNT_W-1:0] read_row;
  logic [1:0]                read_meets_write;

  for (genvar row = 0; row < 2; row++) begin : g_read_row
    assign read_row[row] = ROW_CNT_W'(walk_mesh_rd_row) + ROW_CNT_W'(row);
    assign read_meets_write[row] = axi_mesh_beat_valid && walk_mesh_rd_en
        && (read_row[row][1:0] == beat_ring_slot);

    a_lost_read_not_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_meets_write[row] |-> read_row[row] >= ready_rows_q);
  end

  // Reads that lost their port, counted for the test
  longint unsigned lost_read_count = 0;

  always @(posedge clk) begin
    if (rst_n && (read_meets_write != '0)) begin
      lost_read_count <= lost_read_count + 1;
    end
  end

  final begin
    if ($test$plusargs("need_ring_conflict") && lost_read_count == 0) begin
      $error("bat_mesh_chk: no beat write met a ring read");
    end else if ($test$plusargs("need_ring_conflict")) begin
      $display("bat_mesh_chk: %0d beat writes met a ring read", lost_read_count);
    end
  end

endmodule

bind bat_mesh bat_mesh_chk #(
    .ROW_CNT_W    (ROW_CNT_W),
    .BEATS_W      (BEATS_W),
    .OUTSTANDING_W(OUTSTANDING_W),
    .RING_ENTRIES (RING_ENTRIES)
) u_bat_mesh_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .mesh_axi_req_valid (mesh_axi_req_valid),
    .axi_mesh_req_ready (axi_mesh_req_ready),
    .mesh_axi_req       (mesh_axi_req),
    .axi_mesh_beat_valid(axi_mesh_beat_valid),
    .fetching           (state_q == MESH_FETCH),
    .frame_start        (walk_mesh_frame_start),
    .req_load           (req_load),
    .fetch_row_q        (fetch_row_q),
    .rows_total_q       (rows_total_q),
    .ready_rows_q       (ready_rows_q),
    .walk_mesh_base_row (walk_mesh_base_row),
    .beats_per_row_q    (beats_per_row_q),
    .slot_beats_q       (slot_beats_q),
    .outstanding_q      (outstanding_q),
    .beat_ring_slot     (axi_mesh_beat.ring_slot),
    .walk_mesh_rd_en    (walk_mesh_rd_en),
    .walk_mesh_rd_row   (walk_mesh_rd_row)
);
