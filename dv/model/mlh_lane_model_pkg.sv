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
    int min_signal = 1;
    int num_taps = 3;
    int taps[LM_TAPS] = '{1, 2, 1, 0, 0, 0, 0, 0};
    int k_thresh = 1024;
    bit interp_parabola = 1'b0;
    int walk[LM_WALK];

    // coincidence filter of the row, and the row length that sets the end pixels
    bit coinc_en = 1'b0;
    int coinc_min = 1;
    int num_pixels = 128;

    // ghost rejection of the row
    bit ghost_en = 1'b0;
    int ghost_thresh = 1024;
    int ghost_ratio = 64;
    int ghost_span = 2;
    int ghost_tol = 1;

    function new();
      foreach (walk[i]) walk[i] = 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Coarse result of one pixel and its zoom table entry
  // ---------------------------------------------------------------------------
  class mlh_lane_coarse;
    bit           cand_valid     [          LM_CANDS];
    int           cand_bin       [          LM_CANDS];
    longint       cand_strength  [          LM_CANDS];
    int           cand_prob      [          LM_CANDS];
    bit           cand_cap       [          LM_CANDS];
    int           held;
    longint       ambient;
    longint       threshold;
    int           denom;
    bit     [7:0] flags;

    bit           win_valid      [        LM_WINDOWS];
    int           win_start      [        LM_WINDOWS];
    bit           win_retro      [        LM_WINDOWS];

    // ghost decision, all clear in a row without rejection
    int           cand_lambda    [          LM_CANDS];
    bit           cand_retro     [          LM_CANDS];
    bit           cand_source    [          LM_CANDS];
    bit           cand_ghost     [          LM_CANDS];
    int           ghosts;

    // candidates handed to window placement
    bit           use_valid      [        LM_WINDOWS];
    int           use_bin        [        LM_WINDOWS];
    bit           use_retro      [        LM_WINDOWS];

    int           raw            [    LM_COARSE_BINS];
    longint       prefix         [LM_COARSE_BINS + 1];
    bit           no_denom_event;

    // pixel and its coarse reject total, read again by the fine pass
    int           pixel;
    longint       reject;

    longint       cbin           [    LM_COARSE_BINS];
    longint       filt           [    LM_COARSE_BINS];
    int           prob           [    LM_COARSE_BINS];
    bit           cap            [    LM_COARSE_BINS];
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
    longint       tot_sum;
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

    // raw seeds and reject terms in 1/256 counts
    longint       seed        [LM_FINE_BINS];
    longint       reject_term [LM_FINE_BINS];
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
    bit           [51:0] slot           [LM_WINDOWS];
    int                  ambient;
    bit                  no_denom_event;
    bit           [ 7:0] flags;
    mlh_lane_echo        window         [LM_WINDOWS];

    // retroreflector bit of each echo slot and the pixel's ghost count
    bit                  retro          [LM_WINDOWS];
    int                  ghosts;
  endclass

  // ---------------------------------------------------------------------------
  // Integer helpers
  // ---------------------------------------------------------------------------
  localparam longint LM_CBIN_MAX = (64'd1 << 28) - 1;
  localparam longint LM_SIGMA_MAX = (64'd1 << 24) - 1;
  localparam longint LM_RANGE_MAX = (64'd1 << 19) - 1;
  localparam longint LM_MM_K = 613974;
  localparam longint LM_PROB_MAX = 65535;
  localparam int LM_COUNT_MAX = 4095;

  // live counts, seeds and rejects are in 1/256 counts
  localparam int LM_FRACTION = 8;
  localparam longint LM_ONE = 64'd1 << LM_FRACTION;
  localparam int LM_LIVE_W = 23;

  // reciprocal of a 16-bit x as q x 2^(l - 37), 0 taken as 1
  function automatic void lm_recip(input longint x, output longint q, output int l);
    longint xn;
    if (x <= 0) x = 1;
    l = 0;
    while (((x << l) & 64'h8000) == 0) l++;
    xn = x << l;
    q  = ((64'd1 << 37) + xn - 1) / xn;
  endfunction

  // reciprocal of a 23-bit live count as q x 2^(l - 44), the normalized count
  // truncated to its top 16 bits
  function automatic void lm_recip_live(input longint x, output longint q, output int l);
    int unused;
    if (x <= 0) x = 1;
    l = 0;
    while (((x << l) & (64'd1 << (LM_LIVE_W - 1))) == 0) l++;
    lm_recip((x << l) >> (LM_LIVE_W - 16), q, unused);
  endfunction

  function automatic longint lm_div(longint v, longint x, int s);
    longint q;
    int     l;
    longint value;
    lm_recip(x, q, l);
    value = (v * q) >>> (37 - l + s);
    return (value > LM_CBIN_MAX) ? LM_CBIN_MAX : value;
  endfunction

  function automatic longint lm_isqrt(longint x);
    longint unsigned rest;
    longint unsigned root;
    longint unsigned bit_value;
    rest      = x;
    root      = 0;
    bit_value = 64'd1 << 62;
    while (bit_value > rest) bit_value >>= 2;
    while (bit_value != 0) begin
      if (rest >= root + bit_value) begin
        rest -= root + bit_value;
        root = (root >> 1) + bit_value;
      end else begin
        root >>= 1;
      end
      bit_value >>= 2;
    end
    return longint'(root);
  endfunction

  function automatic longint lm_min(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint lm_max(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Filtered rows
  // ---------------------------------------------------------------------------
  // power of the neighbor live fraction, 0 in an unfiltered row
  function automatic int lm_power(mlh_lane_cfg cfg, int pixel);
    if (!cfg.coinc_en) return 0;
    if (cfg.coinc_min < 2 || pixel == 0 || pixel == cfg.num_pixels - 1) return 1;
    return 2;
  endfunction

  // reject density a coarse bin, UQ9.16
  function automatic longint lm_reject_density(mlh_lane_cfg cfg, longint reject);
    longint range_bins;
    longint q;
    int     l;
    if (!cfg.coinc_en) return 0;
    range_bins = lm_min(lm_max(cfg.coarse_bins, 128), 512);
    lm_recip(range_bins, q, l);
    return (reject * q) >>> (21 - l);
  endfunction

  // rejects in a dead span of the given steps, in 1/256 counts rounded to nearest
  function automatic longint lm_reject_term(mlh_lane_cfg cfg, longint density, longint steps);
    int cs;
    cs = 4 + cfg.coarse_width;
    return (density * steps + (64'd1 << (15 - LM_FRACTION + cs))) >>> (16 - LM_FRACTION + cs);
  endfunction

  // ---------------------------------------------------------------------------
  // Photon estimate
  // ---------------------------------------------------------------------------
  // Both tables are formed here from their definitions, so they check the
  // generated constant table of the design rather than copy it.
  function automatic int lm_table_e(int e);
    return int'($floor(256.0 * real'(e) * $ln(2.0) + 0.5));
  endfunction

  function automatic int lm_table_f(int j);
    return int'($floor(-256.0 * $ln((32768.0 + 256.0 * real'(j) + 128.0) / 65536.0) + 0.5));
  endfunction

  // -ln(1 - prob / 65,536), UQ4.8
  function automatic int lm_lambda(int prob);
    int x;
    int e;
    int m;
    if (prob <= 0) return 0;
    x = 65536 - prob;
    e = 0;
    while (((x << e) & 32'h8000) == 0) e++;
    m = x << e;
    return lm_table_e(e) + lm_table_f((m >> 8) & 127);
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  class mlh_lane_model;
    int     num_echoes;

    // template of the row being worked
    int     taps_n;
    int     centre;
    longint w1;
    longint w2;

    // detection probability and cap of every bin of the last block corrected
    int     prob_of [LM_COARSE_BINS];
    bit     cap_of  [LM_COARSE_BINS];

    function new(int echoes);
      num_echoes = echoes;
    endfunction

    // -------------------------------------------------------------------------
    // Template
    // -------------------------------------------------------------------------
    function void template(mlh_lane_cfg cfg);
      taps_n = cfg.num_taps;
      if (taps_n == 0) taps_n = 1;
      if (taps_n > LM_TAPS) taps_n = LM_TAPS;
      centre = (taps_n - 1) >> 1;
      w1 = 0;
      w2 = 0;
      for (int k = 0; k < taps_n; k++) begin
        w1 += cfg.taps[k];
        w2 += longint'(cfg.taps[k]) * cfg.taps[k];
      end
    endfunction

    // filter output of bin i, the bins padded by replication
    function longint filter_at(input mlh_lane_cfg cfg, input int bin_count, input int i,
                               const ref longint c[LM_COARSE_BINS]);
      longint y;
      int     j;
      y = 0;
      for (int k = 0; k < taps_n; k++) begin
        j = i - centre + k;
        if (j < 0) j = 0;
        if (j > bin_count - 1) j = bin_count - 1;
        y += longint'(cfg.taps[k]) * c[j];
      end
      return y;
    endfunction

    function longint threshold_of(mlh_lane_cfg cfg, longint a);
      longint r;
      r = lm_isqrt(a * w2 * 256);
      return a * w1 + ((longint'(cfg.k_thresh) * r) >>> 8);
    endfunction

    // -------------------------------------------------------------------------
    // Pile-up correction of one block
    // -------------------------------------------------------------------------
    // Returns the live clamp of the block. dead[i] is the unscaled dead-span
    // sum, and sigma[i] is in 1/256 counts.
    function bit correct(input int bin_count, input int denom, input int spads_log2,
                         input int dead_span, const ref longint sigma[LM_COARSE_BINS],
                         const ref int h[LM_COARSE_BINS], ref longint c[LM_COARSE_BINS],
                         ref longint dead[LM_COARSE_BINS], input int power = 0);
      longint s;
      longint e;
      longint live;
      longint q;
      longint ratio;
      int     l;
      int     span;
      bit     clamp;
      bit     bin_clamp;
      longint prob;
      clamp = 1'b0;
      span  = (dead_span > 128) ? 128 : dead_span;
      s     = longint'(denom) << ((spads_log2 > 4) ? 4 : spads_log2);
      e     = 0;
      for (int i = 0; i < LM_COARSE_BINS; i++) begin
        c[i]       = 0;
        dead[i]    = 0;
        prob_of[i] = 0;
        cap_of[i]  = 1'b0;
      end
      for (int i = 0; i < bin_count; i++) begin
        if (span > 0 && i - span - 1 >= 0) e -= h[i-span-1];
        if (i > 0) e += h[i-1];
        dead[i] = e;
        if (denom == 0) continue;
        live = ((s - e) << LM_FRACTION) - sigma[i];
        bin_clamp = live < LM_ONE;
        if (bin_clamp) begin
          live  = LM_ONE;
          clamp = 1'b1;
        end
        lm_recip_live(live, q, l);
        c[i] = lm_min((longint'(h[i]) * s * q) >>> (28 - l), LM_CBIN_MAX);

        // detection probability, without the neighbor fraction
        prob       = lm_min((longint'(h[i]) * q) >>> (20 - l), LM_PROB_MAX);
        prob_of[i] = int'(prob);
        cap_of[i]  = h[i] >= LM_COUNT_MAX || bin_clamp || prob == LM_PROB_MAX;

        // neighbor live fraction, taken equal to the pixel's own
        ratio = lm_min((s * q) >>> (20 - l), LM_SIGMA_MAX);
        for (int k = 0; k < power; k++) c[i] = lm_min((c[i] * ratio) >>> 16, LM_CBIN_MAX);
      end
      return clamp;
    endfunction

    // -------------------------------------------------------------------------
    // Coarse pass
    // -------------------------------------------------------------------------
    function mlh_lane_coarse coarse(mlh_lane_cfg cfg, int hist[LM_COARSE_BINS], int denom,
                                    bit [7:0] ctx_flags, int pixel = 1, longint reject = 0);
      mlh_lane_coarse result = new();
      int             bin_count;
      int             h              [LM_COARSE_BINS];
      longint         dead           [LM_COARSE_BINS];
      longint         sigma          [LM_COARSE_BINS];
      int             list_bin       [  LM_CANDS + 1];
      longint         list_y         [  LM_CANDS + 1];
      int             count;
      int             last_bin;
      longint         last_y;
      bit             have_last;
      longint         total;
      longint         union_sum;
      int             union_count;
      int             outside;
      bit             fallback;
      bit             clamp;
      longint         density;
      longint         span;

      template(cfg);
      bin_count = (cfg.coarse_bins > LM_COARSE_BINS) ? LM_COARSE_BINS : cfg.coarse_bins;
      foreach (h[i]) h[i] = (i < bin_count) ? hist[i] : 0;
      result.pixel  = pixel;
      result.reject = cfg.coinc_en ? reject : 0;

      // rejects spread over the coarse range, in whole coarse bins of the span
      density = lm_reject_density(cfg, result.reject);
      span = lm_min(cfg.coarse_dead_span, 128);
      foreach (sigma[i])
      sigma[i] = lm_min(lm_reject_term(cfg, density, lm_min(i, span) << (4 + cfg.coarse_width)),
                        LM_SIGMA_MAX);
      clamp = correct(bin_count, denom, cfg.coarse_spads_log2, cfg.coarse_dead_span, sigma, h,
                      result.cbin, dead, lm_power(cfg, pixel));
      result.prob = prob_of;
      result.cap  = cap_of;

      // coarse record for the fine seeds
      result.prefix[0] = 0;
      foreach (h[i]) begin
        result.raw[i]      = h[i];
        result.prefix[i+1] = result.prefix[i] + h[i];
      end
      foreach (result.filt[i]) result.filt[i] = 0;
      for (int i = 0; i < bin_count; i++)
      result.filt[i] = filter_at(cfg, bin_count, i, result.cbin);

      // local maxima into the collector
      count     = 0;
      have_last = 1'b0;
      last_bin  = 0;
      last_y    = 0;
      for (int i = 0; i < bin_count; i++) begin
        longint y;
        int     at;
        y = result.filt[i];
        if (!((i == 0 || y > result.filt[i-1]) && (i == bin_count - 1 || y >= result.filt[i+1])))
          continue;
        if (have_last && i - last_bin < taps_n) begin
          if (y <= last_y) continue;
          // take the last kept candidate out, then insert the new one
          at = 0;
          while (list_bin[at] != last_bin) at++;
          for (int j = at; j < count - 1; j++) begin
            list_bin[j] = list_bin[j+1];
            list_y[j]   = list_y[j+1];
          end
          count--;
        end
        at = count;
        for (int j = 0; j < count; j++) begin
          if (list_y[j] < y) begin
            at = j;
            break;
          end
        end
        if (at >= LM_CANDS) continue;
        for (int j = count; j > at; j--) begin
          list_bin[j] = list_bin[j-1];
          list_y[j]   = list_y[j-1];
        end
        list_bin[at] = i;
        list_y[at]   = y;
        if (count < LM_CANDS) count++;
        have_last = 1'b1;
        last_bin  = i;
        last_y    = y;
      end
      result.held = count;

      // ambient outside the exclusion spans
      total       = 0;
      union_sum   = 0;
      union_count = 0;
      for (int i = 0; i < bin_count; i++) total += result.cbin[i];
      for (int j = 0; j < count; j++) begin
        for (int k = 0; k < taps_n; k++) begin
          int b;
          b = list_bin[j] - centre + k;
          if (b < 0 || b >= bin_count) continue;
          union_sum += result.cbin[b];
          union_count++;
        end
      end
      outside  = bin_count - union_count;
      fallback = outside < ((cfg.ambient_min_bins > 1) ? cfg.ambient_min_bins : 1);
      if (fallback) result.ambient = lm_div(total, bin_count, 0);
      else result.ambient = lm_div(lm_max(total - union_sum, 0), outside, 0);
      result.threshold = threshold_of(cfg, result.ambient);

      // kept candidates
      for (int j = 0; j < LM_CANDS; j++) begin
        result.cand_valid[j]    = 1'b0;
        result.cand_bin[j]      = 0;
        result.cand_strength[j] = 0;
        result.cand_prob[j]     = 0;
        result.cand_cap[j]      = 1'b0;
        result.cand_lambda[j]   = 0;
        result.cand_retro[j]    = 1'b0;
        result.cand_source[j]   = 1'b0;
        result.cand_ghost[j]    = 1'b0;
        if (denom == 0 || j >= count || list_y[j] < result.threshold) continue;
        result.cand_valid[j]    = 1'b1;
        result.cand_bin[j]      = list_bin[j];
        result.cand_strength[j] = list_y[j];
        result.cand_prob[j]     = result.prob[list_bin[j]];
        result.cand_cap[j]      = result.cap[list_bin[j]];
        result.cand_lambda[j]   = lm_lambda(result.cand_prob[j]);
      end
      result.ghosts = 0;
      result.denom = denom;
      result.flags = ctx_flags & LM_CTX_FLAGS;
      result.no_denom_event = denom == 0;
      if (denom == 0) begin
        result.ambient = 0;
        result.flags[LM_FLAG_NO_DENOM] = 1'b1;
      end else begin
        result.flags[LM_FLAG_LIVE_CLAMP] = clamp;
        result.flags[LM_FLAG_FALLBACK]   = fallback;
      end

      place(cfg, result);
      return result;
    endfunction

    // -------------------------------------------------------------------------
    // Zoom window placement
    // -------------------------------------------------------------------------
    function void place(mlh_lane_cfg cfg, mlh_lane_coarse result);
      longint cw;
      longint range;
      longint span;
      longint half;
      int     windows;
      int     n;
      longint centre_of[LM_WINDOWS];

      // candidates that are not ghosts, in list order
      foreach (result.use_valid[w]) begin
        result.use_valid[w] = 1'b0;
        result.use_bin[w]   = 0;
        result.use_retro[w] = 1'b0;
      end
      n = 0;
      for (int j = 0; j < LM_CANDS && n < LM_WINDOWS; j++) begin
        if (result.cand_ghost[j]) continue;
        result.use_valid[n] = result.cand_valid[j];
        result.use_bin[n]   = result.cand_bin[j];
        result.use_retro[n] = result.cand_retro[j];
        n++;
      end

      cw      = 16 << cfg.coarse_width;
      range   = longint'(cfg.coarse_bins) << (4 + cfg.coarse_width);
      span    = longint'(cfg.fine_bins) << cfg.fine_width;
      half    = span >> 1;
      windows = (cfg.num_windows < num_echoes) ? cfg.num_windows : num_echoes;
      for (int w = 0; w < LM_WINDOWS; w++) begin
        longint c;
        longint s;
        longint lo;
        longint hi;
        longint lo_centre;
        longint hi_centre;
        bit     have_lo;
        bit     have_hi;
        result.win_valid[w] = 1'b0;
        result.win_start[w] = 0;
        result.win_retro[w] = 1'b0;
        centre_of[w]        = 0;
        if (w >= windows || !result.use_valid[w] || result.denom == 0) continue;
        c       = result.use_bin[w] * cw + cw / 2;
        s       = lm_min(lm_max(c - half, 0), range - span);
        lo      = 0;
        hi      = range;
        have_lo = 1'b0;
        have_hi = 1'b0;
        for (int j = 0; j < w; j++) begin
          if (!result.win_valid[j]) continue;
          if (centre_of[j] < c) begin
            if (!have_lo || centre_of[j] > lo_centre) begin
              have_lo   = 1'b1;
              lo_centre = centre_of[j];
              lo        = result.win_start[j] + span;
            end
          end else begin
            if (!have_hi || centre_of[j] < hi_centre) begin
              have_hi   = 1'b1;
              hi_centre = centre_of[j];
              hi        = result.win_start[j];
            end
          end
        end
        if (!(lo <= c && c < hi && hi - span >= lo)) continue;
        result.win_valid[w] = 1'b1;
        result.win_start[w] = int'(lm_min(lm_max(s, lo), hi - span));
        result.win_retro[w] = result.use_retro[w];
        centre_of[w]        = c;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Ghost decision of a row, then placement again from what is left
    // -------------------------------------------------------------------------
    function void ghost_row(mlh_lane_cfg cfg, mlh_lane_coarse pix[]);
      int     sources;
      longint scaled;
      foreach (pix[p]) begin
        pix[p].ghosts = 0;
        for (int j = 0; j < LM_CANDS; j++) begin
          pix[p].cand_retro[j]  = 1'b0;
          pix[p].cand_source[j] = 1'b0;
          pix[p].cand_ghost[j]  = 1'b0;
        end
      end
      if (cfg.ghost_en) begin

        // retroreflectors and the first two of each pixel as sources
        foreach (pix[p]) begin
          sources = 0;
          for (int j = 0; j < LM_CANDS; j++) begin
            if (!pix[p].cand_valid[j]) continue;
            pix[p].cand_retro[j] = pix[p].cand_lambda[j] >= cfg.ghost_thresh
                || (j == 0 && pix[p].cand_cap[j]);
            if (pix[p].cand_retro[j] && sources < 2) begin
              pix[p].cand_source[j] = 1'b1;
              sources++;
            end
          end
        end

        // ghosts against the sources of the pixels 1 to D away
        foreach (pix[p]) begin
          for (int j = 0; j < LM_CANDS; j++) begin
            if (!pix[p].cand_valid[j] || pix[p].cand_retro[j] || pix[p].cand_cap[j]) continue;
            scaled = 256 * longint'(pix[p].cand_lambda[j]);
            for (int d = -cfg.ghost_span; d <= cfg.ghost_span; d++) begin
              int other;
              other = p + d;
              if (d == 0 || other < 0 || other >= pix.size()) continue;
              for (int k = 0; k < LM_CANDS; k++) begin
                if (!pix[other].cand_source[k]) continue;
                if (pix[p].cand_bin[j] - pix[other].cand_bin[k] > cfg.ghost_tol) continue;
                if (pix[other].cand_bin[k] - pix[p].cand_bin[j] > cfg.ghost_tol) continue;
                if (scaled > longint'(cfg.ghost_ratio) * pix[other].cand_lambda[k]) continue;
                pix[p].cand_ghost[j] = 1'b1;
              end
            end
            pix[p].ghosts += pix[p].cand_ghost[j];
          end
        end
      end
      foreach (pix[p]) place(cfg, pix[p]);
    endfunction

    // -------------------------------------------------------------------------
    // Fine pass
    // -------------------------------------------------------------------------
    function mlh_lane_record fine(mlh_lane_cfg cfg, mlh_lane_coarse zoom,
                                  int hist[LM_WINDOWS][LM_FINE_BINS], int tot_sum[LM_WINDOWS],
                                  int denom, bit [7:0] ctx_flags);
      mlh_lane_record record = new();
      int             windows;
      int             bin_count;
      longint         coarse_denom;
      longint         a_f;
      longint         thr;
      longint         rho;
      longint         q;
      int             l;
      bit             clamp;
      int             found;

      template(cfg);
      windows = (cfg.num_windows > LM_WINDOWS) ? LM_WINDOWS : cfg.num_windows;
      bin_count = (cfg.fine_bins > LM_FINE_BINS) ? LM_FINE_BINS : cfg.fine_bins;
      coarse_denom = (zoom.denom > 1) ? zoom.denom : 1;

      // ambient and threshold scaled to fine bin_count and shots
      if (denom == 0 || zoom.denom == 0) a_f = 0;
      else a_f = lm_div(zoom.ambient * denom, coarse_denom, 4 + cfg.coarse_width - cfg.fine_width);
      thr = threshold_of(cfg, a_f);

      // seed ratio, UQ11.16
      lm_recip(coarse_denom, q, l);
      rho = (longint'(denom) * q) >>> (21 - l);

      clamp = 1'b0;
      found = 0;
      record.echoes = 0;
      record.ghosts = zoom.ghosts;
      foreach (record.retro[n]) record.retro[n] = 1'b0;
      record.no_denom_event = denom == 0;
      record.flags = '0;
      record.ambient = int'(lm_min(zoom.ambient >>> 4, 65535));
      foreach (record.slot[n]) record.slot[n] = '0;
      for (int w = 0; w < LM_WINDOWS; w++) begin
        mlh_lane_echo echo;
        echo = new();
        record.window[w] = echo;
        if (w >= windows) continue;
        clamp |= window(cfg, zoom, w, hist[w], tot_sum[w], bin_count, denom, a_f, thr, rho, echo);
        echo.flags = zoom.flags | (ctx_flags & LM_CTX_FLAGS);
        echo.flags[LM_FLAG_NO_DENOM] = echo.flags[LM_FLAG_NO_DENOM] | (denom == 0);
        echo.flags[LM_FLAG_LIVE_CLAMP] = echo.flags[LM_FLAG_LIVE_CLAMP] | clamp;
        range_of(cfg, echo, zoom.win_start[w], denom);
        record.flags |= echo.flags;
        if (!echo.found) continue;
        if (found < num_echoes) begin
          record.slot[found]  = echo.slot();
          record.retro[found] = zoom.win_retro[w];
        end
        found++;
      end
      record.echoes = (found > num_echoes) ? num_echoes : found;
      record.flags[LM_FLAG_TRUNCATED] = found > num_echoes;
      return record;
    endfunction

    // Coarse count before step t in 1/256 counts, linear inside a coarse bin.
    // A coarse bin is at most 2^7 steps, so the share is exact.
    function longint coarse_before(mlh_lane_coarse zoom, longint t, int coarse_width);
      int     shift;
      longint k;
      longint r;
      shift = 4 + coarse_width;
      k     = t >>> shift;
      r     = t - (k << shift);
      if (k >= LM_COARSE_BINS) return zoom.prefix[LM_COARSE_BINS] << LM_FRACTION;
      return (zoom.prefix[k] << LM_FRACTION) + ((longint'(zoom.raw[k]) * r) << (LM_FRACTION - shift));
    endfunction

    // measurement of one window, returns its live clamp
    function bit window(mlh_lane_cfg cfg, mlh_lane_coarse zoom, int w, int hist[LM_FINE_BINS],
                        int tot_sum, int bin_count, int denom, longint a_f, longint thr,
                        longint rho, mlh_lane_echo echo);
      int     h     [  LM_COARSE_BINS];
      longint c     [  LM_COARSE_BINS];
      longint dead  [  LM_COARSE_BINS];
      longint sigma [  LM_COARSE_BINS];
      longint r_amb;
      longint y_at  [LM_FINE_BINS + 2];
      bit     clamp;
      int     p;
      int     reach;
      longint density;

      foreach (h[i]) h[i] = (i < bin_count) ? hist[i] : 0;
      density = lm_reject_density(cfg, zoom.reject);

      // coarse events before the window still in the dead span of each bin
      foreach (sigma[i]) sigma[i] = 0;
      foreach (echo.seed[i]) echo.seed[i] = 0;
      foreach (echo.reject_term[i]) echo.reject_term[i] = 0;
      for (int i = 0; i < bin_count; i++) begin
        longint start;
        longint t;
        longint u;
        if (!zoom.win_valid[w]) break;
        start = zoom.win_start[w];
        t = start + (longint'(i) << cfg.fine_width);
        u = 0;
        if (cfg.fine_dead_span != 0)
          u = lm_min(lm_max(t - (longint'(cfg.fine_dead_span) << cfg.fine_width), 0), start);
        echo.seed[i] = coarse_before(zoom, start, cfg.coarse_width) -
            coarse_before(zoom, u, cfg.coarse_width);

        // coarse rejects in the span join the seed before the scaling
        echo.reject_term[i] = lm_reject_term(
            cfg, density, lm_min(longint'(cfg.fine_dead_span) << cfg.fine_width, t));
        sigma[i] = lm_min(((echo.seed[i] + echo.reject_term[i]) * rho + 32768) >>> 16,
                          LM_SIGMA_MAX);
      end
      clamp = correct(bin_count, denom, cfg.fine_spads_log2, cfg.fine_dead_span, sigma, h, c, dead,
                      lm_power(cfg, zoom.pixel));
      foreach (echo.cbin[i]) echo.cbin[i] = (i < bin_count) ? c[i] : 0;

      // filter, with the padded bins -1 and N at either end
      for (int i = -1; i <= bin_count; i++) y_at[i+1] = filter_at(cfg, bin_count, i, c);
      foreach (echo.filt[i]) echo.filt[i] = (i < bin_count) ? y_at[i+1] : 0;
      p = 0;
      for (int i = 1; i < bin_count; i++) if (y_at[i+1] > y_at[p+1]) p = i;

      echo.ambient   = a_f;
      echo.threshold = thr;
      echo.peak_bin  = p;
      r_amb          = a_f * w1;
      echo.y_prev    = y_at[p] - r_amb;
      echo.y_peak    = y_at[p+1] - r_amb;
      echo.y_next    = y_at[p+2] - r_amb;

      // centroid sums over the centre span
      reach          = taps_n >> 1;
      echo.cen_num   = 0;
      echo.cen_den   = 0;
      for (int i = p - reach; i <= p + reach; i++) begin
        longint d;
        if (i < 0 || i >= bin_count) continue;
        d = lm_max(c[i] - a_f, 0);
        echo.cen_num += (i - p) * d;
        echo.cen_den += d;
      end

      echo.found = zoom.win_valid[w] && denom != 0 && y_at[p+1] >= thr &&
          echo.cen_den >= 256 * longint'(cfg.min_signal);

      echo.width = 0;
      if (c[p] > a_f) for (int i = 0; i < bin_count; i++) if (2 * c[i] >= c[p] + a_f) echo.width++;
      echo.at_edge   = (p == 0) || (p == bin_count - 1);
      echo.tot_count = 0;
      for (int i = 0; i < bin_count; i++) echo.tot_count += h[i];
      echo.noise   = lm_min(a_f * taps_n, LM_CBIN_MAX);
      echo.tot_sum = tot_sum;
      return clamp;
    endfunction

    // -------------------------------------------------------------------------
    // Range estimator
    // -------------------------------------------------------------------------
    function void range_of(mlh_lane_cfg cfg, mlh_lane_echo echo, int win_start, int denom);
      longint num;
      longint den;
      bit     negative;
      int     mean;
      longint walk;
      longint base;
      longint t;
      longint range;
      longint quotient;
      longint u;
      longint root;

      // sub-bin offset, parabola or centroid
      den = 2 * echo.y_peak - echo.y_prev - echo.y_next;
      if (cfg.interp_parabola && den > 0) begin
        num      = echo.y_next - echo.y_prev;
        negative = num < 0;
        num      = (negative ? -num : num) * 128;
      end else begin
        negative = echo.cen_num < 0;
        num      = (negative ? -echo.cen_num : echo.cen_num) * 256;
        den      = echo.cen_den;
      end
      echo.offset = (den > 0) ? int'(lm_min(num / den, 128)) : 0;
      if (negative) echo.offset = -echo.offset;

      // walk and time
      mean = 0;
      if (echo.tot_count > 0) mean = int'(lm_min(echo.tot_sum / echo.tot_count, 63));
      walk = cfg.walk[mean];
      base = longint'(echo.peak_bin) * 256 + 128 + echo.offset;
      t = longint'(win_start) * 256 + (base << cfg.fine_width) - walk * 16;
      echo.clamped = t < 0;
      if (t < 0) t = 0;
      echo.time_q8 = t;

      range = (t * LM_MM_K + (64'd1 << 23)) >>> 24;
      echo.saturated = range > LM_RANGE_MAX;
      echo.range_mm = int'(lm_min(range, LM_RANGE_MAX));

      quotient = (denom > 0) ? echo.cen_den / (4 * longint'(denom)) : 0;
      echo.saturated |= quotient > 65535;
      echo.intensity = int'(lm_min(quotient, 65535));

      echo.pulse_width = (echo.width > 63) ? 63 : echo.width;

      u = (echo.cen_den + echo.noise) >>> 8;
      root = lm_isqrt(u);
      echo.confidence = (root > 0) ? int'(lm_min(echo.cen_den / (16 * root), 255)) : 0;
    endfunction
  endclass

endpackage
