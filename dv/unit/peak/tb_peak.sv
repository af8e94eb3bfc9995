// =============================================================================
// tb_peak.sv : peak detector against a model of its specification
// =============================================================================
// Modes (+test=NAME): edge echoes in the first and last bins, flat a
// flat-topped return over two maxima, dr3 eight strong returns under the
// widest template at 128 coarse bins, reset resets in mid-traffic followed by
// new pixels from the first cycle after each, random pixels of both passes
// in random and reset, prob candidates that must carry the probability and
// cap of their own bin, retro the retroreflector bit and ghost count of the
// zoom entry in every measurement. Both outputs see random backpressure in
// every mode.

module tb_peak;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

  localparam int PPB = 16;

  logic                                                    clk = 1'b0;
  logic                                                    rst_n;
  row_cfg_t       [    1:0]                                row_cfg;
  zoom_pixel_t    [    1:0][        PPB-1:0]               zoom;
  logic           [1:0][PPB-1:0][MAX_WINDOWS-1:0][TOTSUM_W-1:0] tot_sum;
  logic                                                    in_valid;
  cbin_item_t                                              in_item;
  pix_ctx_t                                                in_ctx;
  logic                                                    in_ready;
  logic                                                    cand_valid;
  coarse_result_t                                          cand;
  logic                                                    cand_ready;
  logic                                                    meas_valid;
  echo_meas_t                                              meas;
  logic                                                    meas_ready;

  always #1 clk = ~clk;

  mlh_peak #(
      .PIX_PER_BANK(PPB)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_row_cfg   (row_cfg),
      .i_zoom      (zoom),
      .i_tot_sum   (tot_sum),
      .i_valid     (in_valid),
      .i_item      (in_item),
      .i_ctx       (in_ctx),
      .o_ready     (in_ready),
      .o_cand_valid(cand_valid),
      .o_cand      (cand),
      .i_cand_ready(cand_ready),
      .o_meas_valid(meas_valid),
      .o_meas      (meas),
      .i_meas_ready(meas_ready)
  );

  // ---------------------------------------------------------------------------
  // Model arithmetic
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

  function automatic longint div_q(input longint v, input longint x, input int s);
    longint q;
    int     l;
    longint r;
    recip(x, q, l);
    r = (v * q) >>> (37 - l + s);
    return (r > (1 << 28) - 1) ? (1 << 28) - 1 : r;
  endfunction

  function automatic longint isqrt(input longint v);
    longint r = 0;
    for (int b = 27; b >= 0; b--) begin
      longint t = r | (longint'(1) << b);
      if (t * t <= v) r = t;
    end
    return r;
  endfunction

  function automatic int taps_n(input row_cfg_t cfg);
    return cfg.num_taps == 0 ? 1 : (cfg.num_taps > 8 ? 8 : int'(cfg.num_taps));
  endfunction

  function automatic longint thr_of(input row_cfg_t cfg, input longint a, output longint resp);
    longint w1 = 0;
    longint w2 = 0;
    int     n = taps_n(cfg);
    for (int k = 0; k < n; k++) begin
      w1 += cfg.taps[k];
      w2 += longint'(cfg.taps[k]) * cfg.taps[k];
    end
    resp = a * w1;
    return a * w1 + ((longint'(cfg.k_thresh) * isqrt(a * w2 * 256)) >> 8);
  endfunction

  // filter output with replicated padding
  function automatic longint filt(input row_cfg_t cfg, input longint c[], input int i);
    int     n = taps_n(cfg);
    int     centre = (n - 1) / 2;
    longint y = 0;
    for (int k = 0; k < n; k++) begin
      int j = i - centre + k;
      if (j < 0) j = 0;
      if (j > c.size() - 1) j = c.size() - 1;
      y += longint'(cfg.taps[k]) * c[j];
    end
    return y;
  endfunction

  typedef struct {
    int     bin;
    longint y;
    longint box;
    int     count;
  } cand_m_t;

  // ---------------------------------------------------------------------------
  // Stimulus and expected results
  // ---------------------------------------------------------------------------
  typedef struct {
    cbin_item_t item;
    pix_ctx_t   ctx;
  } stim_t;

  stim_t          stim_q          [$];
  coarse_result_t exp_cand_q      [$];
  echo_meas_t     exp_meas_q      [$];
  int             errors = 0;
  int             mode_checks = 0;
  string          test_name;

  // one block into items; returns the pixel's live_clamp so far
  function automatic bit push_block(input bit fine, input bit half, input bit parity,
                                    input int lpix, input int window, input longint c[],
                                    input int raw[], input int prob[], input bit cap[],
                                    input pix_ctx_t ctx, input bit pixel_first,
                                    input bit pixel_last, input bit clamp_in);
    int n = c.size();
    int words = (n + 1) / 2;
    bit clamp = clamp_in;
    for (int word = 0; word < words; word++) begin
      stim_t st;
      st.item            = '0;
      st.item.lpix       = LPIX_W'(lpix);
      st.item.window     = WIN_W'(window);
      st.item.word       = (BIN_IDX_W - 1)'(word);
      st.item.first      = (word == 0);
      st.item.last       = (word == words - 1);
      st.item.pix_last   = (word == words - 1) && pixel_last;
      st.item.no_denom   = (ctx.denom == 0);
      st.item.live_clamp = ($urandom_range(0, 60) == 0);
      st.item.ctx.half   = half;
      st.item.ctx.pass   = fine ? PASS_FINE : PASS_COARSE;
      st.item.ctx.parity = parity;
      clamp |= st.item.live_clamp;
      for (int b = 0; b < 2; b++) begin
        int i = 2 * word + b;
        if (i < n) begin
          st.item.cbins[b]  = CBIN_W'(c[i]);
          st.item.raw[b]    = BIN_W'(raw[i]);
          st.item.prob[b]   = PROB_W'(prob[i]);
          st.item.cap[b]    = cap[i];
          st.item.bin_ok[b] = 1'b1;
        end else begin
          st.item.cbins[b] = CBIN_W'({$urandom, $urandom});
          st.item.raw[b]   = BIN_W'($urandom);
          st.item.prob[b]  = PROB_W'($urandom);
          st.item.cap[b]   = 1'($urandom);
        end
      end
      st.ctx = (word == 0 && pixel_first) ? ctx : pix_ctx_t'($urandom);
      stim_q.push_back(st);
    end
    return clamp;
  endfunction

  // Detection probability and cap of each bin, random with the ends of the
  // range now and then, or a pattern of the bin index when prob_pattern is set
  bit prob_pattern = 1'b0;

  function automatic void random_prob(input int nb, output int prob[], output bit cap[]);
    prob = new[nb];
    cap  = new[nb];
    foreach (prob[i]) begin
      if (prob_pattern) begin
        prob[i] = (i * 131 + 7) % 65536;
        cap[i]  = (i % 3 == 1);
      end else begin
        case ($urandom_range(0, 7))
          0:       prob[i] = 0;
          1:       prob[i] = PROB_MAX;
          default: prob[i] = $urandom_range(0, PROB_MAX);
        endcase
        cap[i] = ($urandom_range(0, 3) == 0);
      end
    end
  endfunction

  int prob_cands = 0;  // valid candidates with prob neither 0 nor 65,535
  int cap_cands = 0;  // valid candidates at the cap
  int edge_cands = 0;  // valid candidates in the first or last bin
  int odd_cands = 0;  // valid candidates in odd bins

  // coarse pixel model
  task automatic coarse_pixel(input bit parity, input int lpix, input longint c[],
                              input pix_ctx_t ctx, input bit half = 1'b0);
    row_cfg_t       cfg = row_cfg[parity];
    int             nb = c.size();
    int             n = taps_n(cfg);
    int             centre = (n - 1) / 2;
    int             raw                   [] = new[nb];
    longint         y                     [] = new[nb];
    cand_m_t        list                  [$           ];
    bit             have_last = 0;
    int             last_bin = 0;
    longint         last_y = 0;
    longint         total = 0;
    longint         usum = 0;
    int             ucount = 0;
    int             outside;
    int             min_out;
    bit             fallback;
    longint         a;
    longint         thr;
    longint         resp;
    coarse_result_t ex;
    bit             clamp;
    int             prob                  [];
    bit             cap                   [];
    foreach (raw[i]) raw[i] = $urandom_range(0, 4095);
    random_prob(nb, prob, cap);
    if (ctx.denom == 0) foreach (c[i]) c[i] = 0;
    clamp = push_block(1'b0, half, parity, lpix, 0, c, raw, prob, cap, ctx, 1'b1, 1'b1, 1'b0);
    for (int i = 0; i < nb; i++) begin
      y[i] = filt(cfg, c, i);
      total += c[i];
    end
    for (int i = 0; i < nb; i++) begin
      bit is_max = (i == 0 || y[i] > y[i-1]) && (i == nb - 1 || y[i] >= y[i+1]);
      cand_m_t nc;
      if (!is_max) continue;
      nc.bin = i;
      nc.y = y[i];
      nc.box = 0;
      nc.count = 0;
      for (int k = 0; k < n; k++) begin
        int j = i - centre + k;
        if (j >= 0 && j < nb) begin
          nc.box += c[j];
          nc.count++;
        end
      end
      if (have_last && i - last_bin < n) begin
        if (nc.y > last_y) begin
          int pos;
          foreach (list[s])
          if (list[s].bin == last_bin) begin
            list.delete(s);
            break;
          end
          pos = 0;
          while (pos < list.size() && list[pos].y >= nc.y) pos++;
          list.insert(pos, nc);
          last_bin = i;
          last_y   = nc.y;
        end
      end else begin
        int pos = 0;
        while (pos < list.size() && list[pos].y >= nc.y) pos++;
        if (pos < 8) begin
          list.insert(pos, nc);
          if (list.size() > 8) void'(list.pop_back());
          have_last = 1;
          last_bin = i;
          last_y = nc.y;
        end
      end
    end
    foreach (list[s]) begin
      usum += list[s].box;
      ucount += list[s].count;
    end
    outside = nb - ucount;
    min_out = cfg.ambient_min_bins == 0 ? 1 : int'(cfg.ambient_min_bins);
    fallback = outside < min_out;
    a = fallback ? div_q(total, nb, 0) : div_q(total > usum ? total - usum : 0, outside, 0);
    thr = thr_of(cfg, a, resp);
    ex = '0;
    ex.lpix = LPIX_W'(lpix);
    ex.parity = parity;
    ex.denom = ctx.denom;
    ex.reject = ctx.reject;
    ex.oow = ctx.oow;
    if (ctx.denom != 0) begin
      foreach (list[s]) begin
        if (list[s].y >= thr) begin
          ex.cands[s].valid    = 1'b1;
          ex.cands[s].bin      = BIN_IDX_W'(list[s].bin);
          ex.cands[s].strength = FILT_W'(list[s].y);
          ex.cands[s].prob     = PROB_W'(prob[list[s].bin]);
          ex.cands[s].cap      = cap[list[s].bin];
          prob_cands += (prob[list[s].bin] != 0 && prob[list[s].bin] != PROB_MAX);
          cap_cands += cap[list[s].bin];
          edge_cands += (list[s].bin == 0 || list[s].bin == nb - 1);
          odd_cands += list[s].bin % 2;
        end
      end
      ex.ambient = CBIN_W'(a);
      ex.flags.ambient_fallback = fallback;
    end
    ex.flags.no_denom   = (ctx.denom == 0);
    ex.flags.live_clamp = clamp;
    ex.flags.saturated  = ctx.saturated;
    ex.flags.discarded  = ctx.discarded;
    ex.flags.overrun    = ctx.overrun;
    ex.flags.link_err   = ctx.link_err;
    exp_cand_q.push_back(ex);
    if (test_name == "dr3") begin
      if (!fallback || ucount != 64) $error("model: fallback %0d, union %0d bins", fallback, ucount);
      mode_checks++;
    end
  endtask

  int retro_windows = 0;  // measurements with the retroreflector bit
  int ghost_windows[10] = '{default: 0};  // measurements by ghost count, 9 and above last

  // fine pixel model, every window of the pixel
  task automatic fine_pixel(input bit parity, input int lpix, input int nwin, input int nb,
                            input longint win_c[4][], input pix_ctx_t ctx, input bit half = 1'b1);
    row_cfg_t    cfg = row_cfg[parity];
    int          n = taps_n(cfg);
    longint      af;
    longint      thr;
    longint      resp;
    bit          clamp = 0;
    zoom_pixel_t z = zoom[parity][lpix];
    if (ctx.denom == 0 || z.coarse_denom == 0) af = 0;
    else
      af = div_q(
          longint'(z.ambient) * ctx.denom,
          z.coarse_denom,
          4 + int'(cfg.coarse_width) - int'(cfg.fine_width)
      );
    thr = thr_of(cfg, af, resp);
    for (int w = 0; w < nwin; w++) begin
      longint     c         [] = new[nb];
      int         raw       [] = new[nb];
      int         prob      [];
      bit         cap       [];
      longint     y         [] = new[nb];
      int         p = 0;
      echo_meas_t ex;
      longint     num = 0;
      longint     den = 0;
      int         width = 0;
      longint     totc = 0;
      foreach (c[i]) c[i] = (ctx.denom == 0) ? 0 : win_c[w][i];
      foreach (raw[i]) begin
        raw[i] = $urandom_range(0, 4095);
        totc += raw[i];
      end
      random_prob(nb, prob, cap);
      clamp = push_block(1'b1, half, parity, lpix, w, c, raw, prob, cap, ctx, w == 0, w == nwin - 1,
                         clamp);
      for (int i = 0; i < nb; i++) begin
        y[i] = filt(cfg, c, i);
        if (y[i] > y[p]) p = i;
      end
      for (int i = 0; i < nb; i++) begin
        longint d = c[i] > af ? c[i] - af : 0;
        if ((i - p <= n / 2) && (p - i <= n / 2)) begin
          num += (i - p) * d;
          den += d;
        end
        if (c[p] > af && 2 * c[i] >= c[p] + af) width++;
      end
      ex = '0;
      ex.lpix = LPIX_W'(lpix);
      ex.window = WIN_W'(w);
      ex.parity = parity;
      ex.pix_last = (w == nwin - 1);
      ex.found      = z.windows[w].valid && ctx.denom != 0 && y[p] >= thr
          && den >= 256 * longint'(cfg.min_signal);
      ex.peak_bin = 6'(p);
      ex.y_prev = (FILT_W + 1)'(filt(cfg, c, p - 1) - resp);
      ex.y_peak = (FILT_W + 1)'(y[p] - resp);
      ex.y_next = (FILT_W + 1)'(filt(cfg, c, p + 1) - resp);
      ex.cen_num = CNUM_W'(num);
      ex.cen_den = CSUM_W'(den);
      ex.width = 7'(width);
      ex.at_edge = (p == 0 || p == nb - 1);
      ex.tot_sum = tot_sum[half][lpix][w];
      ex.tot_count = (BIN_W + 6)'(totc);
      ex.win_start = z.windows[w].start;
      ex.fine_width = cfg.fine_width;
      ex.denom = ctx.denom;
      ex.totals.coarse_reject = z.coarse_reject;
      ex.totals.coarse_oow = z.coarse_oow;
      ex.totals.fine_reject = ctx.reject;
      ex.totals.fine_oow = ctx.oow;
      ex.retro = z.windows[w].retro;
      ex.ghosts = z.ghosts;
      retro_windows += z.windows[w].retro;
      ghost_windows[z.ghosts > 8 ? 9 : int'(z.ghosts)]++;
      ex.noise = CBIN_W'((af * n > (1 << 28) - 1) ? (1 << 28) - 1 : af * n);
      ex.ambient = AMBIENT_W'((z.ambient >> 4) > 65535 ? 65535 : (z.ambient >> 4));
      ex.flags = z.coarse_flags;
      ex.flags.no_denom |= (ctx.denom == 0);
      ex.flags.live_clamp |= clamp;
      ex.flags.saturated |= ctx.saturated;
      ex.flags.discarded |= ctx.discarded;
      ex.flags.overrun |= ctx.overrun;
      ex.flags.link_err |= ctx.link_err;
      exp_meas_q.push_back(ex);
      if (test_name == "edge") begin
        if (w == 0 && (p != 0 || !ex.at_edge)) $error("model: first-bin echo at %0d", p);
        if (w == 1 && (p != nb - 1 || !ex.at_edge)) $error("model: last-bin echo at %0d", p);
        mode_checks++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenes
  // ---------------------------------------------------------------------------
  function automatic void random_cfg(input bit parity);
    row_cfg[parity] = row_cfg_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    row_cfg[parity].num_taps = 4'($urandom_range(0, 10));
    for (int k = 0; k < 8; k++) row_cfg[parity].taps[k] = TAP_W'($urandom_range(0, 255));
    row_cfg[parity].k_thresh = 16'($urandom_range(0, 2048));
    row_cfg[parity].ambient_min_bins = COARSE_BINS_W'($urandom_range(0, 160));
    row_cfg[parity].coarse_width = 2'($urandom);
    row_cfg[parity].fine_width = 2'($urandom);
    row_cfg[parity].coarse_bins = COARSE_BINS_W
        '($urandom_range(0, 3) == 0 ? $urandom_range(128, 512) : $urandom_range(128, 136));
    row_cfg[parity].fine_bins = FINE_BINS_W'($urandom_range(16, 64));
    case ($urandom_range(
        0, 5
    ))
      0:       row_cfg[parity].min_signal = 16'($urandom_range(0, 3000));
      1:       row_cfg[parity].min_signal = 16'($urandom);
      default: row_cfg[parity].min_signal = 16'd1;
    endcase
  endfunction

  function automatic pix_ctx_t random_ctx();
    pix_ctx_t ctx = pix_ctx_t'($urandom);
    ctx.denom = ($urandom_range(0, 8) == 0) ? 0 : SHOTS_W'($urandom_range(1, 1024));
    return ctx;
  endfunction

  // ambient plus a few pulses, Q.8
  function automatic void scene(ref longint c[], input int pulses, input int ambient);
    foreach (c[i]) c[i] = longint'($urandom_range(0, 2 * ambient)) * 256 + $urandom_range(0, 255);
    for (int k = 0; k < pulses; k++) begin
      int     centre = $urandom_range(0, c.size() - 1);
      longint height = longint'($urandom_range(1, 3000)) * 256;
      for (int d = -3; d <= 3; d++) begin
        int j = centre + d;
        if (j >= 0 && j < c.size()) c[j] += height >> (2 * (d < 0 ? -d : d));
      end
    end
    if ($urandom_range(0, 15) == 0) c[$urandom_range(0, c.size()-1)] = (1 << 28) - 1;
    // coarse steps and flat tops now and then, so that filter outputs tie
    if ($urandom_range(0, 2) == 0) begin
      foreach (c[i]) c[i] = (c[i] >> 10) << 10;
      for (int k = 0; k < 3; k++) begin
        int start = $urandom_range(0, c.size() - 1);
        int top = $urandom_range(1, 3) * 8192;
        for (int j = start; j < start + $urandom_range(2, 9) && j < c.size(); j++) c[j] = top;
      end
    end
  endfunction

  task automatic random_pixels(input int count);
    for (int p = 0; p < count; p++) begin
      bit       parity = $urandom_range(0, 1);
      // either half, as the halves alternate pass by pass in an interleaved run
      bit       half = $urandom_range(0, 1);
      int       lpix = p % PPB;
      pix_ctx_t ctx = random_ctx();
      if ($urandom_range(0, 1)) begin
        longint c[] = new[row_cfg[parity].coarse_bins];
        scene(c, $urandom_range(0, 12), $urandom_range(0, 50));
        coarse_pixel(parity, lpix, c, ctx, half);
      end else begin
        longint win_c                          [4][];
        int     nwin = $urandom_range(1, 4);
        int     nb = row_cfg[parity].fine_bins;
        for (int w = 0; w < 4; w++) begin
          win_c[w] = new[nb];
          scene(win_c[w], $urandom_range(0, 2), $urandom_range(0, 50));
        end
        fine_pixel(parity, lpix, nwin, nb, win_c, ctx, half);
      end
    end
  endtask

  // a triangle pulse at the first bin and one at the last bin, coarse and fine
  task automatic edge_pixels();
    pix_ctx_t ctx = random_ctx();
    longint c[] = new[200];
    longint win_c[4][];
    ctx.denom = 500;
    row_cfg[0].coarse_bins = 200;
    row_cfg[0].fine_bins = 32;
    row_cfg[0].num_taps = 3;
    row_cfg[0].taps = '0;
    row_cfg[0].taps[0] = 1;
    row_cfg[0].taps[1] = 2;
    row_cfg[0].taps[2] = 1;
    row_cfg[0].k_thresh = 16'h0300;
    row_cfg[0].ambient_min_bins = 10;
    row_cfg[0].min_signal = 1;
    foreach (c[i]) c[i] = 256 * 2;
    c[0] += 256 * 400;
    c[1] += 256 * 200;
    c[199] += 256 * 400;
    c[198] += 256 * 200;
    coarse_pixel(1'b0, 0, c, ctx);
    if (!exp_cand_q[$].cands[0].valid || !exp_cand_q[$].cands[1].valid
        || exp_cand_q[$].cands[0].bin + exp_cand_q[$].cands[1].bin != 199)
      $error("model: edge candidates %p", exp_cand_q[$].cands);
    for (int w = 0; w < 4; w++) begin
      win_c[w] = new[32];
      foreach (win_c[w][i]) win_c[w][i] = 256 * 2;
    end
    win_c[0][0] += 256 * 300;
    win_c[0][1] += 256 * 150;
    win_c[1][31] += 256 * 300;
    win_c[1][30] += 256 * 150;
    zoom[0][1].coarse_denom = 500;
    zoom[0][1].ambient = 256 * 2;
    zoom[0][1].windows[0].valid = 1'b1;
    zoom[0][1].windows[1].valid = 1'b1;
    fine_pixel(1'b0, 1, 2, 32, win_c, ctx);
    if (!exp_meas_q[$].found || !exp_meas_q[exp_meas_q.size()-2].found) $error("model: edge echo not found");
  endtask

  // Windows with no counts, or a single count, in a pixel of zero ambient.
  // The threshold is zero, so only the minimum signal keeps the empty ones out.
  task automatic empty_pixel(input int lpix);
    pix_ctx_t ctx = random_ctx();
    longint   win_c              [4][];
    ctx.denom = 200;
    row_cfg[1].fine_bins = 32;
    row_cfg[1].min_signal = 1;
    row_cfg[1].num_taps = 3;
    row_cfg[1].taps = '0;
    row_cfg[1].taps[0] = 1;
    row_cfg[1].taps[1] = 2;
    row_cfg[1].taps[2] = 1;
    zoom[1][lpix].coarse_denom = 200;
    zoom[1][lpix].ambient = '0;
    for (int w = 0; w < 4; w++) begin
      zoom[1][lpix].windows[w].valid = 1'b1;
      win_c[w] = new[32];
      foreach (win_c[w][i]) win_c[w][i] = 0;
    end
    win_c[2][9]  = 256;
    win_c[3][20] = 255;
    fine_pixel(1'b1, lpix, 4, 32, win_c, ctx);
    for (int w = 0; w < 4; w++) begin
      if (exp_meas_q[exp_meas_q.size()-4+w].found != (w == 2))
        $error("model: window %0d of an empty pixel found %0d", w, exp_meas_q[exp_meas_q.size()-4+w].found);
      mode_checks++;
    end
  endtask

  // two maxima 3 bins apart on one flat-topped return, 5-tap template
  task automatic flat_pixel(input int lpix);
    pix_ctx_t ctx = random_ctx();
    longint   c                  [] = new[128];
    int       kept = 0;
    ctx.denom = 300;
    row_cfg[0].coarse_bins = 128;
    row_cfg[0].num_taps = 5;
    row_cfg[0].taps = '0;
    for (int k = 0; k < 5; k++) row_cfg[0].taps[k] = 8'd10;
    row_cfg[0].k_thresh = 16'h0400;
    row_cfg[0].ambient_min_bins = 16;
    foreach (c[i]) c[i] = 256;
    for (int i = 60; i < 68; i++) c[i] = 256 * 100;
    c[62] = 256 * 101;
    c[65] = 256 * 101;
    coarse_pixel(1'b0, lpix, c, ctx);
    foreach (exp_cand_q[$].cands[s]) begin
      if (exp_cand_q[$].cands[s].valid && exp_cand_q[$].cands[s].bin >= 58
          && exp_cand_q[$].cands[s].bin <= 70)
        kept++;
    end
    if (kept != 1) $error("model: %0d candidates kept on the flat return", kept);
    mode_checks++;
  endtask

  // eight returns 16 bins apart, 8-tap template, 128 bins: 64 bins excluded
  task automatic dr3_pixel(input int lpix);
    pix_ctx_t ctx = random_ctx();
    longint c[] = new[128];
    ctx.denom = 1024;
    row_cfg[0].coarse_bins = 128;
    row_cfg[0].num_taps = 8;
    for (int k = 0; k < 8; k++) row_cfg[0].taps[k] = 8'(40 + 20 * (k < 4 ? k : 7 - k));
    row_cfg[0].k_thresh = 16'h0300;
    row_cfg[0].ambient_min_bins = 100;
    foreach (c[i]) c[i] = 256 * 5;
    for (int r = 0; r < 8; r++) begin
      for (int d = -2; d <= 2; d++) c[8+16*r+d] += 256 * (2000 >> (d < 0 ? -d : d));
    end
    coarse_pixel(1'b0, lpix, c, ctx);
  endtask

  // Candidates with the probability of their bin: every bin carries a
  // different prob, so a candidate that took a neighbour's would show. Echoes
  // sit in the first and last bins, in odd and even bins, in an odd number of
  // bins, and one pixel has D = 0.
  task automatic prob_pixels();
    pix_ctx_t ctx = random_ctx();
    longint   c  [];
    prob_pattern = 1'b1;
    row_cfg[0].coarse_bins = 131;
    row_cfg[0].num_taps = 3;
    row_cfg[0].taps = '0;
    row_cfg[0].taps[0] = 1;
    row_cfg[0].taps[1] = 2;
    row_cfg[0].taps[2] = 1;
    row_cfg[0].k_thresh = 16'h0300;
    row_cfg[0].ambient_min_bins = 10;
    for (int p = 0; p < 6; p++) begin
      c = new[131];
      foreach (c[i]) c[i] = 256 * 2;
      c[0] += 256 * 400;
      c[130] += 256 * 300;
      for (int r = 0; r < 6; r++) c[10+19*r+(p+r)%2] += 256 * (500 + 100 * r + 37 * p);
      ctx.denom = (p == 5) ? 0 : SHOTS_W'(100 + p);
      coarse_pixel(1'b0, p, c, ctx);
      mode_checks++;
    end
  endtask

  // Fine windows of zoom entries with every ghost count from 0 to 8 and
  // every pattern of retroreflector bits, used windows or not
  task automatic retro_pixels();
    longint win_c[4][];
    for (int p = 0; p < 16; p++) begin
      pix_ctx_t ctx = random_ctx();
      int       lpix = p % PPB;
      zoom[1][lpix].ghosts = GHOST_CNT_W'(p % 9);
      for (int w = 0; w < 4; w++) begin
        zoom[1][lpix].windows[w].retro = p[w];
        zoom[1][lpix].windows[w].valid = ((p + w) % 3 != 0);
        win_c[w] = new[row_cfg[1].fine_bins];
      end
      for (int w = 0; w < 4; w++) scene(win_c[w], $urandom_range(0, 2), $urandom_range(0, 50));
      fine_pixel(1'b1, lpix, 4, row_cfg[1].fine_bins, win_c, ctx);
      mode_checks++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers and checkers
  // ---------------------------------------------------------------------------
  int cycles = 0;
  int resets = 0;
  bit take;
  int cand_checked = 0;
  int meas_checked = 0;
  int found_count = 0;
  int stall_cand = 0;
  int stall_meas = 0;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_item  = '0;
    in_ctx   = '0;
    random_cfg(0);
    random_cfg(1);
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
        zoom[parity][lpix].ambient = CBIN_W'($urandom_range(0, 256 * 60));
        zoom[parity][lpix].coarse_denom = ($urandom_range(0, 8) == 0) ? '0 :
            SHOTS_W'($urandom_range(1, 1024));
        if ($urandom_range(0, 20) == 0) zoom[parity][lpix].ambient = '1;
        for (int w = 0; w < 4; w++) begin
          tot_sum[0][lpix][w] = TOTSUM_W'($urandom);
          tot_sum[1][lpix][w] = TOTSUM_W'($urandom);
        end
      end
    end
    case (test_name)
      "edge":  edge_pixels();
      "flat":  for (int p = 0; p < 4; p++) flat_pixel(p);
      "dr3":   for (int p = 0; p < 4; p++) dr3_pixel(p);
      "empty": for (int p = 0; p < 4; p++) empty_pixel(p);
      "random", "reset": random_pixels(60);
      "prob":  prob_pixels();
      "retro": retro_pixels();
      default: $fatal(1, "no mode selected, +test=NAME expected");
    endcase
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    // valid is held until the item is taken, as the pile-up stage does
    while (stim_q.size() > 0) begin
      automatic stim_t st = stim_q[0];
      #0.1;
      if (test_name == "reset" && (cycles == 900 || cycles == 2000)) begin
        in_valid = 1'b0;
        rst_n    = 1'b0;
        stim_q.delete();
        exp_cand_q.delete();
        exp_meas_q.delete();
        repeat (3) begin
          @(posedge clk);
          #0.1;
          if (in_ready || cand_valid || meas_valid) $error("ready or valid during reset");
        end
        random_pixels(12);
        rst_n = 1'b1;
        resets++;
        st = stim_q[0];
      end
      if (!in_valid) in_valid = ($urandom_range(0, 5) != 0);
      in_item = st.item;
      in_ctx  = st.ctx;
      take    = in_valid && in_ready;
      @(posedge clk);
      #0.05;
      if (take) begin
        void'(stim_q.pop_front());
        in_valid = 1'b0;
      end
    end
    #0.1;
    in_valid = 1'b0;
  end

  always @(posedge clk) begin
    cycles++;
    if (rst_n) begin
      if (cand_valid && cand_ready) begin
        automatic coarse_result_t ex = exp_cand_q.pop_front();
        cand_checked++;
        if (cand !== ex) begin
          errors++;
          if (errors < 6) begin
            $error("coarse result %0d: ambient %0d, expected %0d, flags %p, expected %p",
                   cand_checked, cand.ambient, ex.ambient, cand.flags, ex.flags);
            for (int s = 0; s < NUM_CANDS; s++)
            $display(
                "  cand %0d: %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d",
                s,
                cand.cands[s].valid,
                cand.cands[s].bin,
                cand.cands[s].strength,
                cand.cands[s].prob,
                cand.cands[s].cap,
                ex.cands[s].valid,
                ex.cands[s].bin,
                ex.cands[s].strength,
                ex.cands[s].prob,
                ex.cands[s].cap
            );
          end
        end
      end
      if (meas_valid && meas_ready) begin
        automatic echo_meas_t ex = exp_meas_q.pop_front();
        meas_checked++;
        found_count += meas.found;
        if (meas !== ex) begin
          errors++;
          if (errors < 6) $error("measurement %0d: got %p, expected %p", meas_checked, meas, ex);
        end
      end
      if (cand_valid && !cand_ready) stall_cand++;
      if (meas_valid && !meas_ready) stall_meas++;
      // long stalls now and then, so that the results back up into the lane
      cand_ready <= ($urandom_range(0, 2) != 0) && ((cycles % 1500) > 400);
      meas_ready <= ($urandom_range(0, 2) != 0) && ((cycles % 1100) > 250);
      if (stim_q.size() == 0 && exp_cand_q.size() == 0 && exp_meas_q.size() == 0) begin
        $display("coarse %0d, windows %0d, found %0d, stalls %0d %0d, mode checks %0d, resets %0d",
                 cand_checked, meas_checked, found_count, stall_cand, stall_meas, mode_checks,
                 resets);
        $display("candidates: prob inside %0d, at the cap %0d, edge %0d, odd %0d",
                 prob_cands, cap_cands, edge_cands, odd_cands);
        $display("windows: retroreflector %0d, by ghost count %p", retro_windows, ghost_windows);
        if (test_name == "prob" && (prob_cands == 0 || cap_cands == 0 || edge_cands == 0
            || odd_cands == 0)) begin
          errors++;
          $error("a candidate case of the probability test not seen");
        end
        if (test_name == "retro") begin
          for (int k = 0; k <= 8; k++) begin
            if (ghost_windows[k] == 0) begin
              errors++;
              $error("no window with ghost count %0d", k);
            end
          end
          if (retro_windows == 0) begin
            errors++;
            $error("no window with the retroreflector bit");
          end
        end
        if (errors == 0 && cand_checked + meas_checked > 0) $display("TEST PASSED");
        else $error("TEST FAILED, %0d errors", errors);
        $finish;
      end
      if (cycles > 300000) begin
        $error("watchdog, %0d items, %0d results, %0d windows left", stim_q.size(),
               exp_cand_q.size(), exp_meas_q.size());
        $finish;
      end
    end
  end

  initial begin
    cand_ready = 1'b0;
    meas_ready = 1'b0;
  end

endmodule
