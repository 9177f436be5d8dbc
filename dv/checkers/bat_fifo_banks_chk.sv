// =============================================================================
// bat_fifo_banks_chk.sv: FIFO bank conflict and staging checks
// =============================================================================

module bat_fifo_banks_chk #(
    parameter  int WIDTH      = 8,
    parameter  int BANK_DEPTH = 16,
    localparam int RING       = 2 * BANK_DEPTH,
    localparam int RING_W     = $clog2(RING)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              write_en,
    input logic [RING_W-1:0] write_ptr,
    input logic [ WIDTH-1:0] write_data,
    input logic              read_en,
    input logic [RING_W-1:0] read_ptr,
    input logic [ WIDTH-1:0] read_data,
    input logic              stage_load,
    input logic              stage_valid_q,
    input logic              stage_bank,
    input logic [RING_W-1:0] stage_ptr
);

  // ===========================================================================
  // Conflict rule
  // ===========================================================================
  // The staged word lands in the cycle after it was parked
  a_stage_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_valid_q && read_en |-> read_ptr[0] != stage_bank);

  a_stage_not_overtaken :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_valid_q && write_en |-> write_ptr[0] != stage_bank);

  a_stage_only_on_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_load |-> write_en && read_en && write_ptr[0] == read_ptr[0]);

  a_staged_entry_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_valid_q && read_en |-> read_ptr != stage_ptr);

  c_stage_load :
  cover property (@(posedge clk) disable iff (!rst_n) stage_load);

  c_stage_and_write :
  cover property (@(posedge clk) disable iff (!rst_n) stage_valid_q && write_en && read_en);

  // ===========================================================================
  // Read data against the last write of each entry
  // ===========================================================================
  logic [WIDTH-1:0] shadow_q   [RING];
  logic [ RING-1:0] written_q;
  logic [WIDTH-1:0] expected_q;
  logic             check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      check_q   <= 1'b0;
    end else begin
      check_q <= read_en && written_q[read_ptr];
      if (write_en) begin
        written_q[write_ptr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      expected_q <= shadow_q[read_ptr];
    end
    if (write_en) begin
      shadow_q[write_ptr] <= write_data;
    end
  end

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) check_q |-> read_data == expected_q);

endmodule

bind bat_fifo_banks bat_fifo_banks_chk #(
    .WIDTH     (WIDTH),
    .BANK_DEPTH(BANK_DEPTH)
) u_bat_fifo_banks_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_en     (write_en),
    .write_ptr    (write_ptr),
    .write_data   (write_data),
    .read_en      (read_en),
    .read_ptr     (read_ptr),
    .read_data    (read_data),
    .stage_load   (stage_load),
    .stage_valid_q(stage_valid_q),
    .stage_bank   (stage_slot_q.bank),
    .stage_ptr    ({stage_slot_q.addr, stage_slot_q.bank})
);
