// =============================================================================
// bat_walk_pkg.sv: band walker internal types
// =============================================================================

package bat_walk_pkg;

  // Each walker module uses part of the package
  /* verilator lint_off UNUSEDPARAM */

  import bat_pkg::*;

  localparam int CORNER_ROWS = 2;  // top and bottom corner of a column
  localparam int LANE_W = 35;  // forward-difference accumulators, exact modulo 2^35
  localparam int CELL_LOG2_MIN = 4;
  localparam int CELL_LOG2_W = 3;
  localparam int BAND_CNT_W = BAND_W + 2;  // band numbers past the frame end
  localparam int BAND_TAG_W = BAND_W + 1;  // frame epoch above the band number
  localparam int COLUMN_W = XPOS_W - 4 + 1;  // corner column index, 0 .. width / 16
  localparam int AXES = 2;  // u and v
  localparam int OUT_STAGES = 8;  // rounding, edge distance, fade multiply and clamp
  localparam int DIST_W = COORD_W + 1;  // signed distance to the buffer edge
  localparam int GAIN_W = 20;

  typedef logic signed [LANE_W-1:0] bat_walk_lane_t;
  typedef logic signed [COORD_W-1:0] bat_walk_coord_t;

  // One corner column of a band, filled from the corner transform results
  typedef struct packed {
    logic                                            first;
    logic                                            last;
    logic [BAND_TAG_W-1:0]                           band;
    bat_corner_t [CORNER_ROWS-1:0][NUM_CHANNELS-1:0] corner;
  } bat_walk_column_t;

  // Column bookkeeping, from issue to result assembly
  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [BAND_TAG_W-1:0] band;
  } bat_walk_column_tag_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
