// =============================================================================
// mlh_event_pkg.sv : event path codes and constants
// =============================================================================

package mlh_event_pkg;

  // ---------------------------------------------------------------------------
  // Error event codes
  // ---------------------------------------------------------------------------
  localparam logic [7:0] RX_ERR_PORT_DOWN = 8'd1;
  localparam logic [7:0] RX_ERR_RELOCK = 8'd2;
  localparam logic [7:0] SEQ_ERR_INVALID = 8'd1;
  localparam logic [7:0] SEQ_ERR_STRAY = 8'd2;

  // invalid shot reasons, info bits 5:4
  localparam logic [1:0] INVALID_TIMEOUT = 2'd0;
  localparam logic [1:0] INVALID_EARLY = 2'd1;
  localparam logic [1:0] INVALID_REF_LIMIT = 2'd2;

  // ---------------------------------------------------------------------------
  // Link
  // ---------------------------------------------------------------------------
  localparam int PRBS_LOSS_WORDS = 4;
  localparam int LINK_RUN_W = 8;

  // Cycles from the last retire of a pass before its in-flight count is
  // trusted. Covers the lookup, the two time correction stages and the two
  // stages of the in-flight adder.
  localparam int PASS_DRAIN = 6;

  // coincidence rejects of one half in one cycle, from the router
  localparam int INFLIGHT_REJECT_W = 12;

  typedef enum logic [1:0] {
    SEG_EXPECT_UPPER = 2'd0,
    SEG_EXPECT_LOWER = 2'd1,
    SEG_DROP_LOWER   = 2'd2
  } seg_state_e;

endpackage
