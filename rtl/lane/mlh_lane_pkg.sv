// =============================================================================
// mlh_lane_pkg.sv : readout lane constants and helpers
// =============================================================================

package mlh_lane_pkg;

  import mlh_pkg::*;

  // reciprocal, q = ceil(2^37 / (x << l))
  localparam int RECIP_X_W = 16;
  localparam int RECIP_Q_W = 23;
  localparam int RECIP_L_W = 4;
  localparam int RECIP_LAT = 11;

  // dead-span history in bins
  localparam int DEAD_MAX = 128;

  // fine seed ratio, UQ11.16
  localparam int RATIO_FRAC_W = 16;
  localparam int RATIO_W = 27;

  // seeds, rejects and live count in 1/256 count
  localparam int SEED_FRAC_W = 8;
  localparam int SIGMA_W = 24;  // scaled seed, UQ16.8
  localparam int LIVE_X_W = 23;  // live count at the reciprocal, UQ15.8

  // filter slots cover bins i - 3 to i + 4
  localparam int SLOT_PRE = 3;
  localparam int NUM_SLOTS = 8;
  localparam int PAD_WORDS = 3;

  // ambient engine
  localparam int TOTAL_W = 37;  // sum of 512 corrected bins
  localparam int SQRT_IN_W = 56;
  localparam int SQRT_OUT_W = 28;
  localparam int THR_W = 41;
  localparam int W1_W = 11;
  localparam int W2_W = 20;


  // ---------------------------------------------------------------------------
  // Peak detector words
  // ---------------------------------------------------------------------------
  localparam int IDX_W = 11;  // signed bin index
  localparam int BOX_W = CBIN_W + 3;
  localparam int CNT_W = 4;
  localparam int TOTC_W = BIN_W + 6;

  typedef logic signed [IDX_W-1:0] index_t;

  // word context that travels with the filter words
  typedef struct packed {
    logic      start;        // first word of a block
    logic      stop;         // last padding word of a block
    index_t    index;        // word index in the block
    pass_ctx_t pass;
    logic      pixel_first;
    logic      slot;         // block record
  } word_meta_t;

  // block context, one record for each of the two blocks in flight
  typedef struct packed {
    logic [LPIX_W-1:0]  lpix;
    logic [WIN_W-1:0]   window;
    logic               pix_last;
    logic               no_denom;
    pix_ctx_t           ctx;
    logic [TOTAL_W-1:0] total;
    logic [TOTC_W-1:0]  tot_count;
    logic               clamp;
  } block_meta_t;

  // one filter output with its bin
  typedef struct packed {
    logic [CBIN_W-1:0] c;
    logic [FILT_W-1:0] y;
    logic [BOX_W-1:0]  box;
    logic [CNT_W-1:0]  count;
    logic [PROB_W-1:0] prob;
    logic              cap;
  } bin_t;

  // collector candidate
  typedef struct packed {
    logic                 valid;
    logic [BIN_IDX_W-1:0] bin;
    logic [FILT_W-1:0]    y;
    logic [BOX_W-1:0]     box;
    logic [CNT_W-1:0]     count;
    logic [PROB_W-1:0]    prob;
    logic                 cap;
  } peak_slot_t;

  // row settings of the peak detector, registered from the active set
  typedef struct packed {
    logic [NUM_SLOTS-1:0][TAP_W-1:0] slot_taps;
    logic [NUM_SLOTS-1:0]            slot_used;
    index_t                          coarse_bins;
    index_t                          fine_bins;
    logic [3:0]                      taps;
    logic [2:0]                      half_taps;
    logic [COARSE_BINS_W-1:0]        min_outside;
    logic [15:0]                     min_signal;
    logic [15:0]                     k_thresh;
    logic [2:0]                      fine_shift;
    logic [1:0]                      fine_width;
  } peak_cfg_t;

  // latency of mlh_mul_pipe
  function automatic int mul_latency(input int product_w, input int slice_w);
    return (product_w + slice_w - 1) / slice_w + 1;
  endfunction

  // template helpers
  function automatic logic [3:0] taps_used(input logic [3:0] num_taps);
    if (num_taps == 4'd0) return 4'd1;
    if (num_taps > 4'd8) return 4'd8;
    return num_taps;
  endfunction

  function automatic logic [2:0] centre_tap(input logic [3:0] num_taps);
    return 3'((taps_used(num_taps) - 4'd1) >> 1);
  endfunction

  function automatic logic [NUM_SLOTS-1:0][TAP_W-1:0] slot_taps(
      input logic [NUM_TAPS-1:0][TAP_W-1:0] taps, input logic [3:0] num_taps);
    logic [3:0] used;
    logic [2:0] centre;
    int         tap;
    used   = taps_used(num_taps);
    centre = centre_tap(num_taps);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      tap = slot - SLOT_PRE + int'(centre);
      slot_taps[slot] = (tap >= 0 && tap < int'(used)) ? taps[tap[2:0]] : '0;
    end
  endfunction

  function automatic logic [NUM_SLOTS-1:0] slot_used(input logic [3:0] num_taps);
    logic [3:0] used;
    logic [2:0] centre;
    int         tap;
    used   = taps_used(num_taps);
    centre = centre_tap(num_taps);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      tap = slot - SLOT_PRE + int'(centre);
      slot_used[slot] = (tap >= 0 && tap < int'(used));
    end
  endfunction

  function automatic index_t block_bins(input logic [COARSE_BINS_W-1:0] coarse_bins,
                                        input logic [FINE_BINS_W-1:0] fine_bins, input pass_e pass);
    if (pass == PASS_FINE) begin
      return (fine_bins > FINE_BINS_W'(FINE_BINS_MAX)) ? index_t'(FINE_BINS_MAX)
                                                       : index_t'(fine_bins);
    end
    return (coarse_bins > COARSE_BINS_W'(COARSE_BINS_MAX)) ? index_t'(COARSE_BINS_MAX)
                                                           : index_t'(coarse_bins);
  endfunction

  function automatic index_t pick_bins(input index_t coarse_bins, input index_t fine_bins,
                                       input pass_e pass);
    return (pass == PASS_FINE) ? fine_bins : coarse_bins;
  endfunction

endpackage
