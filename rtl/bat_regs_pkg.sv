// =============================================================================
// bat_regs_pkg.sv: register bank widths and read-only state
// =============================================================================

package bat_regs_pkg;

  import bat_pkg::*;

  localparam int IRQ_W = 11;
  localparam int POSE_COUNT_W = 4;
  localparam int PENDING_COUNT_W = 3;
  localparam int RETIRE_COUNT_W = 4;
  localparam int COUNTER_GLOBAL_WORDS = 15;
  localparam int COUNTER_EYE_WORDS = 9;

  // State shown by the read-only global words
  typedef struct packed {
    logic                       enable;
    logic                       current_valid;
    logic [SUB_ID_W-1:0]        current_id;
    logic [PENDING_COUNT_W-1:0] pending_count;
    logic [POSE_COUNT_W-1:0]    pose_count;
    logic                       retire_valid;
    logic [SUB_ID_W-1:0]        retire_id;
    logic [RETIRE_COUNT_W-1:0]  retire_count;
    logic [NUM_EYES-1:0]        swap_pending;
    logic [NUM_EYES-1:0]        mesh_valid;
    logic [IRQ_W-1:0]           irq_status;
    logic [TIME_W-1:0]          time_base;
    logic [CYCLE_W-1:0]         line_period;
  } bat_regs_readback_t;

endpackage
