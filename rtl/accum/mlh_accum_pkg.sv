// =============================================================================
// mlh_accum_pkg.sv : accumulator sizes shared by its modules
// =============================================================================

package mlh_accum_pkg;

  import mlh_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int OOW_W = PIX_TOTAL_W;  // out-of-window total per pixel and half
  localparam int WB_DEPTH = 8;  // write buffer words
  localparam int NUM_SUBS = 4;  // sub-banks in a half
  localparam int SUB_W = 2;  // sub-bank select, low word address bits
  localparam int ITEM_DEPTH = 4;  // readout item buffer, covers the loop
  localparam int SAT_CNT_W = 2;  // updates lost to saturation in a cycle


  // The two low bits of the word index are XORed with the two low bits of the
  // local pixel. They select the sub-bank, so the same bin of four neighbouring
  // local pixels lands in four different sub-banks and a flat return spreads
  // over the whole half. Bin mapping and readout both call it.
  function automatic logic [SUB_W-1:0] word_swap(input logic [mlh_pkg::LPIX_W-1:0] lpix);
    return lpix[SUB_W-1:0];
  endfunction

endpackage
