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


  // Pixels whose local index differs in bit 1 come from neighbouring ports,
  // so swapping word pairs on that bit sends a flat return of every pixel to
  // alternating sub-banks instead of one. Bin mapping and readout both call it.
  function automatic logic word_swap(input logic [mlh_pkg::LPIX_W-1:0] lpix);
    return lpix[1];
  endfunction

endpackage
