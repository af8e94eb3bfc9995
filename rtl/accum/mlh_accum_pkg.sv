// =============================================================================
// mlh_accum_pkg.sv : accumulator sizes shared by its modules
// =============================================================================

package mlh_accum_pkg;

  import mlh_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int OOW_W = 16;  // out-of-window total per pixel and half
  localparam int WB_DEPTH = 6;  // write buffer words
  localparam int ITEM_DEPTH = 4;  // readout item buffer, covers the loop
  localparam int SAT_CNT_W = 2;  // updates lost to saturation in a cycle

endpackage
