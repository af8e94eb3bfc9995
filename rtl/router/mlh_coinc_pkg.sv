// =============================================================================
// mlh_coinc_pkg.sv : coincidence marker sizes and probe type
// =============================================================================

package mlh_coinc_pkg;

  import mlh_pkg::*;

  localparam int COINC_HOLD_MAX = 480;  // default largest hold of a build
  localparam int COINC_DEPTH = COINC_HOLD_MAX / 2;
  localparam int CCAL_W = CTIME_W + 1;  // calibrated time, signed
  localparam int BOUND_W = CCAL_W + 1;  // calibrated time plus or minus W
  localparam int REJECT_DEC_W = 8;  // rejects of one marker a cycle
  localparam int REJECT_SUM_W = 12;  // rejects of every marker a cycle

  // Entering event of a boundary pixel, as seen by the adjacent marker
  typedef struct packed {
    logic                      valid;
    logic [TAG_W-1:0]          tag;
    logic signed [BOUND_W-1:0] low;
    logic signed [BOUND_W-1:0] high;
  } coinc_probe_t;

endpackage
