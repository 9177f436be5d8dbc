// =============================================================================
// bat_walk_corner.sv: corner direction interpolation from mesh vertices
// =============================================================================

module bat_walk_corner
  import bat_pkg::*;
  import bat_walk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Corner channel issue, vertices arrive one cycle later
    input logic                   issue_valid,
    input logic [            1:0] issue_channel,
    input logic [            1:0] issue_cell_x,
    input logic [            3:0] issue_cell_y,
    input logic [CELL_LOG2_W-1:0] issue_cell_log2,
    input logic                   issue_hsel,

    // Vertex ring data, [row][column]
    input logic [1:0][1:0][MESH_VERTEX_W-1:0] mesh_walk_rd_vertex,
    input logic [1:0][1:0]                    mesh_walk_rd_vertex_valid,

    // Corner request
    output logic            corner_valid,
    output bat_corner_req_t corner_req,
    output logic            busy
);

  localparam int HORIZ_W = DIR_W + 4;
  localparam int VERT_W = HORIZ_W + 5;
  localparam int STAGES = 6;

  typedef logic signed [DIR_W-1:0] dir_t;
  typedef logic signed [HORIZ_W-1:0] horiz_t;
  typedef logic signed [VERT_W-1:0] vert_t;

  logic [STAGES:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], issue_valid};
    end
  end

  assign busy = |valid_q;

  // ===========================================================================
  // Stage 1: issue fields
  // ===========================================================================
  logic [            1:0] channel_s1;
  logic [            1:0] cell_x_s1;
  logic [            3:0] cell_y_s1;
  logic [CELL_LOG2_W-1:0] cell_log2_s1;
  logic                   hsel_s1;

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      channel_s1   <= issue_channel;
      cell_x_s1    <= issue_cell_x;
      cell_y_s1    <= issue_cell_y;
      cell_log2_s1 <= issue_cell_log2;
      hsel_s1      <= issue_hsel;
    end
  end

  // ===========================================================================
  // Stage 2: component select and weights
  // ===========================================================================
  // Corner offsets are multiples of 16 in x and 4 in y, so every weight
  // carries a factor of 64 that is folded into the final scaling.
  dir_t [1:0][1:0][1:0] comp_s2;  // [row][column][x, y]
  logic [2:0] weight_x0_s2;
  logic [1:0] weight_x1_s2;
  logic [4:0] weight_y0_s2;
  logic [3:0] weight_y1_s2;
  logic dir_valid_s2;
  logic [CELL_LOG2_W-1:0] cell_log2_s2;
  logic [1:0] channel_s2;
  logic hsel_s2;

  logic [2:0] cells_x_s1;
  logic [4:0] cells_y_s1;
  logic dir_valid_s1;

  assign cells_x_s1 = 3'd1 << (cell_log2_s1 - CELL_LOG2_W'(CELL_LOG2_MIN));
  assign cells_y_s1 = 5'd4 << (cell_log2_s1 - CELL_LOG2_W'(CELL_LOG2_MIN));

  // A vertex with zero weight is not used, so its validity does not count
  assign dir_valid_s1 = mesh_walk_rd_vertex_valid[0][0]
                     && ((cell_x_s1 == '0) || mesh_walk_rd_vertex_valid[0][1])
                     && ((cell_y_s1 == '0) || mesh_walk_rd_vertex_valid[1][0])
                     && ((cell_x_s1 == '0) || (cell_y_s1 == '0) || mesh_walk_rd_vertex_valid[1][1]);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int row = 0; row < 2; row++) begin
        for (int col = 0; col < 2; col++) begin
          for (int axis = 0; axis < 2; axis++) begin
            comp_s2[row][col][axis] <=
                mesh_walk_rd_vertex[row][col][(2*channel_s1+axis)*DIR_W+:DIR_W];
          end
        end
      end
      weight_x0_s2 <= cells_x_s1 - 3'(cell_x_s1);
      weight_x1_s2 <= cell_x_s1;
      weight_y0_s2 <= cells_y_s1 - 5'(cell_y_s1);
      weight_y1_s2 <= cell_y_s1;
      dir_valid_s2 <= dir_valid_s1;
      cell_log2_s2 <= cell_log2_s1;
      channel_s2   <= channel_s1;
      hsel_s2      <= hsel_s1;
    end
  end

  // ===========================================================================
  // Stage 3: horizontal blend
  // ===========================================================================
  horiz_t [1:0][1:0] horiz_s3;  // [row][axis]
  logic [4:0] weight_y0_s3;
  logic [3:0] weight_y1_s3;
  logic dir_valid_s3;
  logic [CELL_LOG2_W-1:0] cell_log2_s3;
  logic [1:0] channel_s3;
  logic hsel_s3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int row = 0; row < 2; row++) begin
        for (int axis = 0; axis < 2; axis++) begin
          horiz_s3[row][axis] <= horiz_t'(comp_s2[row][0][axis]) * horiz_t'({1'b0, weight_x0_s2})
                               + horiz_t'(comp_s2[row][1][axis]) * horiz_t'({1'b0, weight_x1_s2});
        end
      end
      weight_y0_s3 <= weight_y0_s2;
      weight_y1_s3 <= weight_y1_s2;
      dir_valid_s3 <= dir_valid_s2;
      cell_log2_s3 <= cell_log2_s2;
      channel_s3   <= channel_s2;
      hsel_s3      <= hsel_s2;
    end
  end

  // ===========================================================================
  // Stage 4: vertical products
  // ===========================================================================
  vert_t [1:0][1:0] vert_part_s4;  // [row][axis]
  logic dir_valid_s4;
  logic [CELL_LOG2_W-1:0] cell_log2_s4;
  logic [1:0] channel_s4;
  logic hsel_s4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int axis = 0; axis < 2; axis++) begin
        vert_part_s4[0][axis] <= vert_t'(horiz_s3[0][axis]) * vert_t'({1'b0, weight_y0_s3});
        vert_part_s4[1][axis] <= vert_t'(horiz_s3[1][axis]) * vert_t'({1'b0, weight_y1_s3});
      end
      dir_valid_s4 <= dir_valid_s3;
      cell_log2_s4 <= cell_log2_s3;
      channel_s4   <= channel_s3;
      hsel_s4      <= hsel_s3;
    end
  end

  // ===========================================================================
  // Stage 5: vertical sum
  // ===========================================================================
  vert_t [1:0] sum_s5;
  logic dir_valid_s5;
  logic [CELL_LOG2_W-1:0] cell_log2_s5;
  logic [1:0] channel_s5;
  logic hsel_s5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int axis = 0; axis < 2; axis++) begin
        sum_s5[axis] <= vert_part_s4[0][axis] + vert_part_s4[1][axis];
      end
      dir_valid_s5 <= dir_valid_s4;
      cell_log2_s5 <= cell_log2_s4;
      channel_s5   <= channel_s4;
      hsel_s5      <= hsel_s4;
    end
  end

  // ===========================================================================
  // Stage 6: scale to four fraction bits
  // ===========================================================================
  // With the factor of 64 taken out, D = rs(S', 2) for 64-pixel cells, S' for
  // 32-pixel cells and 4 S' for 16-pixel cells.
  logic signed [IDIR_W-1:0] scaled[2];

  always_comb begin
    for (int axis = 0; axis < 2; axis++) begin
      case (cell_log2_s5)
        CELL_LOG2_W'(CELL_LOG2_MIN):     scaled[axis] = IDIR_W'(sum_s5[axis] <<< 2);
        CELL_LOG2_W'(CELL_LOG2_MIN + 1): scaled[axis] = IDIR_W'(sum_s5[axis]);
        default:                         scaled[axis] = IDIR_W'((sum_s5[axis] + vert_t'(2)) >>> 2);
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      corner_req.hsel      <= hsel_s5;
      corner_req.channel   <= channel_s5;
      corner_req.dir_valid <= dir_valid_s5;
      corner_req.dir_x     <= scaled[0];
      corner_req.dir_y     <= scaled[1];
    end
  end

  assign corner_valid = valid_q[STAGES];

endmodule
