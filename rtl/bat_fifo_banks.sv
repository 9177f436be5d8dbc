// =============================================================================
// bat_fifo_banks.sv: even and odd one-port banks of a FIFO
// =============================================================================

module bat_fifo_banks #(
    parameter  int WIDTH      = 8,
    parameter  int BANK_DEPTH = 16,
    localparam int RING       = 2 * BANK_DEPTH,
    localparam int RING_W     = $clog2(RING)
) (
    input logic clk,
    input logic rst_n,

    // Write of the entry at write_ptr
    input logic              write_en,
    input logic [RING_W-1:0] write_ptr,
    input logic [ WIDTH-1:0] write_data,

    // Read of the entry at read_ptr, data one cycle later
    input  logic              read_en,
    input  logic [RING_W-1:0] read_ptr,
    output logic [ WIDTH-1:0] read_data
);

  localparam int BANKS = 2;
  localparam int BANK_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;

  typedef struct packed {
    logic               bank;
    logic [BANK_AW-1:0] addr;
  } bank_slot_t;

  // Entry n sits in bank n mod 2
  bank_slot_t write_slot;
  bank_slot_t read_slot;

  assign write_slot = {write_ptr[0], BANK_AW'(write_ptr >> 1)};
  assign read_slot  = {read_ptr[0], BANK_AW'(read_ptr >> 1)};

  // ===========================================================================
  // Write staging
  // ===========================================================================
  // A read always gets its bank, and a write to the bank being read waits one
  // cycle here. Reads and writes each step through consecutive entries, so in
  // the next cycle both use the other bank and the staged word always lands.
  logic                   stage_load;
  logic                   stage_valid_q;
  bank_slot_t             stage_slot_q;
  logic       [WIDTH-1:0] stage_data_q;

  assign stage_load = write_en && read_en && (write_slot.bank == read_slot.bank);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= stage_load;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load) begin
      stage_slot_q <= write_slot;
      stage_data_q <= write_data;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================
  logic                        read_bank_q;
  logic [BANKS-1:0][WIDTH-1:0] bank_rd_data;

  // Port order: the read, then the staged word, then the new write
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic               bank_read;
    logic               bank_stage_write;
    logic               bank_new_write;
    logic               bank_en;
    logic               bank_wr_en;
    logic [BANK_AW-1:0] bank_addr;
    logic [  WIDTH-1:0] bank_wr_data;

    assign bank_read = read_en && (read_slot.bank == 1'(bank));
    assign bank_stage_write = stage_valid_q && (stage_slot_q.bank == 1'(bank));
    assign bank_new_write = write_en && !stage_load && (write_slot.bank == 1'(bank));
    assign bank_en = bank_read || bank_stage_write || bank_new_write;
    assign bank_wr_en = !bank_read && (bank_stage_write || bank_new_write);
    assign bank_addr = bank_read ? read_slot.addr :
                       bank_stage_write ? stage_slot_q.addr : write_slot.addr;
    assign bank_wr_data = bank_stage_write ? stage_data_q : write_data;

    bat_ram_1rw #(
        .DEPTH    (BANK_DEPTH),
        .WIDTH    (WIDTH),
        .READ_HOLD(1'b0)
    ) u_ram (
        .clk    (clk),
        .en     (bank_en),
        .wr_en  (bank_wr_en),
        .addr   (bank_addr),
        .wr_data(bank_wr_data),
        .rd_data(bank_rd_data[bank])
    );
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (read_en) begin
      read_bank_q <= read_slot.bank;
    end
  end

  assign read_data = bank_rd_data[read_bank_q];

endmodule
