// =============================================================================
// tb_pileup.sv : pile-up correction against an arithmetic model
// =============================================================================
// Modes (+test=NAME): dr12 sparse bins at 16 SPADs must come out as h
// exactly, dr4 fine pass with heavy discards, seed_leave coarse events that
// leave the dead span inside the window, random random pixels, reset random
// pixels with a reset in mid-traffic followed by new pixels from the first
// cycle after it, interleave readouts in the order of interleaved row pairs,
// filtered random pixels of filtered and unfiltered rows mixed, filtered_hand
// the worked examples of the filtered-row rule, lane_model random pixels
// checked also against the lane model, prob the detection probability and
// cap by hand and in random pixels of both kinds of row, seed_frac the
// scaled seed, live count and corrected bins of a window whose dead span
// starts inside a coarse bin, at one SPAD and 16 shots. +filter_even filters the rows of
// parity 0 in the other random modes. PILEUP_LAST_BANK puts the
// lane on bank 7, so that local pixel 15 is the last pixel of the row, and
// PILEUP_FIRST_BANK on bank 0, so that local pixel 0 is the first.

module tb_pileup;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;
  import mlh_lane_model_pkg::*;

  localparam int PPB = 16;
`ifdef PILEUP_LAST_BANK
  localparam int BANK = 7;
`elsif PILEUP_FIRST_BANK
  localparam int BANK = 0;
