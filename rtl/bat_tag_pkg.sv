// =============================================================================
// bat_tag_pkg.sv: tag unit internal records
// =============================================================================

package bat_tag_pkg;

  import bat_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================
  // Only inside texels are looked up, and a buffer is at most 8,191 texels on a
  // side, so tile coordinates fit 11 bits.
  localparam int TILE_W = 11;
  localparam int COUNT_W = 6;
  localparam int COUNT_MAX = (1 << COUNT_W) - 1;
  // A bank's references of one request, index pair lane * 3 + channel
  localparam int LANE_REFS = NUM_CHANNELS * MAX_PAIR_LANES;
  localparam int JOB_LOOKUPS = LANE_REFS;
  localparam int CHAN_PAIRS = 3;  // channel pairs 01, 02, 12
  localparam int TEXELS = 4;  // footprint texels 00, 10, 01, 11
  // Band sequence kept per line as its last use, wraps after 32 bands
  localparam int STAMP_W = 5;

  // ===========================================================================
  // Records
  // ===========================================================================
  typedef struct packed {
    logic [TILE_W-1:0] ty;
    logic [TILE_W-1:0] tx;
  } bat_tile_t;

  // Request fields known before the lookups, one per pair lane
  typedef struct packed {
    logic               epoch;
    logic               frame_start;
    logic               last_of_band;
    logic               empty;
    logic [1:0]         pix_valid;
    logic [BAND_W-1:0]  band;
    logic [1:0]         line;
    logic [XPAIR_W-1:0] xpair;
  } bat_tag_flags_t;

  // One tile lookup and the references that it takes
  typedef struct packed {
    logic                 valid;
    bat_tile_t            tile;
    logic [LANE_REFS-1:0] ref_mask;
  } bat_tag_lookup_t;

  typedef struct packed {
    logic [STAMP_W-1:0]                stamp;
    bat_tag_lookup_t [JOB_LOOKUPS-1:0] lookup;
  } bat_tag_job_t;

  typedef struct packed {
    bat_tile_t         tile;
    logic [SLOT_W-1:0] slot;
    logic [MISS_W-1:0] miss_seq;
  } bat_tag_bank_miss_t;

  // Per-way word of the use RAM
  typedef struct packed {
    logic [COUNT_W-1:0] acquire;
    logic [STAMP_W-1:0] stamp;
  } bat_tag_use_t;

  // Release of one bank's lanes after a filter pop
  typedef struct packed {
    logic [LANE_REFS-1:0]             valid;
    logic [LANE_REFS-1:0][SLOT_W-1:0] slot;
  } bat_tag_release_t;

endpackage
