// =============================================================================
// bat_fifo.sv: first-word fall-through FIFO
// =============================================================================

module bat_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  localparam int FLOP_MAX_DEPTH = 16;
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  if (DEPTH < 1 || WIDTH < 1) begin : g_bad_size
    $fatal(1, "bat_fifo: DEPTH and WIDTH must be positive");
  end

  logic push_fire;
  logic pop_fire;
  logic [COUNT_W-1:0] count_q;

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  assign push_ready = (count_q != COUNT_W'(DEPTH));
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push_fire != pop_fire) begin
      count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign count = count_q;

  if (DEPTH <= FLOP_MAX_DEPTH) begin : g_flops

    // =========================================================================
    // Flop storage
    // =========================================================================
    // One register per entry, so synthesis never turns the array into a memory
    logic [DEPTH-1:0][WIDTH-1:0] store_q;
    logic [PTR_W-1:0] wr_ptr_q;
    logic [PTR_W-1:0] rd_ptr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
      end else if (push_fire) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
      end else if (pop_fire) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
    end

    for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
      always_ff @(posedge clk) begin
        if (push_fire && wr_ptr_q == PTR_W'(entry)) begin
          store_q[entry] <= push_data;
        end
      end
    end

    assign pop_valid = (count_q != '0);
    assign pop_data  = store_q[rd_ptr_q];

  end else begin : g_ram

    // =========================================================================
    // Two one-port RAM banks with a two-entry prefetch buffer
    // =========================================================================
    // A push bypasses the RAM while the RAM holds nothing, and a read is issued
    // whenever the prefetch buffer and the read in flight leave room after this
    // cycle's pop. This keeps one push and one pop per cycle with pop_valid set
    // exactly when the FIFO is not empty.
    localparam int PREFETCH_DEPTH = 2;
    localparam int BANK_DEPTH = (DEPTH + 1) / 2;
    localparam int RING = 2 * BANK_DEPTH;
    localparam int RING_W = $clog2(RING);

    logic [RING_W-1:0] wr_ptr_q;
    logic [RING_W-1:0] rd_ptr_q;
    logic [COUNT_W-1:0] ram_count_q;
    logic ram_empty;
    logic ram_write;
    logic ram_read;
    logic [WIDTH-1:0] ram_rd_data;
    logic read_in_flight_q;

    logic [1:0] prefetch_count_q;
    logic [1:0] prefetch_kept;
    logic [1:0] prefetch_space;
    logic [1:0] prefetch_count_next;
    logic bypass;
    logic [WIDTH-1:0] prefetch_q[PREFETCH_DEPTH];
    logic [WIDTH-1:0] prefetch_next[PREFETCH_DEPTH];
    logic [PREFETCH_DEPTH-1:0] prefetch_load;

    // Routing
    assign ram_empty = (ram_count_q == '0);
    assign prefetch_kept = prefetch_count_q - {1'b0, pop_fire};
    assign prefetch_space = prefetch_kept + {1'b0, read_in_flight_q};
    assign bypass = push_fire && ram_empty && (prefetch_space < 2'(PREFETCH_DEPTH));
    assign ram_write = push_fire && !bypass;
    assign ram_read = !ram_empty && (prefetch_space < 2'(PREFETCH_DEPTH));

    // RAM pointers, the ring has an even size so banks alternate across the wrap
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
      end else if (ram_write) begin
        wr_ptr_q <= (wr_ptr_q == RING_W'(RING - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
      end else if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == RING_W'(RING - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
    end

    // The staged word counts as held by the RAM
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count_q <= '0;
      end else if (ram_write != ram_read) begin
        ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_in_flight_q <= 1'b0;
      end else begin
        read_in_flight_q <= ram_read;
      end
    end

    bat_fifo_banks #(
        .WIDTH     (WIDTH),
        .BANK_DEPTH(BANK_DEPTH)
    ) u_banks (
        .clk       (clk),
        .rst_n     (rst_n),
        .write_en  (ram_write),
        .write_ptr (wr_ptr_q),
        .write_data(push_data),
        .read_en   (ram_read),
        .read_ptr  (rd_ptr_q),
        .read_data (ram_rd_data)
    );

    // Prefetch buffer, the returning read lands ahead of a bypassed push
    always_comb begin
      prefetch_next[0] = prefetch_q[0];
      prefetch_next[1] = prefetch_q[1];
      prefetch_load    = '0;

      if (pop_fire) begin
        prefetch_next[0] = prefetch_q[1];
        prefetch_load[0] = (prefetch_kept != '0);
      end

      if (read_in_flight_q) begin
        prefetch_next[prefetch_kept[0]] = ram_rd_data;
        prefetch_load[prefetch_kept[0]] = 1'b1;
        if (bypass) begin
          prefetch_next[1] = push_data;
          prefetch_load[1] = 1'b1;
        end
      end else if (bypass) begin
        prefetch_next[prefetch_kept[0]] = push_data;
        prefetch_load[prefetch_kept[0]] = 1'b1;
      end
    end

    for (genvar slot = 0; slot < PREFETCH_DEPTH; slot++) begin : g_prefetch
      always_ff @(posedge clk) begin
        if (prefetch_load[slot]) begin
          prefetch_q[slot] <= prefetch_next[slot];
        end
      end
    end

    assign prefetch_count_next = prefetch_kept + {1'b0, read_in_flight_q} + {1'b0, bypass};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefetch_count_q <= '0;
      end else begin
        prefetch_count_q <= prefetch_count_next;
      end
    end

    assign pop_valid = (prefetch_count_q != '0);
    assign pop_data  = prefetch_q[0];

  end

endmodule
