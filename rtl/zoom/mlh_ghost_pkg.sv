// =============================================================================
// mlh_ghost_pkg.sv : ghost stage records
// =============================================================================

package mlh_ghost_pkg;

  import mlh_pkg::*;

  // q x lambda of a source, exact
  localparam int SCALED_W = PHOTON_W + GHOST_RATIO_W;

  // one candidate after the estimate
  typedef struct packed {
    logic                 valid;
    logic [BIN_IDX_W-1:0] bin;
    logic [PHOTON_W-1:0]  lambda;
    logic                 retro;
    logic                 open;    // valid, not a retroreflector, cap clear
  } ghost_cand_t;

  // one source of a pixel
  typedef struct packed {
    logic                 valid;
    logic [BIN_IDX_W-1:0] bin;
    logic [SCALED_W-1:0]  scaled;
  } ghost_source_t;

  // result fields passed to placement unchanged
  typedef struct packed {
    logic [LPIX_W-1:0]      lpix;
    logic [BANK_W-1:0]      bank;
    logic                   parity;
    logic [CBIN_W-1:0]      ambient;
    logic [SHOTS_W-1:0]     denom;
    logic [PIX_TOTAL_W-1:0] reject;
    logic [PIX_TOTAL_W-1:0] oow;
    pix_flags_t             flags;
  } ghost_info_t;

  // one pixel held in a group slot
  typedef struct packed {
    ghost_info_t                         info;
    ghost_cand_t [NUM_CANDS-1:0]         cands;
    ghost_source_t [GHOST_SOURCES-1:0]   sources;
  } ghost_pixel_t;

endpackage