`else
  localparam int BANK = 5;
`endif

  logic                       clk = 1'b0;
  logic                       rst_n;
  row_cfg_t    [1:0]          row_cfg;
  zoom_pixel_t [1:0][PPB-1:0] zoom;
  logic                       in_valid;
  lane_item_t                 in_item;
  pix_ctx_t                   in_ctx;
  logic                       in_ready;
  logic                       out_valid;
  cbin_item_t                 out_item;
  pix_ctx_t                   out_ctx;
  logic                       out_ready;

  always #1 clk = ~clk;

  logic       err_valid;
  err_event_t err;

  mlh_pileup #(
      .PIX_PER_BANK(PPB),
      .BANK        (BANK)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_row_cfg  (row_cfg),
      .i_zoom     (zoom),
      .i_valid    (in_valid),
      .i_item     (in_item),
      .i_ctx      (in_ctx),
      .o_ready    (in_ready),
      .o_valid    (out_valid),
      .o_item     (out_item),
      .o_ctx      (out_ctx),
      .i_ready    (out_ready),
      .o_err_valid(err_valid),
      .o_err      (err)
  );

  // ---------------------------------------------------------------------------
  // Model, written from the pile-up section of the specification
  // ---------------------------------------------------------------------------
  function automatic void recip(input longint x, output longint q, output int l);
    longint xn;
    if (x == 0) x = 1;
    l  = 0;
    xn = x;
    while (xn < 32768) begin
      xn = xn << 1;
      l++;
    end
    q = ((64'd1 << 37) + xn - 1) / xn;
  endfunction

  // reciprocal of a live count in 1/256, normalized in 23 bits and truncated
  // to its top 16
  function automatic void recip_live(input longint x, output longint q, output int l);
    longint xn;
    l = 0;
    while ((x << l) < (64'd1 << 22)) l++;
    xn = (x << l) >> 7;
    q  = ((64'd1 << 37) + xn - 1) / xn;
  endfunction

  typedef struct {
    lane_item_t item;
    pix_ctx_t   ctx;
  } stim_t;

  stim_t stim_q[$];
  cbin_item_t exp_q[$];
  pix_ctx_t exp_ctx_q[$];
  longint exp_live_q[$];  // live count in 1/256 of the even and odd bin, for checks

  // coarse record of each parity and local pixel: raw bins of its last coarse block
  int record[2][PPB][512];
  bit record_known[2][PPB];
  int exp_err_q[$];  // pixel first items with D = 0, {fine, parity, lpix}

  int errors = 0;
  string test_name;
  int checked = 0;
  int clamps = 0;
  int mode_checks = 0;
  int parity_seeds = 0;  // fine bins whose seed the other parity's record would change
  int powers[3] = '{0, 0, 0};  // filtered blocks by power M
  int reject_pixels = 0;  // filtered blocks with a reject total
  bit [1:0] filtered_rows = '0;  // row parities that random_cfg filters
  int unfiltered_blocks = 0;

  // lane model of the verification plan, compared with the model above
  mlh_lane_model lane_model = new(4);
  mlh_lane_coarse lane_coarse[2][PPB];
  int lane_checks = 0;
  int lane_mismatches = 0;
  int forced_min;
  int order_holds = 0;  // cycles an unfiltered head waited behind a filtered item

  // bins by the case of their detection probability
  int prob_full = 0;  // h = 4,095
  int prob_clamped = 0;  // live count clamped
  int prob_saturated = 0;  // prob at 65,535
  int prob_between = 0;  // 0 < prob < 65,535 and not at the cap
  int prob_off = 0;  // bin_ok clear
  int prob_no_denom = 0;  // D = 0 with counts
  int prob_filtered = 0;  // filtered row, prob above 0

  function automatic void note_prob(input bit ok, input longint d, input longint h,
                                    input bit clamped, input longint p, input bit filtered);
    if (!ok) prob_off++;
    else if (d == 0) prob_no_denom += (h != 0);
    else begin
      prob_full += (h == BIN_MAX);
      prob_clamped += clamped;
      prob_saturated += (p == PROB_MAX);
      prob_between += (p > 0 && p < PROB_MAX && h != BIN_MAX && !clamped);
      prob_filtered += (filtered && p > 0);
    end
  endfunction

  // one block (pixel or window) of bins h, with its configuration
  task automatic add_block(input bit fine, input bit parity, input int lpix, input int window,
                           input int nbins, input int h[], input pix_ctx_t ctx,
                           input bit pixel_first, input bit pixel_last);
    row_cfg_t cfg = row_cfg[parity];
    int       span;
    int       g;
    longint   d;
    longint   s;
    longint   seed                    [];
    longint   dead                    [];
    longint   reject                  [];
    bit       filtered;
    int       power;
    int       words = (nbins + 1) / 2;
    dead = new[2 * words];
    seed = new[2 * words];
    span = fine ? int'(cfg.fine_dead_span) : int'(cfg.coarse_dead_span);
    if (span > 128) span = 128;
    g = fine ? int'(cfg.fine_spads_log2) : int'(cfg.coarse_spads_log2);
    if (g > 4) g = 4;
    d = ctx.denom;
    s = d << g;
    foreach (seed[i]) seed[i] = 0;

    // reject terms of a filtered row, a[i]
    reject = new[2 * words];
    foreach (reject[i]) reject[i] = 0;
    filtered = cfg.coinc_en;
    power = 0;
    if (filtered) begin
      longint qb;
      int     lb;
      longint dens;
      longint r_total = fine ? zoom[parity][lpix].coarse_reject : ctx.reject;
      int     b_bins = int'(cfg.coarse_bins);
      int     cs = 4 + int'(cfg.coarse_width);
      int     fw = int'(cfg.fine_width);
      int     x = int'(cfg.fine_dead_span) << fw;
      int     pixel = 8 * lpix + BANK;
      if (b_bins < 128) b_bins = 128;
      if (b_bins > 512) b_bins = 512;
      recip(b_bins, qb, lb);
      dens = (r_total * qb) >> (21 - lb);
      foreach (reject[i]) begin
        longint m;
        if (fine) begin
          int t = int'(zoom[parity][lpix].windows[window].start) + (i << fw);
          m = (t < x) ? t : x;
          if (!zoom[parity][lpix].windows[window].valid) m = 0;
        end else begin
          m = longint'((i < span) ? i : span) << cs;
        end
        reject[i] = (dens * m + (longint'(1) << (7 + cs))) >> (8 + cs);
      end
      power = (cfg.coinc_min >= 2 && pixel != 0 && pixel != 8 * PPB - 1) ? 2 : 1;
      powers[power]++;
      if (r_total != 0) reject_pixels++;
    end else begin
      unfiltered_blocks++;
    end
    if (!fine) foreach (seed[i]) seed[i] = (reject[i] > (1 << 24) - 1) ? (1 << 24) - 1 : reject[i];
    if (fine) begin
      longint qc;
      int     lc;
      longint rho;
      longint c = zoom[parity][lpix].coarse_denom;
      int     cs = 4 + int'(cfg.coarse_width);
      int     fw = int'(cfg.fine_width);
      int     s_start = int'(zoom[parity][lpix].windows[window].start);
      int     x = int'(cfg.fine_dead_span) << fw;
      recip(c == 0 ? 1 : c, qc, lc);
      rho = (d * qc) >> (21 - lc);
      if (!record_known[parity][lpix])
        $error("model: fine block of pixel %0d parity %0d without a coarse record", lpix, parity);
      for (int i = 0; i < 2 * words; i++) begin
        int     t = s_start + (i << fw);
        int     u;
        longint e;
        if (cfg.fine_dead_span == 0) u = 0;
        else u = (t - x < 0) ? 0 : (t - x > s_start) ? s_start : t - x;
        e = zoom[parity][lpix].windows[window].valid ?
            coarse_before(parity, lpix, s_start, cs) - coarse_before(parity, lpix, u, cs) : 0;
        if (record_known[!parity][lpix] && zoom[parity][lpix].windows[window].valid &&
            e != coarse_before(
                !parity, lpix, s_start, cs
            ) - coarse_before(
                !parity, lpix, u, cs
            ))
          parity_seeds++;
        seed[i] = ((e + reject[i]) * rho + 32768) >> 16;
        if (seed[i] > (1 << 24) - 1) seed[i] = (1 << 24) - 1;
      end
    end
    if (ctx.denom == 0 && pixel_first)
      exp_err_q.push_back((int'(fine) << 8) | (int'(parity) << 7) | lpix);
    for (int i = 0; i < 2 * words; i++) begin
      dead[i] = 0;
      for (int j = 0; j < i; j++) begin
        if (span == 0 || j >= i - span) dead[i] += (j < nbins) ? h[j] : 0;
      end
    end
    for (int word = 0; word < words; word++) begin
      stim_t      st;
      cbin_item_t ex;
      ex                 = '0;
      st.item            = '0;
      st.item.lpix       = LPIX_W'(lpix);
      st.item.window     = WIN_W'(window);
      st.item.word       = (BIN_IDX_W - 1)'(word);
      st.item.first      = (word == 0);
      st.item.last       = (word == words - 1);
      st.item.pix_last   = (word == words - 1) && pixel_last;
      st.item.ctx.half   = fine;
      st.item.ctx.pass   = fine ? PASS_FINE : PASS_COARSE;
      st.item.ctx.parity = parity;
      // only the pixel's first item carries a meaningful context
      st.ctx             = (word == 0 && pixel_first) ? ctx : pix_ctx_t'($urandom);
      ex.lpix            = st.item.lpix;
      ex.window          = st.item.window;
      ex.word            = st.item.word;
      ex.first           = st.item.first;
      ex.last            = st.item.last;
      ex.pix_last        = st.item.pix_last;
      ex.ctx             = st.item.ctx;
      ex.no_denom        = (d == 0);
      for (int b = 0; b < 2; b++) begin
        int     i = 2 * word + b;
        bit     ok = (i < nbins);
        longint hv = ok ? h[i] : 0;
        longint live;
        longint q;
        int     l;
        longint c;
        bit     clamped;
        // the count of an unused bin is junk on the bus and must be ignored
        st.item.counts[b] = ok ? BIN_W'(h[i]) : BIN_W'($urandom);
        st.item.bin_ok[b] = ok;
        ex.bin_ok[b]      = ok;
        ex.raw[b]         = BIN_W'(hv);
        live              = (s << 8) - (dead[i] << 8) - seed[i];
        clamped           = (live < 256);
        if (live < 256) begin
          live = 256;
          if (ok && d != 0) begin
            ex.live_clamp = 1'b1;
            clamps++;
          end
        end
        recip_live(live, q, l);
        c = (hv * s * q) >> (28 - l);
        if (c > (1 << 28) - 1) c = (1 << 28) - 1;
        if (!ok || d == 0) c = 0;
        if (filtered) begin
          longint ratio = (s * q) >> (20 - l);
          if (ratio > (1 << 24) - 1) ratio = (1 << 24) - 1;
          for (int k = 0; k < power; k++) begin
            c = (c * ratio) >> 16;
            if (c > (1 << 28) - 1) c = (1 << 28) - 1;
          end
        end
        ex.cbins[b] = CBIN_W'(c);
        exp_live_q.push_back(live);

        // detection probability from the same reciprocal, never the neighbor fraction
        begin
          longint p = (hv * q) >> (20 - l);
          bit     at_cap;
          if (p > PROB_MAX) p = PROB_MAX;
          at_cap = (hv == BIN_MAX) || clamped || (p == PROB_MAX);
          if (!ok || d == 0) begin
            p      = 0;
            at_cap = 1'b0;
          end
          ex.prob[b] = PROB_W'(p);
          ex.cap[b]  = at_cap;
          note_prob(ok, d, hv, clamped, p, filtered);
        end
      end
      stim_q.push_back(st);
      exp_q.push_back(ex);
      exp_ctx_q.push_back(ctx);
    end
    if (!fine) begin
      for (int k = 0; k < 512; k++) record[parity][lpix][k] = (k < nbins) ? h[k] : 0;
      record_known[parity][lpix] = 1'b1;
    end
    if (test_name == "lane_model") lane_model_block(fine, parity, lpix, window, nbins, h, ctx);
  endtask

  // The same block through the lane model, bin by bin against the items just
  // queued. The coarse block must have the row's coarse_bins, since the lane
  // model takes B from it.
  task automatic lane_model_block(input bit fine, input bit parity, input int lpix,
                                  input int window, input int nbins, input int h[],
                                  input pix_ctx_t ctx);
    row_cfg_t    cfg = row_cfg[parity];
    mlh_lane_cfg mcfg = new();
    longint      c                     [] = new[nbins];
    mcfg.coarse_bins       = int'(cfg.coarse_bins);
    mcfg.coarse_width      = int'(cfg.coarse_width);
    mcfg.fine_bins         = fine ? nbins : int'(cfg.fine_bins);
    mcfg.fine_width        = int'(cfg.fine_width);
    mcfg.num_windows       = 4;
    mcfg.coarse_spads_log2 = int'(cfg.coarse_spads_log2);
    mcfg.fine_spads_log2   = int'(cfg.fine_spads_log2);
    mcfg.coarse_dead_span  = int'(cfg.coarse_dead_span);
    mcfg.fine_dead_span    = int'(cfg.fine_dead_span);
    mcfg.coinc_en          = cfg.coinc_en;
    mcfg.coinc_min         = int'(cfg.coinc_min);
    mcfg.num_pixels        = 8 * PPB;
    if (!fine) begin
      int hist[LM_COARSE_BINS];
      foreach (hist[i]) hist[i] = (i < nbins) ? h[i] : 0;
      lane_coarse[parity][lpix] = lane_model.coarse(mcfg, hist, int'(ctx.denom), 8'd0,
                                                    8 * lpix + BANK, longint'(ctx.reject));
      foreach (c[i]) c[i] = lane_coarse[parity][lpix].cbin[i];
    end else begin
      mlh_lane_coarse zoom_model = lane_coarse[parity][lpix];
      mlh_lane_echo   echo = new();
      int             hist                                   [LM_FINE_BINS];
      longint         coarse_denom;
      longint         q;
      int             l;
      longint         rho;
      if (zoom_model == null) begin
        $error("lane model: fine block of pixel %0d parity %0d without a coarse block", lpix,
               parity);
        return;
      end
      zoom_model.denom  = int'(zoom[parity][lpix].coarse_denom);
      zoom_model.reject = cfg.coinc_en ? longint'(zoom[parity][lpix].coarse_reject) : 0;
      foreach (zoom_model.win_valid[w]) begin
        zoom_model.win_valid[w] = zoom[parity][lpix].windows[w].valid;
        zoom_model.win_start[w] = int'(zoom[parity][lpix].windows[w].start);
      end
      foreach (hist[i]) hist[i] = (i < nbins) ? h[i] : 0;
      coarse_denom = (zoom_model.denom > 1) ? zoom_model.denom : 1;
      lm_recip(coarse_denom, q, l);
      rho = (longint'(ctx.denom) * q) >>> (21 - l);
      void'(lane_model.window(
          mcfg, zoom_model, window, hist, 0, nbins, int'(ctx.denom), 0, 0, rho, echo
      ));
      foreach (c[i]) c[i] = echo.cbin[i];
    end
    for (int i = 0; i < nbins; i++) begin
      cbin_item_t ex = exp_q[exp_q.size()-((nbins+1)/2)+i/2];
      lane_checks++;
      if (ctx.denom != 0 && longint'(ex.cbins[i%2]) != c[i]) begin
        lane_mismatches++;
        if (lane_mismatches <= 10)
          $error(
              "lane model: %s pixel %0d window %0d bin %0d gives %0d, this model %0d",
              fine ? "fine" : "coarse",
              lpix,
              window,
              i,
              c[i],
              ex.cbins[i%2]
          );
      end
    end
  endtask

  // coarse events of the record before step t in 1/256, linear inside a
  // coarse bin
  function automatic longint coarse_before(input bit parity, input int lpix, input int t,
                                           input int cs);
    longint total = 0;
    int     k = t >> cs;
    int     r = t - (k << cs);
    for (int j = 0; j < k; j++) total += record[parity][lpix][j];
    total = total << 8;
    if (r > 0) total += (longint'(record[parity][lpix][k]) * r) << (8 - cs);
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Random configuration and histograms
  // ---------------------------------------------------------------------------
  function automatic void random_cfg(input bit parity);
    row_cfg[parity] = row_cfg_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    row_cfg[parity].coarse_spads_log2 = $urandom_range(0, 1) ? 3'd0 : 3'd4;
    row_cfg[parity].fine_spads_log2 = $urandom_range(0, 1) ? 3'd0 : 3'd4;
    if ($urandom_range(0, 9) == 0) row_cfg[parity].coarse_spads_log2 = 3'($urandom_range(0, 7));
    case ($urandom_range(
        0, 4
    ))
      0:       row_cfg[parity].coarse_dead_span = 0;
      1:       row_cfg[parity].coarse_dead_span = 1;
      2:       row_cfg[parity].coarse_dead_span = COARSE_BINS_W'($urandom_range(100, 1023));
      3:       row_cfg[parity].coarse_dead_span = 128;
      default: row_cfg[parity].coarse_dead_span = COARSE_BINS_W'($urandom_range(2, 40));
    endcase
    case ($urandom_range(
        0, 3
    ))
      0:       row_cfg[parity].fine_dead_span = 0;
      1:       row_cfg[parity].fine_dead_span = 1;
      2:       row_cfg[parity].fine_dead_span = FINE_BINS_W'($urandom_range(64, 127));
      default: row_cfg[parity].fine_dead_span = FINE_BINS_W'($urandom_range(2, 63));
    endcase

    // A filtered row has both dead spans set, since a commit refuses 0.
    row_cfg[parity].coinc_en = filtered_rows[parity];
    if (row_cfg[parity].coinc_en) begin
      if (row_cfg[parity].coarse_dead_span == 0) row_cfg[parity].coarse_dead_span = 16;
      if (row_cfg[parity].fine_dead_span == 0) row_cfg[parity].fine_dead_span = 8;
      row_cfg[parity].coinc_min = $urandom_range(0, 9) == 0 ? 2'($urandom_range(0, 3)) :
          2'($urandom_range(1, 2));
      if ($value$plusargs("coinc_min=%d", forced_min)) row_cfg[parity].coinc_min = 2'(forced_min);
      case ($urandom_range(
          0, 5
      ))
        0:       row_cfg[parity].coarse_bins = COARSE_BINS_W'($urandom_range(0, 1023));
        1:       row_cfg[parity].coarse_bins = 512;
        default: row_cfg[parity].coarse_bins = COARSE_BINS_W'($urandom_range(128, 512));
      endcase
    end
  endfunction

  function automatic int random_count(input int level);
    case ($urandom_range(
        0, 39
    ))
      0:       return $urandom_range(0, 4095);
      1:       return 4095;
      default: return ($urandom_range(0, 3) == 0) ? $urandom_range(0, level) : 0;
    endcase
  endfunction

  function automatic pix_ctx_t random_ctx();
    pix_ctx_t ctx = pix_ctx_t'($urandom);
    case ($urandom_range(
        0, 5
    ))
      0:       ctx.denom = 0;
      1:       ctx.denom = SHOTS_W'($urandom_range(1, 20));
      2:       ctx.denom = 1024;
      default: ctx.denom = SHOTS_W'($urandom_range(16, 1024));
    endcase
    if (filtered_rows != '0) begin
      case ($urandom_range(
          0, 5
      ))
        0:       ctx.reject = '0;
        1:       ctx.reject = '1;
        2:       ctx.reject = PIX_TOTAL_W'($urandom_range(0, 65535));
        default: ctx.reject = PIX_TOTAL_W'($urandom_range(0, 8 * int'(ctx.denom) + 1));
      endcase
    end
    return ctx;
  endfunction

  task automatic random_pixel(input bit fine, input bit parity, input int lpix);
    pix_ctx_t ctx = random_ctx();
    int       level = $urandom_range(0, 1) ? $urandom_range(1, 8) : $urandom_range(0, 300);
    if (!fine || !record_known[parity][lpix]) begin
      int nbins = (test_name == "lane_model") ? int'(row_cfg[parity].coarse_bins) : $urandom_range(
          0, 3
      ) == 0 ? $urandom_range(
          128, 512
      ) : $urandom_range(
          128, 140
      );
      int h[] = new[nbins];
      foreach (h[i]) h[i] = random_count(level);
      add_block(1'b0, parity, lpix, 0, nbins, h, ctx, 1'b1, 1'b1);
    end else begin
      int nwin = $urandom_range(1, 4);
      int nbins = $urandom_range(16, 64);
      for (int w = 0; w < nwin; w++) begin
        int h[] = new[nbins];
        foreach (h[i]) h[i] = random_count(level);
        add_block(1'b1, parity, lpix, w, nbins, h, ctx, w == 0, w == nwin - 1);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  // Sparse bins, no event in the dead span of any nonzero bin: c = h x 256.
  task automatic dr12_pixel(input int lpix);
    pix_ctx_t ctx = random_ctx();
    int       h                  [] = new[256];
    row_cfg[0].coarse_spads_log2 = 3'd4;
    row_cfg[0].coarse_dead_span = 3;
    ctx.denom = SHOTS_W'($urandom_range(16, 1024));
    foreach (h[i]) h[i] = (i % 4 == 0) ? $urandom_range(0, 4095) : 0;
    add_block(1'b0, 1'b0, lpix, 0, 256, h, ctx, 1'b1, 1'b1);
    for (int k = exp_q.size() - 128; k < exp_q.size(); k++) begin
      for (int b = 0; b < 2; b++) begin
        if (exp_q[k].cbins[b] != CBIN_W'(exp_q[k].raw[b]) << 8)
          $error(
              "model: sparse bin %0d gives %0d for h %0d",
              2 * k + b,
              exp_q[k].cbins[b],
              exp_q[k].raw[b]
          );
        mode_checks++;
      end
    end
  endtask

  // Fine pass of a pixel with 256 of 1,024 shots discarded, seed scaled by D/Dc.
  // The coarse pass put every event of the dead span in bin 5.
  task automatic dr4_pixel(input int lpix, input int seed);
    pix_ctx_t ctx = random_ctx();
    int       coarse             [] = new[128];
    int       h                  [] = new[32];
    foreach (coarse[i]) coarse[i] = 0;
    coarse[5] = seed;
    row_cfg[1].fine_spads_log2 = 3'd0;
    row_cfg[1].fine_dead_span = 0;
    row_cfg[1].coarse_width = 2'd1;
    ctx.denom = 1024;
    add_block(1'b0, 1'b1, lpix, 0, 128, coarse, ctx, 1'b1, 1'b1);
    ctx.denom = 768;
    zoom[1][lpix].coarse_denom = 1024;
    zoom[1][lpix].windows[0].valid = 1'b1;
    zoom[1][lpix].windows[0].start = STAMP_W'(6 * 32);
    foreach (h[i]) h[i] = $urandom_range(0, 30);
    add_block(1'b1, 1'b1, lpix, 0, 32, h, ctx, 1'b1, 1'b1);
    // live count of bin 0 is 768 - seed x 0.75, never 768 - seed
    if (exp_live_q[exp_live_q.size()-32] != 768 * 256 - seed * 192)
      $error("model: live %0d at bin 0 with seed %0d", exp_live_q[exp_live_q.size()-32], seed);
    mode_checks++;
  endtask

  // Review case: 600 coarse events 7.5 to 8 ns before the window, dead time
  // 8 ns, coarse bins of 1 ns, 64 fine bins of 125 ps. The events leave the
  // dead span over fine bins 0 to 7, and from bin 8 on the live count is
  // D = 1,000.
  int seed_leave_start;
  task automatic seed_leave_pixel(input int lpix);
    pix_ctx_t ctx = random_ctx();
    int       coarse             [] = new[256];
    int       h                  [] = new[64];
    foreach (coarse[i]) coarse[i] = 0;
    coarse[192]                  = 600;
    coarse[150]                  = 3000;
    ctx.denom                    = 1000;
    row_cfg[1].coarse_spads_log2 = 3'd0;
    row_cfg[1].coarse_dead_span  = 0;
    row_cfg[1].fine_spads_log2   = 3'd0;
    row_cfg[1].fine_dead_span    = 64;
    row_cfg[1].fine_width        = 2'd1;
    row_cfg[1].coarse_width      = 2'd0;
    add_block(1'b0, 1'b1, lpix, 0, 256, coarse, ctx, 1'b1, 1'b1);
    zoom[1][lpix].coarse_denom     = 1000;
    zoom[1][lpix].windows[0].valid = 1'b1;
    zoom[1][lpix].windows[0].start = 3200;
    foreach (h[i]) h[i] = 0;
    h[4] = 8;
    h[8] = 4;
    h[20] = 10;
    seed_leave_start = exp_q.size();
    add_block(1'b1, 1'b1, lpix, 0, 64, h, ctx, 1'b1, 1'b1);
  endtask

  // Seed inside a coarse bin at one SPAD and 16 shots in both passes, D = C
  // = 16, so rho is one. Coarse bins of 16 steps hold 4, 6, 1, 0 and 3
  // events in bins 96 to 100, the window starts at step 1,608 (half way into
  // bin 100) and the fine dead span is 48 bins of one step, so u_0 = 1,560
  // lies half way into bin 97. Q'(s) = 11 x 256 + (3 x 8) << 4 = 3,200 and
  // Q'(u_0) = 4 x 256 + (6 x 8) << 4 = 1,792, so sigma'_0 = e'_0 = 1,408
  // (5.5 events). The other values follow from the formulas of the
  // specification, bin by bin for bins 0 to 7.
  localparam int FRAC_START = 1608;
  localparam int FRAC_BINS = 8;
  localparam int FRAC_RAW[FRAC_BINS] = '{2, 1, 1, 2, 0, 3, 1, 2};
  localparam int FRAC_SIGMA[FRAC_BINS] = '{1408, 1312, 1216, 1120, 1024, 928, 832, 736};
  localparam int FRAC_LIVE[FRAC_BINS] = '{2688, 2272, 2112, 1952, 1536, 1632, 960, 800};
  localparam int FRAC_CBIN[FRAC_BINS] = '{780, 461, 496, 1074, 0, 1927, 1092, 2621};

  int frac_start_index;
  int frac_sigma_checks = 0;
  int frac_live_checks = 0;
  int frac_cbin_checks = 0;

  task automatic seed_frac_pixel(input bit parity, input int lpix);
    pix_ctx_t ctx = random_ctx();
    int       coarse             [] = new[256];
    int       h                  [] = new[64];
    row_cfg[parity].coinc_en          = 1'b0;
    row_cfg[parity].coarse_width      = 2'd0;
    row_cfg[parity].coarse_spads_log2 = 3'd0;
    row_cfg[parity].coarse_dead_span  = 4;
    row_cfg[parity].fine_spads_log2   = 3'd0;
    row_cfg[parity].fine_dead_span    = 48;
    row_cfg[parity].fine_width        = 2'd0;
    ctx.denom                         = 16;
    foreach (coarse[i]) coarse[i] = 0;
    coarse[96]  = 4;
    coarse[97]  = 6;
    coarse[98]  = 1;
    coarse[100] = 3;
    add_block(1'b0, parity, lpix, 0, 256, coarse, ctx, 1'b1, 1'b1);
    zoom[parity][lpix]                  = '0;
    zoom[parity][lpix].coarse_denom     = 16;
    zoom[parity][lpix].windows[0].valid = 1'b1;
    zoom[parity][lpix].windows[0].start = STAMP_W'(FRAC_START);
    foreach (h[i]) h[i] = (i < FRAC_BINS) ? FRAC_RAW[i] : 0;
    frac_start_index = exp_q.size();
    add_block(1'b1, parity, lpix, 0, 64, h, ctx, 1'b1, 1'b1);
  endtask

  // Worked examples of the filtered-row rule: a coarse pass with D = 1,000,
  // one SPAD, B = 300 bins of 2 ns, L = 16 and R = 3,000, so d is 10
  // rejects a bin. Bin 20 with h = 50 and E = 200 gives 31,250 for M = 1
  // and 48,828 for M = 2, bin 5 with the same gives 22,754 for M = 1. A
  // fine window at step 3,200 with 2-step bins and X = 128 adds a = 40 to
  // every seed, so an empty record gives a live count of 960.
  int hand_index[$];
  int hand_bin  [$];
  int hand_value[$];

  task automatic filtered_hand_pixel(input bit parity, input int lpix, input int coinc_min);
    pix_ctx_t ctx = random_ctx();
    int       h                  [] = new[300];
    int       fine_h             [] = new[32];
    int       base;
    row_cfg[parity].coinc_en          = 1'b1;
    row_cfg[parity].coinc_min         = 2'(coinc_min);
    row_cfg[parity].coarse_bins       = 300;
    row_cfg[parity].coarse_width      = 2'd1;
    row_cfg[parity].coarse_spads_log2 = 3'd0;
    row_cfg[parity].coarse_dead_span  = 16;
    row_cfg[parity].fine_spads_log2   = 3'd0;
    row_cfg[parity].fine_dead_span    = 64;
    row_cfg[parity].fine_width        = 2'd1;
    ctx.denom                         = 1000;
    ctx.reject                        = 3000;
    foreach (h[i]) h[i] = 0;
    h[19]  = 200;
    h[20]  = 50;
    h[100] = 200;
    h[101] = 50;
    base   = exp_q.size();
    add_block(1'b0, parity, lpix, 0, 300, h, ctx, 1'b1, 1'b1);
    hand_index.push_back(base + 10);
    hand_bin.push_back(0);
    hand_value.push_back(coinc_min == 2 ? 48828 : 31250);
    if (coinc_min == 1) begin
      foreach (h[i]) h[i] = 0;
      h[4] = 200;
      h[5] = 50;
      base = exp_q.size();
      add_block(1'b0, parity, lpix, 0, 300, h, ctx, 1'b1, 1'b1);
      hand_index.push_back(base + 2);
      hand_bin.push_back(1);
      hand_value.push_back(22754);
    end

    // fine window with an empty coarse record before it
    foreach (h[i]) h[i] = 0;
    add_block(1'b0, parity, lpix, 0, 300, h, ctx, 1'b1, 1'b1);
    zoom[parity][lpix]                  = '0;
    zoom[parity][lpix].coarse_denom     = 1000;
    zoom[parity][lpix].coarse_reject    = 3000;
    zoom[parity][lpix].windows[0].valid = 1'b1;
    zoom[parity][lpix].windows[0].start = 3200;
    foreach (fine_h[i]) fine_h[i] = 0;
    base = exp_live_q.size();
    add_block(1'b1, parity, lpix, 0, 32, fine_h, ctx, 1'b1, 1'b1);
    for (int k = base; k < exp_live_q.size(); k++) begin
      if (exp_live_q[k] != 960 * 256)
        $error("model: fine live count %0d, 960 x 256 expected", exp_live_q[k]);
      mode_checks++;
    end
  endtask

  // The fine window of the worked example moved to step 8,256, past 2^13,
  // so the dead span of the reject term needs the top bits of the window
  // start. Every bin of the window lies past X = 128, so a = 40, and bin 0,
  // with no event before it, keeps the live count of 960. Bins 0 and 16 hold
  // 100 events each, so that a wrong live count shows in the corrected bins.
  localparam int FAR_START = 8256;

  task automatic far_window_pixel(input bit parity, input int lpix);
    pix_ctx_t ctx = random_ctx();
    int       h                  [] = new[300];
    int       fine_h             [] = new[32];
    int       base;
    row_cfg[parity].coinc_en          = 1'b1;
    row_cfg[parity].coinc_min         = 2'd1;
    row_cfg[parity].coarse_bins       = 300;
    row_cfg[parity].coarse_width      = 2'd1;
    row_cfg[parity].coarse_spads_log2 = 3'd0;
    row_cfg[parity].coarse_dead_span  = 16;
    row_cfg[parity].fine_spads_log2   = 3'd0;
    row_cfg[parity].fine_dead_span    = 64;
    row_cfg[parity].fine_width        = 2'd1;
    ctx.denom                         = 1000;
    ctx.reject                        = 3000;
    foreach (h[i]) h[i] = 0;
    add_block(1'b0, parity, lpix, 0, 300, h, ctx, 1'b1, 1'b1);

    zoom[parity][lpix]                  = '0;
    zoom[parity][lpix].coarse_denom     = 1000;
    zoom[parity][lpix].coarse_reject    = 3000;
    zoom[parity][lpix].windows[0].valid = 1'b1;
    zoom[parity][lpix].windows[0].start = STAMP_W'(FAR_START);
    foreach (fine_h[i]) fine_h[i] = 0;
    fine_h[0]  = 100;
    fine_h[16] = 100;
    base       = exp_live_q.size();
    add_block(1'b1, parity, lpix, 0, 32, fine_h, ctx, 1'b1, 1'b1);
    if (exp_live_q[base] != 960 * 256) begin
      errors++;
      $error("model: far window live count %0d at bin 0, 960 x 256 expected", exp_live_q[base]);
    end
    mode_checks++;
  endtask

  // Detection probability by hand, parity 0 unfiltered with one SPAD and a
  // dead span of one bin, D = 1,000. Bin 10 (h = 300 after 100) has live 900
  // and prob 21,845, bin 20 (h = 2,000) saturates at 65,535, bin 30 (h =
  // 4,095) saturates too, bin 31 (h = 5 after 4,095) has a clamped live count,
  // and bin 129 is the bin_ok-clear half of the last word. A pixel of D = 0
  // follows with full bins.
  int prob_index[$];
  int prob_bin  [$];
  int prob_value[$];
  bit prob_cap  [$];

  function automatic void expect_prob(input int index, input int bin, input int value,
                                      input bit cap);
    prob_index.push_back(index);
    prob_bin.push_back(bin);
    prob_value.push_back(value);
    prob_cap.push_back(cap);
  endfunction

  task automatic prob_plain_pixels(input int lpix);
    pix_ctx_t ctx = random_ctx();
    int       h                  [] = new[130];
    int       base;
    row_cfg[0].coinc_en          = 1'b0;
    row_cfg[0].coarse_spads_log2 = 3'd0;
    row_cfg[0].coarse_dead_span  = 1;
    ctx.denom                    = 1000;
    foreach (h[i]) h[i] = 0;
    h[9]   = 100;
    h[10]  = 300;
    h[20]  = 2000;
    h[30]  = 4095;
    h[31]  = 5;
    h[128] = 1;
    base   = exp_q.size();
    add_block(1'b0, 1'b0, lpix, 0, 129, h, ctx, 1'b1, 1'b1);
    expect_prob(base + 5, 0, 21845, 1'b0);
    expect_prob(base + 10, 0, PROB_MAX, 1'b1);
    expect_prob(base + 15, 0, PROB_MAX, 1'b1);
    expect_prob(base + 15, 1, PROB_MAX, 1'b1);
    expect_prob(base + 64, 1, 0, 1'b0);

    ctx.denom = 0;
    foreach (h[i]) h[i] = (i % 3 == 0) ? 4095 : i;
    base = exp_q.size();
    add_block(1'b0, 1'b0, lpix + 1, 0, 128, h, ctx, 1'b1, 1'b1);
    expect_prob(base, 0, 0, 1'b0);
  endtask

  // Parity 1 filtered with 16 SPADs, D = 1,000, B = 300 bins of 2 ns, L = 16
  // and R = 3,000, so a = 160 from bin 16 on. Bin 20 (h = 50 after 200) has
  // live 16,000 - 360 and prob 209, bin 60 (h = 4,095) live 15,840, prob
  // 16,942 and the cap. Sixteen full bins from 200 clamp the live count of
  // bin 216 (h = 3). The neighbor fraction (M = 2) never enters prob.
  task automatic prob_filtered_pixel(input int lpix);
    pix_ctx_t ctx = random_ctx();
    int       h                  [] = new[300];
    int       base;
    row_cfg[1].coinc_en          = 1'b1;
    row_cfg[1].coinc_min         = 2'd2;
    row_cfg[1].coarse_bins       = 300;
    row_cfg[1].coarse_width      = 2'd1;
    row_cfg[1].coarse_spads_log2 = 3'd4;
    row_cfg[1].coarse_dead_span  = 16;
    ctx.denom                    = 1000;
    ctx.reject                   = 3000;
    foreach (h[i]) h[i] = 0;
    h[19] = 200;
    h[20] = 50;
    h[60] = 4095;
    for (int i = 200; i < 216; i++) h[i] = 4095;
    h[216] = 3;
    base   = exp_q.size();
    add_block(1'b0, 1'b1, lpix, 0, 300, h, ctx, 1'b1, 1'b1);
    expect_prob(base + 10, 0, 209, 1'b0);
    expect_prob(base + 30, 0, 16942, 1'b1);
    expect_prob(base + 108, 0, PROB_MAX, 1'b1);
  endtask

  // Readouts in the order of an interleaved pair: Z(r), Z(r+1), R(r), R(r+1),
  // twice over, with dense coarse bins so that a fine block seeded from the
  // other parity's record would come out different.
  task automatic interleave_pair(input bit parity_first);
    for (int step = 0; step < 4; step++) begin
      bit fine = (step >= 2);
      bit parity = parity_first ^ step[0];
      for (int lpix = 0; lpix < PPB; lpix++) begin
        pix_ctx_t ctx = random_ctx();
        if (ctx.denom == 0) ctx.denom = SHOTS_W'($urandom_range(16, 1024));
        if (!fine) begin
          int nbins = $urandom_range(128, 160);
          int h[] = new[nbins];
          int level = $urandom_range(20, 400);
          foreach (h[i]) h[i] = $urandom_range(0, level);
          add_block(1'b0, parity, lpix, 0, nbins, h, ctx, 1'b1, 1'b1);
        end else begin
          int nwin = $urandom_range(1, 4);
          int nbins = $urandom_range(16, 64);
          for (int w = 0; w < nwin; w++) begin
            int h[] = new[nbins];
            foreach (h[i]) h[i] = random_count(8);
            add_block(1'b1, parity, lpix, w, nbins, h, ctx, w == 0, w == nwin - 1);
          end
        end
      end
    end
  endtask

  // random zoom tables, static while the readouts run
  task automatic random_zoom();
    for (int parity = 0; parity < 2; parity++) begin
      for (int lpix = 0; lpix < PPB; lpix++) begin
        zoom[parity][lpix] = zoom_pixel_t'({
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom,
          $urandom
        });
        if ($urandom_range(0, 5) == 0) zoom[parity][lpix].coarse_denom = 0;
        // starts inside the first 127 coarse bins, which every coarse block holds
        for (int w = 0; w < 4; w++) begin
          zoom[parity][lpix].windows[w].start =
              STAMP_W'($urandom_range(0, 127 << (4 + int'(row_cfg[parity].coarse_width))));
          if ($urandom_range(0, 3) == 0) zoom[parity][lpix].windows[w].valid = 1'b0;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers and checker
  // ---------------------------------------------------------------------------
  int cycles = 0;
  int err_checked = 0;
  int stalls = 0;
  int resets = 0;

  initial begin
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    in_item   = '0;
    in_ctx    = '0;
    out_ready = 1'b0;
    zoom      = '0;
    void'($value$plusargs("test=%s", test_name));
    if ($test$plusargs("filter_even")) filtered_rows = 2'b01;
    random_cfg(0);
    random_cfg(1);
    case (test_name)
      "dr12": for (int p = 0; p < 8; p++) dr12_pixel(p);
      "dr4": for (int p = 0; p < 8; p++) dr4_pixel(p, $urandom_range(0, 900));
      "seed_leave": seed_leave_pixel(0);
      "random", "reset": begin
        random_zoom();
        for (int p = 0; p < 40; p++)
        random_pixel($urandom_range(0, 1), $urandom_range(0, 1), p % PPB);
      end
      "filtered": begin
        filtered_rows = 2'b01;
        random_cfg(0);
        random_cfg(1);
        random_zoom();
        for (int p = 0; p < 60; p++)
        random_pixel($urandom_range(0, 1), $urandom_range(0, 1), p % PPB);
      end
      "lane_model": begin
        filtered_rows = 2'b01;
        random_cfg(0);
        random_cfg(1);
        for (int parity = 0; parity < 2; parity++)
        row_cfg[parity].coarse_bins = COARSE_BINS_W'($urandom_range(128, 160));
        random_zoom();
        for (int p = 0; p < 60; p++)
        random_pixel($urandom_range(0, 1), $urandom_range(0, 1), p % PPB);
      end
      "filtered_hand": begin
        filtered_hand_pixel(1'b0, 0, 1);
        filtered_hand_pixel(1'b1, 1, 2);
      end
      "prob": begin
        prob_plain_pixels(0);
        prob_filtered_pixel(2);
        prob_filtered_pixel(3);
        random_zoom();
        for (int p = 0; p < 12; p++) random_pixel($urandom_range(0, 1), p % 2, p % PPB);
      end
      "far_window": begin
        far_window_pixel(1'b0, 0);
        far_window_pixel(1'b1, 1);
      end
      "seed_frac": begin
        seed_frac_pixel(1'b0, 0);
        seed_frac_pixel(1'b1, 3);
      end
      "interleave": begin
        random_zoom();
        interleave_pair(1'b0);
        interleave_pair(1'b0);
        interleave_pair(1'b1);
      end
      default: $fatal(1, "no mode selected, +test=NAME expected");
    endcase
    // The reciprocal of B needs 14 cycles after the row set is applied.
    repeat ((filtered_rows != '0 || test_name inside {"filtered_hand", "far_window", "prob"}) ? 16 : 3)
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (stim_q.size() > 0) begin
      automatic stim_t st = stim_q[0];
      automatic bit want = ($urandom_range(0, 4) != 0);
      #0.1;
      if (test_name == "reset" && (cycles == 700 || cycles == 1400)) begin
        in_valid = 1'b0;
        rst_n    = 1'b0;
        stim_q.delete();
        exp_q.delete();
        exp_ctx_q.delete();
        exp_live_q.delete();
        exp_err_q.delete();
        record_known = '{default: 1'b0};
        repeat (3) begin
          @(posedge clk);
          #0.1;
          if (in_ready || out_valid) $error("ready or valid during reset");
        end
        for (int p = 0; p < 10; p++) random_pixel($urandom_range(0, 1), $urandom_range(0, 1), p);
        rst_n = 1'b1;
        resets++;
        st = stim_q[0];
      end
      in_item  = st.item;
      in_ctx   = st.ctx;
      in_valid = want && in_ready;
      @(posedge clk);
      if (in_valid) void'(stim_q.pop_front());
    end
    #0.1;
    in_valid = 1'b0;
  end

  // scaled seed and live count of the seed_frac window, where the lane forms
  // them
  always @(posedge clk) begin
    if (rst_n && dut.enable && test_name == "seed_frac") begin
      if (dut.valid_r[dut.ST_SIGMA] &&
          dut.pixel_r[dut.carry_r[dut.ST_SIGMA].slot].pass.pass == PASS_FINE &&
          dut.carry_r[dut.ST_SIGMA].word < FRAC_BINS / 2) begin
        for (int b = 0; b < 2; b++) begin
          automatic int i = 2 * int'(dut.carry_r[dut.ST_SIGMA].word) + b;
          if (longint'(dut.u_live.sigma_r[b]) != longint'(FRAC_SIGMA[i])) begin
            errors++;
            $error("seed_frac: sigma' of bin %0d is %0d, %0d expected", i, dut.u_live.sigma_r[b],
                   FRAC_SIGMA[i]);
          end
          frac_sigma_checks++;
        end
      end
      if (dut.valid_r[dut.ST_LIVE] &&
          dut.pixel_r[dut.carry_r[dut.ST_LIVE].slot].pass.pass == PASS_FINE &&
          dut.carry_r[dut.ST_LIVE].word < FRAC_BINS / 2) begin
        for (int b = 0; b < 2; b++) begin
          automatic int i = 2 * int'(dut.carry_r[dut.ST_LIVE].word) + b;
          if (longint'(dut.u_live.live_r[b]) != longint'(FRAC_LIVE[i]) ||
              dut.u_live.clamp_r[b] !== 1'b0) begin
            errors++;
            $error("seed_frac: live' of bin %0d is %0d clamp %0d, %0d expected", i,
                   dut.u_live.live_r[b], dut.u_live.clamp_r[b], FRAC_LIVE[i]);
          end
          frac_live_checks++;
        end
      end
    end
  end

  always @(posedge clk) begin
    cycles++;
    if (rst_n && dut.order_hold && !dut.buf_empty) order_holds++;
    if (rst_n) begin
      if (out_valid && out_ready) begin
        automatic cbin_item_t ex = exp_q.pop_front();
        automatic pix_ctx_t   ec = exp_ctx_q.pop_front();
        checked++;
        if (out_item !== ex) begin
          errors++;
          if (errors < 10) $error("item %0d: got %p, expected %p", checked, out_item, ex);
        end else if (out_ctx !== ec) begin
          errors++;
          if (errors < 10) $error("item %0d: context %p, expected %p", checked, out_ctx, ec);
        end
        if (hand_index.size() > 0 && checked - 1 == hand_index[0]) begin
          if (out_item.cbins[hand_bin[0]] != CBIN_W'(hand_value[0])) begin
            errors++;
            $error("worked example: item %0d bin %0d gives %0d, %0d expected", hand_index[0],
                   hand_bin[0], out_item.cbins[hand_bin[0]], hand_value[0]);
          end
          mode_checks++;
          void'(hand_index.pop_front());
          void'(hand_bin.pop_front());
          void'(hand_value.pop_front());
        end
        while (prob_index.size() > 0 && checked - 1 == prob_index[0]) begin
          if (out_item.prob[prob_bin[0]] != PROB_W'(prob_value[0]) ||
              out_item.cap[prob_bin[0]] != prob_cap[0]) begin
            errors++;
            $error("probability example: item %0d bin %0d gives %0d cap %0d, %0d cap %0d expected",
                   prob_index[0], prob_bin[0], out_item.prob[prob_bin[0]],
                   out_item.cap[prob_bin[0]], prob_value[0], prob_cap[0]);
          end
          mode_checks++;
          void'(prob_index.pop_front());
          void'(prob_bin.pop_front());
          void'(prob_value.pop_front());
          void'(prob_cap.pop_front());
        end
        if (test_name == "seed_frac" && out_item.ctx.pass == PASS_FINE &&
            out_item.word < FRAC_BINS / 2) begin
          for (int b = 0; b < 2; b++) begin
            automatic int i = 2 * int'(out_item.word) + b;
            if (out_item.cbins[b] != CBIN_W'(FRAC_CBIN[i])) begin
              errors++;
              $error("seed_frac: c of bin %0d is %0d, %0d expected", i, out_item.cbins[b],
                     FRAC_CBIN[i]);
            end
            frac_cbin_checks++;
          end
        end
        if (test_name == "seed_leave") begin
          // Worked by hand from the definition: bin 4 has u = 3,080, half of
          // coarse bin 192 left and live 1,000 - 300. Bins 8 and 20 have the
          // seed gone and live 1,000 - 8 and 1,000 - 12. The reciprocal is
          // never below the true value, so c lies within one count below.
          if (checked - 1 == seed_leave_start + 2) begin
            automatic real ideal = 8.0 * 1000.0 * 256.0 / 700.0;
            if (real'(out_item.cbins[0]) > ideal + 0.01 || real'(out_item.cbins[0]) < ideal - 1.0) begin
              errors++;
              $error("bin 4 corrected to %0d, %0.2f expected", out_item.cbins[0], ideal);
            end
            mode_checks++;
          end
          if (checked - 1 == seed_leave_start + 4) begin
            automatic real ideal = 4.0 * 1000.0 * 256.0 / 992.0;
            if (real'(out_item.cbins[0]) > ideal + 0.01 || real'(out_item.cbins[0]) < ideal - 1.0) begin
              errors++;
              $error("bin 8 corrected to %0d, %0.2f expected", out_item.cbins[0], ideal);
            end
            mode_checks++;
          end
          if (checked - 1 == seed_leave_start + 10) begin
            automatic real ideal = 10.0 * 1000.0 * 256.0 / 988.0;
            if (real'(out_item.cbins[0]) > ideal + 0.01 || real'(out_item.cbins[0]) < ideal - 1.0) begin
              errors++;
              $error("bin 20 corrected to %0d, %0.2f expected", out_item.cbins[0], ideal);
            end
            mode_checks++;
          end
        end
      end
      if (err_valid) begin
        if (exp_err_q.size() == 0) begin
          errors++;
          $error("zero denominator event with none expected: %p", err);
        end else begin
          automatic int         key = exp_err_q.pop_front();
          automatic err_event_t want = '0;
          want.source   = ERR_SRC_LANE;
          want.code     = 8'd1;
          want.parity   = key[7];
          want.pixel_ok = 1'b1;
          want.pixel    = PIXEL_W'(8 * (key & 8'h7f) + BANK);
          want.unit     = 8'(BANK);
          want.info     = 32'(key >> 8);
          if (err !== want) begin
            errors++;
            $error("zero denominator event %p, expected %p", err, want);
          end
          err_checked++;
        end
      end
      out_ready <= ($urandom_range(0, 3) != 0);
      if (out_valid && !out_ready) stalls++;
      if (stim_q.size() == 0 && exp_q.size() == 0) begin
        if (exp_err_q.size() != 0) begin
          errors++;
          $error("%0d zero denominator events missing", exp_err_q.size());
        end
        if (test_name == "interleave") begin
          if (parity_seeds == 0) begin
            errors++;
            $error("no fine bin tells the two coarse records apart");
          end
          mode_checks++;
        end
        if (test_name == "filtered" &&
            (powers[1] + powers[2] == 0 || unfiltered_blocks == 0 || reject_pixels == 0)) begin
          errors++;
          $error("filtered blocks by power %p, %0d with rejects, %0d unfiltered", powers,
                 reject_pixels, unfiltered_blocks);
        end
        if (test_name == "lane_model" && (lane_mismatches != 0 || lane_checks == 0)) begin
          errors++;
          $error("lane model disagrees on %0d of %0d bins", lane_mismatches, lane_checks);
        end
        if (test_name == "prob" && (prob_index.size() != 0 || prob_full == 0 ||
            prob_clamped == 0 || prob_saturated == 0 || prob_between == 0 || prob_off == 0 ||
            prob_no_denom == 0 || prob_filtered == 0)) begin
          errors++;
          $error("%0d probability examples not reached, or a probability case not seen",
                 prob_index.size());
        end
        if (test_name == "seed_frac" &&
            (frac_sigma_checks != 2 * FRAC_BINS || frac_live_checks != 2 * FRAC_BINS ||
             frac_cbin_checks != 2 * FRAC_BINS)) begin
          errors++;
          $error("seed_frac: %0d sigma, %0d live and %0d corrected bins checked, %0d each expected",
                 frac_sigma_checks, frac_live_checks, frac_cbin_checks, 2 * FRAC_BINS);
        end
        if (test_name == "filtered_hand" && hand_index.size() != 0) begin
          errors++;
          $error("%0d worked examples not reached", hand_index.size());
        end
        if (errors == 0 && checked > 0 && stalls > 0) $display("TEST PASSED");
        else $error("TEST FAILED, %0d errors, %0d items, %0d stalls", errors, checked, stalls);
        $display(
            "items %0d, clamped bins %0d, mode checks %0d, resets %0d, error events %0d, parity seeds %0d",
            checked, clamps, mode_checks, resets, err_checked, parity_seeds);
        $display(
            "filtered blocks by power %0d %0d, with rejects %0d, unfiltered blocks %0d, order holds %0d",
            powers[1], powers[2], reject_pixels, unfiltered_blocks, order_holds);
        $display("lane model bins %0d, disagreeing %0d", lane_checks, lane_mismatches);
        $display(
            "probability bins: full %0d, clamped %0d, saturated %0d, between %0d, off %0d, no denominator %0d, filtered %0d",
            prob_full, prob_clamped, prob_saturated, prob_between, prob_off, prob_no_denom,
            prob_filtered);
        $finish;
      end
      if (cycles > 400000) begin
        $error("watchdog, %0d items left", exp_q.size());
        $finish;
      end
    end
  end

endmodule
