// =============================================================================
// mlh_lane_model_pkg.sv : integer model of the readout lanes
// =============================================================================

package mlh_lane_model_pkg;

  // ---------------------------------------------------------------------------
  // Sizes and record flag bits
  // ---------------------------------------------------------------------------
  localparam int LM_COARSE_BINS = 512;
  localparam int LM_FINE_BINS = 64;
  localparam int LM_WINDOWS = 4;
  localparam int LM_CANDS = 8;
  localparam int LM_TAPS = 8;
  localparam int LM_WALK = 64;

  localparam int LM_FLAG_NO_DENOM = 7;
  localparam int LM_FLAG_LIVE_CLAMP = 6;
  localparam int LM_FLAG_FALLBACK = 5;
  localparam int LM_FLAG_SATURATED = 4;
  localparam int LM_FLAG_DISCARDED = 3;
  localparam int LM_FLAG_OVERRUN = 2;
  localparam int LM_FLAG_LINK_ERR = 1;
  localparam int LM_FLAG_TRUNCATED = 0;

  // pixel context flags that pass through the lanes
  localparam bit [7:0] LM_CTX_FLAGS = 8'b0001_1110;

  // ---------------------------------------------------------------------------
  // Row set fields read by the lanes, zoom controller and range estimator
  // ---------------------------------------------------------------------------
  class mlh_lane_cfg;
    int coarse_bins = 256;
    int coarse_width = 1;
    int fine_bins = 32;
    int fine_width = 1;
    int num_windows = 4;
    int coarse_spads_log2 = 0;
    int fine_spads_log2 = 0;
    int coarse_dead_span = 0;
    int fine_dead_span = 0;
    int ambient_min_bins = 32;
    int min_signal = 0;
    int num_taps = 3;
    int taps[LM_TAPS] = '{1, 2, 1, 0, 0, 0, 0, 0};
    int k_thresh = 1024;
    bit interp_parabola = 1'b0;
    int walk[LM_WALK];

    function new();
      foreach (walk[i]) walk[i] = 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Coarse result of one pixel and its zoom table entry
  // ---------------------------------------------------------------------------
  class mlh_lane_coarse;
    bit           cand_valid   [      LM_CANDS];
    int           cand_bin     [      LM_CANDS];
    longint       cand_strength[      LM_CANDS];
    longint       cand_seed    [      LM_CANDS];
    int           held;
    longint       ambient;
    longint       threshold;
    int           denom;
    bit     [7:0] flags;

    bit           win_valid    [    LM_WINDOWS];
    int           win_start    [    LM_WINDOWS];
    longint       win_seed     [    LM_WINDOWS];

    longint       cbin         [LM_COARSE_BINS];
    longint       filt         [LM_COARSE_BINS];
  endclass

  // ---------------------------------------------------------------------------
  // Measurement and echo of one fine window
  // ---------------------------------------------------------------------------
  class mlh_lane_echo;
    bit           found;
    int           peak_bin;
    longint       y_prev;
    longint       y_peak;
    longint       y_next;
    longint       cen_num;
    longint       cen_den;
    int           width;
    bit           at_edge;
    longint       tot_count;
    longint       noise;
    longint       ambient;
    longint       threshold;
    bit     [7:0] flags;

    int           offset;
    longint       time_q8;
    int           range_mm;
    int           intensity;
    int           pulse_width;
    int           confidence;
    bit           clamped;
    bit           saturated;

    longint       cbin        [LM_FINE_BINS];
    longint       filt        [LM_FINE_BINS];

    // echo slot of the pixel record, zero when not found
    function bit [51:0] slot();
      if (!found) return '0;
      return {
        19'(range_mm), 16'(intensity), 6'(pulse_width), 8'(confidence), at_edge, clamped, saturated
      };
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Lane fields of one pixel record
  // ---------------------------------------------------------------------------
  class mlh_lane_record;
    int                  echoes;
    bit           [51:0] slot    [LM_WINDOWS];
    int                  ambient;
    bit           [ 7:0] flags;
    mlh_lane_echo        window  [LM_WINDOWS];
  endclass

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  class mlh_lane_model;
    int num_echoes;

    function new(int echoes);
      num_echoes = echoes;
    endfunction

    // coarse pass of one pixel: pile-up, filter, candidates, ambient, zoom
    function mlh_lane_coarse coarse(mlh_lane_cfg cfg, int hist[LM_COARSE_BINS], int denom,
                                    bit [7:0] ctx_flags);
      mlh_lane_coarse result = new();
      return result;
    endfunction

    // fine pass of one pixel: every window to its echo, then the record
    function mlh_lane_record fine(mlh_lane_cfg cfg, mlh_lane_coarse zoom,
                                  int hist[LM_WINDOWS][LM_FINE_BINS], int tot_sum[LM_WINDOWS],
                                  int denom, bit [7:0] ctx_flags);
      mlh_lane_record record = new();
      return record;
    endfunction
  endclass

endpackage
