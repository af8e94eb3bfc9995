// =============================================================================
// tb_lane_model.sv : known answers and cross-check of the lane model
// =============================================================================

module tb_lane_model;

  import mlh_lane_model_pkg::*;

  localparam string CASE_FILE = "dv/tests/cases/lane_model_cases.txt";
  localparam string COINC_FILE = "dv/tests/cases/lane_model_coinc_cases.txt";
  localparam string GHOST_FILE = "dv/tests/cases/lane_model_ghost_cases.txt";

  int            errors;
  int            checks;
  string         test_name;
  mlh_lane_model model;

  // ===========================================================================
  // Checks
  // ===========================================================================
  function automatic void check(string what, longint expected, longint seen);
    checks++;
    if (expected == seen) return;
    errors++;
    if (errors <= 40) $error("%s: expected %0d, seen %0d", what, expected, seen);
  endfunction

  function automatic mlh_lane_cfg base_cfg();
    mlh_lane_cfg cfg;
    cfg                  = new();
    cfg.coarse_bins      = 128;
    cfg.coarse_width     = 1;
    cfg.fine_bins        = 32;
    cfg.fine_width       = 1;
    cfg.num_windows      = 4;
    cfg.coarse_dead_span = 1;
    cfg.fine_dead_span   = 1;
    cfg.ambient_min_bins = 32;
    cfg.min_signal       = 1;
    cfg.num_taps         = 3;
    cfg.taps             = '{1, 2, 1, 0, 0, 0, 0, 0};
    cfg.k_thresh         = 1024;
    return cfg;
  endfunction

  // zoom entry of one window at a given start, no coarse counts
  function automatic mlh_lane_coarse zoom_at(int start, int denom);
    mlh_lane_coarse zoom;
    zoom              = new();
    zoom.denom        = denom;
    zoom.win_valid[0] = 1'b1;
    zoom.win_start[0] = start;
    return zoom;
  endfunction

  function automatic bit [51:0] slot_of(int range_mm, int intensity, int width, int confidence,
                                        bit at_edge, bit clamped, bit saturated);
    return {19'(range_mm), 16'(intensity), 6'(width), 8'(confidence), at_edge, clamped, saturated};
  endfunction

  // ===========================================================================
  // Directed cases, expected values worked from the spec's formulas
  // ===========================================================================
  // One spike with no pile-up corrects to h x 256 (with D = 100 the bin after
  // it would clamp). Bin 0 is a zero-strength
  // maximum, kept because a zero ambient gives a zero threshold.
  task automatic case_spike();
    mlh_lane_cfg    cfg;
    mlh_lane_coarse coarse;
    mlh_lane_record record;
    int             hist     [LM_COARSE_BINS];
    int             fine_hist[    LM_WINDOWS] [LM_FINE_BINS];
    int             tot      [    LM_WINDOWS];
    cfg      = base_cfg();
    hist     = '{default: 0};
    hist[40] = 100;
    coarse   = model.coarse(cfg, hist, 1000, 8'h00);
    check("spike cbin 40", 25600, coarse.cbin[40]);
    check("spike filt 39", 25600, coarse.filt[39]);
    check("spike filt 40", 51200, coarse.filt[40]);
    check("spike held", 2, coarse.held);
    check("spike cand 0 bin", 40, coarse.cand_bin[0]);
    check("spike cand 0 strength", 51200, coarse.cand_strength[0]);
    check("spike cand 1 bin", 0, coarse.cand_bin[1]);
    check("spike cand 1 valid", 1, coarse.cand_valid[1]);
    check("spike ambient", 0, coarse.ambient);
    check("spike threshold", 0, coarse.threshold);
    check("spike flags", 0, coarse.flags);
    check("spike prob 40", 6553, coarse.prob[40]);
    check("spike cap 40", 0, coarse.cap[40]);
    check("spike cand 0 prob", 6553, coarse.cand_prob[0]);
    check("spike cand 0 cap", 0, coarse.cand_cap[0]);
    check("spike cand 1 prob", 0, coarse.cand_prob[1]);
    check("spike cand 2 prob", 0, coarse.cand_prob[2]);
    check("spike cand 2 cap", 0, coarse.cand_cap[2]);
    check("spike window 0 start", 1264, coarse.win_start[0]);
    check("spike window 1 valid", 1, coarse.win_valid[1]);
    check("spike window 1 start", 0, coarse.win_start[1]);
    check("spike window 2 valid", 0, coarse.win_valid[2]);

    fine_hist        = '{default: 0};
    fine_hist[0][10] = 50;
    tot              = '{1000, 0, 0, 0};
    record           = model.fine(cfg, coarse, fine_hist, tot, 100, 8'h00);
    check("spike fine cbin 10", 12800, record.window[0].cbin[10]);
    check("spike fine peak", 10, record.window[0].peak_bin);
    check("spike fine time", 328960, record.window[0].time_q8);
    check("spike echoes", 1, record.echoes);
    check("spike slot 0", slot_of(12039, 32, 1, 114, 0, 0, 0), record.slot[0]);
    check("spike empty window found", 0, record.window[1].found);
    check("spike slot 1", 0, record.slot[1]);
    check("spike record flags", 0, record.flags);
  endtask

  // A zero denominator in the coarse pass, then in the fine pass only
  task automatic case_no_denom();
    mlh_lane_cfg    cfg;
    mlh_lane_coarse coarse;
    mlh_lane_record record;
    int             hist     [LM_COARSE_BINS];
    int             fine_hist[    LM_WINDOWS] [LM_FINE_BINS];
    int             tot      [    LM_WINDOWS];
    cfg              = base_cfg();
    hist             = '{default: 0};
    hist[40]         = 100;
    fine_hist        = '{default: 0};
    fine_hist[0][10] = 50;
    tot              = '{0, 0, 0, 0};

    coarse           = model.coarse(cfg, hist, 0, 8'hFF);
    check("coarse D=0 flags", 8'h9E, coarse.flags);
    check("coarse D=0 event", 1, coarse.no_denom_event);
    check("coarse D=0 ambient", 0, coarse.ambient);
    check("coarse D=0 cbin", 0, coarse.cbin[40]);
    hist[41] = 4095;
    coarse   = model.coarse(cfg, hist, 0, 8'hFF);
    check("coarse D=0 prob", 0, coarse.prob[41]);
    check("coarse D=0 cap of a full bin", 0, coarse.cap[41]);
    hist[41] = 0;
    coarse   = model.coarse(cfg, hist, 0, 8'hFF);
    for (int j = 0; j < LM_CANDS; j++)
      check($sformatf("coarse D=0 cand %0d", j), 0, coarse.cand_valid[j]);
    for (int w = 0; w < LM_WINDOWS; w++)
      check($sformatf("coarse D=0 window %0d", w), 0, coarse.win_valid[w]);
    record = model.fine(cfg, coarse, fine_hist, tot, 100, 8'h00);
    check("coarse D=0 echoes", 0, record.echoes);
    check("coarse D=0 record flags", 8'h9E, record.flags);
    check("coarse D=0 fine event", 0, record.no_denom_event);

    coarse = model.coarse(cfg, hist, 1000, 8'h00);
    record = model.fine(cfg, coarse, fine_hist, tot, 0, 8'h00);
    check("fine D=0 echoes", 0, record.echoes);
    check("fine D=0 slot", 0, record.slot[0]);
    check("fine D=0 flags", 8'h80, record.flags);
    check("fine D=0 event", 1, record.no_denom_event);
    check("fine D=0 cbin", 0, record.window[0].cbin[10]);
  endtask

  // One shot and one SPAD, so the second bin's live count goes below one
  task automatic case_live_clamp();
    mlh_lane_cfg    cfg;
    mlh_lane_coarse coarse;
    int             hist   [LM_COARSE_BINS];
    cfg                  = base_cfg();
    cfg.coarse_dead_span = 0;
    hist                 = '{default: 0};
    hist[10]             = 3;
    hist[11]             = 5;
    coarse               = model.coarse(cfg, hist, 1, 8'hFF);
    check("clamp cbin 10", 768, coarse.cbin[10]);
    check("clamp cbin 11", 1280, coarse.cbin[11]);
    check("clamp flags", 8'h5E, coarse.flags);

    // a live count of one gives 2^16 x h, capped; a clamped empty bin is at the cap
    check("clamp prob 9", 0, coarse.prob[9]);
    check("clamp cap 9", 0, coarse.cap[9]);
    check("clamp prob 10", 65535, coarse.prob[10]);
    check("clamp cap 10", 1, coarse.cap[10]);
    check("clamp prob 11", 65535, coarse.prob[11]);
    check("clamp cap 11", 1, coarse.cap[11]);
    check("clamp prob 12", 0, coarse.prob[12]);
    check("clamp cap 12", 1, coarse.cap[12]);
    check("clamp cand 0 bin", 11, coarse.cand_bin[0]);
    check("clamp cand 0 cap", 1, coarse.cand_cap[0]);
    check("clamp cand 0 lambda", 2838, coarse.cand_lambda[0]);

    // a full bin is at the cap with a small probability, and one count short is not
    cfg.coarse_spads_log2 = 4;
    cfg.coarse_dead_span  = 1;
    hist                  = '{default: 0};
    hist[30]              = 4095;
    hist[60]              = 4094;
    coarse                = model.coarse(cfg, hist, 1000, 8'h00);
    check("full bin prob", 16773, coarse.prob[30]);
    check("full bin cap", 1, coarse.cap[30]);
    check("full bin cand 0 cap", 1, coarse.cand_cap[0]);
    check("full bin less one prob", 16769, coarse.prob[60]);
    check("full bin less one cap", 0, coarse.cap[60]);
  endtask

  // Three equal corrected bins. At bin 0 the padding makes the parabola
  // denominator zero and the centroid is used; inside the window the first
  // plateau bin is the peak and the vertex is half a bin later.
  task automatic case_plateau();
    mlh_lane_cfg    cfg;
    mlh_lane_record record;
    int             fine_hist[LM_WINDOWS] [LM_FINE_BINS];
    int             tot      [LM_WINDOWS];
    cfg                 = base_cfg();
    cfg.num_taps        = 1;
    cfg.taps            = '{1, 0, 0, 0, 0, 0, 0, 0};
    cfg.fine_dead_span  = 0;
    cfg.interp_parabola = 1'b1;
    tot                 = '{0, 0, 0, 0};

    fine_hist           = '{default: 0};
    fine_hist[0][0]     = 100;
    fine_hist[0][1]     = 90;
    fine_hist[0][2]     = 81;
    record              = model.fine(cfg, zoom_at(0, 1000), fine_hist, tot, 1000, 8'h00);
    check("plateau edge cbin 0", 25600, record.window[0].cbin[0]);
    check("plateau edge cbin 1", 25600, record.window[0].cbin[1]);
    check("plateau edge cbin 2", 25600, record.window[0].cbin[2]);
    check("plateau edge peak", 0, record.window[0].peak_bin);
    check("plateau edge offset", 0, record.window[0].offset);
    check("plateau edge slot", slot_of(9, 6, 3, 160, 1, 0, 0), record.slot[0]);

    fine_hist        = '{default: 0};
    fine_hist[0][10] = 100;
    fine_hist[0][11] = 90;
    fine_hist[0][12] = 81;
    record           = model.fine(cfg, zoom_at(0, 1000), fine_hist, tot, 1000, 8'h00);
    check("plateau peak", 10, record.window[0].peak_bin);
    check("plateau offset", 128, record.window[0].offset);
    check("plateau time", 5632, record.window[0].time_q8);
    check("plateau range", 206, record.window[0].range_mm);
  endtask

  // Echoes in the first and last coarse bins and fine bins
  task automatic case_edges();
    mlh_lane_cfg    cfg;
    mlh_lane_coarse coarse;
    mlh_lane_record record;
    int             hist     [LM_COARSE_BINS];
    int             fine_hist[    LM_WINDOWS] [LM_FINE_BINS];
    int             tot      [    LM_WINDOWS];
    cfg       = base_cfg();
    hist      = '{default: 0};
    hist[0]   = 100;
    hist[127] = 60;
    coarse    = model.coarse(cfg, hist, 100, 8'h00);
    check("edge held", 2, coarse.held);
    check("edge cand 0 bin", 0, coarse.cand_bin[0]);
    check("edge cand 0 strength", 76800, coarse.cand_strength[0]);
    check("edge cand 1 bin", 127, coarse.cand_bin[1]);
    check("edge cand 1 strength", 46080, coarse.cand_strength[1]);
    check("edge window 0 start", 0, coarse.win_start[0]);
    check("edge window 1 valid", 1, coarse.win_valid[1]);
    check("edge window 1 start", 4032, coarse.win_start[1]);

    fine_hist        = '{default: 0};
    fine_hist[0][0]  = 30;
    fine_hist[1][31] = 40;
    tot              = '{0, 0, 0, 0};
    record           = model.fine(cfg, coarse, fine_hist, tot, 100, 8'h00);
    check("edge echoes", 2, record.echoes);
    check("edge first bin peak", 0, record.window[0].peak_bin);
    check("edge first bin at_edge", 1, record.window[0].at_edge);
    check("edge last bin peak", 31, record.window[1].peak_bin);
    check("edge last bin at_edge", 1, record.window[1].at_edge);
    check("edge last bin y_peak", 30720, record.window[1].y_peak);
    check("edge last bin time", 1048320, record.window[1].time_q8);
    check("edge last bin range", 38364, record.window[1].range_mm);
    check("edge slot 1 edge bit", 1, record.slot[1][2]);
  endtask

  // A flat return: the only maximum stays under the threshold
  task automatic case_no_candidates();
    mlh_lane_cfg    cfg;
    mlh_lane_coarse coarse;
    mlh_lane_record record;
    int             hist     [LM_COARSE_BINS];
    int             fine_hist[    LM_WINDOWS] [LM_FINE_BINS];
    int             tot      [    LM_WINDOWS];
    cfg                   = base_cfg();
    cfg.coarse_spads_log2 = 4;
    hist                  = '{default: 0};
    for (int i = 0; i < 128; i++) hist[i] = 10;
    coarse = model.coarse(cfg, hist, 1000, 8'h00);
    check("flat cbin 0", 2560, coarse.cbin[0]);
    check("flat held", 1, coarse.held);
    check("flat cand 0 valid", 0, coarse.cand_valid[0]);
    for (int w = 0; w < LM_WINDOWS; w++)
      check($sformatf("flat window %0d", w), 0, coarse.win_valid[w]);
    fine_hist = '{default: 0};
    tot       = '{0, 0, 0, 0};
    record    = model.fine(cfg, coarse, fine_hist, tot, 1000, 8'h00);
    check("flat echoes", 0, record.echoes);
  endtask

  // Ten spikes, of which the eight strongest are kept in order
  task automatic case_eight();
    mlh_lane_cfg    cfg;
    mlh_lane_coarse coarse;
    int             hist   [LM_COARSE_BINS];
    cfg  = base_cfg();
    hist = '{default: 0};
    for (int s = 1; s <= 10; s++) hist[10*s] = 10 * s;
    coarse = model.coarse(cfg, hist, 1000, 8'h00);
    check("eight held", 8, coarse.held);
    check("eight ambient", 73, coarse.ambient);
    check("eight threshold", 1628, coarse.threshold);
    for (int j = 0; j < LM_CANDS; j++) begin
      check($sformatf("eight cand %0d bin", j), 100 - 10 * j, coarse.cand_bin[j]);
      check($sformatf("eight cand %0d strength", j), 2 * 256 * (100 - 10 * j),
            coarse.cand_strength[j]);
      check($sformatf("eight cand %0d valid", j), 1, coarse.cand_valid[j]);
    end
    check("eight windows", 4, coarse.win_valid.sum() with (int'(item)));
  endtask

  // Two maxima closer than the template: the stronger one is kept
  task automatic case_suppression();
    mlh_lane_cfg    cfg;
    mlh_lane_coarse coarse;
    int             hist   [LM_COARSE_BINS];
    cfg      = base_cfg();
    cfg.taps = '{0, 1, 0, 0, 0, 0, 0, 0};
    hist     = '{default: 0};
    hist[40] = 100;
    hist[42] = 120;
    coarse   = model.coarse(cfg, hist, 1000, 8'h00);
    check("suppress later held", 2, coarse.held);
    check("suppress later bin", 42, coarse.cand_bin[0]);
    hist[40] = 120;
    hist[42] = 100;
    coarse   = model.coarse(cfg, hist, 1000, 8'h00);
    check("suppress earlier held", 2, coarse.held);
    check("suppress earlier bin", 40, coarse.cand_bin[0]);
    check("suppress earlier strength", 30720, coarse.cand_strength[0]);
  endtask

  // Range and intensity saturation, and a negative time after walk
  task automatic case_saturation();
    mlh_lane_cfg    cfg;
    mlh_lane_echo   echo;
    mlh_lane_record record;
    int             fine_hist[LM_WINDOWS] [LM_FINE_BINS];
    int             tot      [LM_WINDOWS];
    cfg = base_cfg();

    // beyond any legal window start, so only the estimator itself is tried
    echo = new();
    echo.found = 1'b1;
    echo.peak_bin = 10;
    echo.cen_den = 256;
    cfg.fine_width = 3;
    model.range_of(cfg, echo, 60000, 100);
    check("range saturated", 1, echo.saturated);
    check("range value", (1 << 19) - 1, echo.range_mm);

    cfg                 = base_cfg();
    cfg.fine_spads_log2 = 4;
    fine_hist           = '{default: 0};
    fine_hist[0][10]    = 4000;
    tot                 = '{0, 0, 0, 0};
    record              = model.fine(cfg, zoom_at(0, 1), fine_hist, tot, 1, 8'h00);
    check("intensity cbin", 1024000, record.window[0].cbin[10]);
    check("intensity value", 65535, record.window[0].intensity);
    check("intensity saturated", 1, record.window[0].saturated);
    check("intensity slot bit", 1, record.slot[0][0]);

    cfg.walk         = '{default: 32767};
    fine_hist[0][10] = 0;
    fine_hist[0][0]  = 50;
    tot              = '{50 * 63, 0, 0, 0};
    record           = model.fine(cfg, zoom_at(0, 100), fine_hist, tot, 100, 8'h00);
    check("walk clamped", 1, record.window[0].clamped);
    check("walk time", 0, record.window[0].time_q8);
    check("walk range", 0, record.window[0].range_mm);
    check("walk slot bit", 1, record.slot[0][1]);
  endtask

  // The fine seed of the pile-up section's worked example
  task automatic case_seed_example();
    mlh_lane_cfg    cfg;
    mlh_lane_coarse coarse;
    mlh_lane_record record;
    int             fine_hist[LM_WINDOWS] [LM_FINE_BINS];
    int             tot      [LM_WINDOWS];
    cfg                = base_cfg();
    cfg.coarse_bins    = 512;
    cfg.coarse_width   = 0;
    cfg.fine_bins      = 64;
    cfg.fine_width     = 1;
    cfg.fine_dead_span = 64;
    coarse             = zoom_at(3200, 1000);
    coarse.raw[192]    = 600;
    for (int i = 0; i < LM_COARSE_BINS; i++) coarse.prefix[i+1] = coarse.prefix[i] + coarse.raw[i];
    fine_hist = '{default: 0};
    tot       = '{0, 0, 0, 0};
    record    = model.fine(cfg, coarse, fine_hist, tot, 1000, 8'h00);
    check("seed example e_0", 600 * 256, record.window[0].seed[0]);
    check("seed example e_1", 525 * 256, record.window[0].seed[1]);
    for (int i = 2; i < 8; i++)
      check($sformatf("seed example e_%0d", i), (600 - 75 * i) * 256, record.window[0].seed[i]);
    check("seed example e_8", 0, record.window[0].seed[8]);
    check("seed example e_63", 0, record.window[0].seed[63]);
  endtask

  // Seeds with a fraction of a count. The window starts 3 steps into coarse
  // bin 200, so e_0 is 7 x 5/16 + 5 x 3/16 = 3.125 counts and e_1 is 2.6875.
  task automatic case_seed_fraction();
    mlh_lane_cfg    cfg;
    mlh_lane_coarse coarse;
    mlh_lane_record record;
    int             fine_hist[    LM_WINDOWS] [LM_FINE_BINS];
    int             tot      [    LM_WINDOWS];
    int             h        [LM_COARSE_BINS];
    longint         sigma    [LM_COARSE_BINS];
    longint         c        [LM_COARSE_BINS];
    longint         dead     [LM_COARSE_BINS];
    cfg                 = base_cfg();
    cfg.coarse_bins     = 512;
    cfg.coarse_width    = 0;
    cfg.fine_width      = 0;
    cfg.fine_dead_span  = 8;
    cfg.fine_spads_log2 = 0;
    coarse              = zoom_at(3203, 16);
    coarse.raw[199]     = 7;
    coarse.raw[200]     = 5;
    for (int i = 0; i < LM_COARSE_BINS; i++) coarse.prefix[i+1] = coarse.prefix[i] + coarse.raw[i];
    fine_hist       = '{default: 0};
    fine_hist[0][0] = 4;
    fine_hist[0][1] = 2;
    tot             = '{0, 0, 0, 0};
    record          = model.fine(cfg, coarse, fine_hist, tot, 16, 8'h00);
    check("fraction e_0", 800, record.window[0].seed[0]);
    check("fraction e_1", 688, record.window[0].seed[1]);
    check("fraction e_8", 0, record.window[0].seed[8]);
    check("fraction c_0, live 3296/256", 1272, record.window[0].cbin[0]);
    check("fraction c_1, live 2384/256", 879, record.window[0].cbin[1]);

    // probabilities, and 16 SPADs where the live count is cut to 16 bits
    h        = '{default: 0};
    h[0]     = 4;
    h[1]     = 2;
    sigma    = '{default: 0};
    sigma[0] = 800;
    sigma[1] = 688;
    void'(model.correct(32, 16, 0, 8, sigma, h, c, dead));
    check("fraction prob 0", 20360, model.prob_of[0]);
    check("fraction prob 1", 14074, model.prob_of[1]);
    h[0] = 100;
    h[1] = 90;
    void'(model.correct(32, 1000, 4, 8, sigma, h, c, dead));
    check("fraction c_0, live 4095200/256", 25605, c[0]);
    check("fraction c_1, live 4069712/256", 23188, c[1]);
    check("fraction prob 0, 16 SPADs", 409, model.prob_of[0]);
    check("fraction prob 1, 16 SPADs", 371, model.prob_of[1]);
  endtask

  // coarse example of the filtered-row rule, 300 bins of 2 ns, one SPAD
  task automatic case_coinc_example();
    mlh_lane_cfg    cfg;
    mlh_lane_coarse coarse;
    int             hist   [LM_COARSE_BINS];
    cfg                   = base_cfg();
    cfg.coarse_bins       = 300;
    cfg.coarse_width      = 1;
    cfg.coarse_spads_log2 = 0;
    cfg.coarse_dead_span  = 16;
    cfg.coinc_en          = 1'b1;
    cfg.coinc_min         = 1;
    hist                  = '{default: 0};
    hist[0]               = 200;
    hist[5]               = 50;
    hist[19]              = 150;
    hist[20]              = 50;
    check("filtered density", 655360, lm_reject_density(cfg, 3000));
    check("filtered a_20", 160 * 256, lm_reject_term(cfg, 655360, 16 << 5));
    check("filtered a_5", 50 * 256, lm_reject_term(cfg, 655360, 5 << 5));
    check("filtered fine a_i", 40 * 256, lm_reject_term(cfg, 655360, 128));
    coarse = model.coarse(cfg, hist, 1000, 8'h00, 1, 3000);
    check("filtered c_20, power 1", 31250, coarse.cbin[20]);
    check("filtered c_5, power 1", 22754, coarse.cbin[5]);
    check("filtered prob 20, live 640", 5120, coarse.prob[20]);
    check("filtered prob 5, live 750", 4369, coarse.prob[5]);
    cfg.coinc_min = 2;
    coarse = model.coarse(cfg, hist, 1000, 8'h00, 1, 3000);
    check("filtered c_20, power 2", 48828, coarse.cbin[20]);
    check("filtered prob 20 without the neighbor fraction", 5120, coarse.prob[20]);
    coarse = model.coarse(cfg, hist, 1000, 8'h00, 127, 3000);
    check("filtered c_20, row end", 31250, coarse.cbin[20]);
    cfg.coinc_en = 1'b0;
    coarse = model.coarse(cfg, hist, 1000, 8'h00, 1, 3000);
    check("unfiltered c_20", 16000, coarse.cbin[20]);
    check("unfiltered prob 20, live 800", 4096, coarse.prob[20]);
  endtask

  // ===========================================================================
  // Cases of the generated file, expected values from the Python twin
  // ===========================================================================
  task automatic run_file(string path, bit coinc);
    int             fd;
    int             cases;
    int             done;
    string          word;
    string          line;
    mlh_lane_cfg    cfg;
    mlh_lane_coarse coarse;
    mlh_lane_record record;
    int             echoes;
    int             id;
    int             denom;
    int             value;
    int             flags;
    longint         wide;
    int             hist       [LM_COARSE_BINS];
    int             fine_hist  [    LM_WINDOWS] [LM_FINE_BINS];
    int             tot        [    LM_WINDOWS];
    int             fine_denom;
    int             fine_flags;
    int             pixel;
    int             reject;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      errors++;
      $error("cannot open %s", path);
      return;
    end
    void'($fgets(line, fd));
    void'($fscanf(fd, "%s %d", word, cases));
    if (word != "cases" || cases <= 0) begin
      errors++;
      $error("%s: no case count", path);
      return;
    end
    done = 0;
    for (int n = 0; n < cases; n++) begin
      cfg = new();
      if ($fscanf(fd, "%s %d %d", word, id, echoes) != 3 || word != "case") break;
      model = new(echoes);
      void'($fscanf(
          fd,
          "%d %d %d %d %d",
          cfg.coarse_bins,
          cfg.coarse_width,
          cfg.fine_bins,
          cfg.fine_width,
          cfg.num_windows
      ));
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d",
          cfg.coarse_spads_log2,
          cfg.fine_spads_log2,
          cfg.coarse_dead_span,
          cfg.fine_dead_span,
          cfg.ambient_min_bins,
          cfg.min_signal
      ));
      void'($fscanf(fd, "%d %d %d", cfg.num_taps, cfg.k_thresh, value));
      cfg.interp_parabola = value[0];
      void'($fscanf(fd, "%s", word));
      for (int k = 0; k < LM_TAPS; k++) void'($fscanf(fd, "%d", cfg.taps[k]));
      void'($fscanf(fd, "%s", word));
      for (int k = 0; k < LM_WALK; k++) void'($fscanf(fd, "%d", cfg.walk[k]));
      pixel  = 1;
      reject = 0;
      if (coinc) begin
        void'($fscanf(fd, "%s %d %d %d %d", word, cfg.coinc_min, cfg.num_pixels, pixel, reject));
        cfg.coinc_en = 1'b1;
      end

      hist = '{default: 0};
      void'($fscanf(fd, "%s %d %d", word, denom, flags));
      for (int i = 0; i < cfg.coarse_bins; i++) void'($fscanf(fd, "%d", hist[i]));
      void'($fscanf(fd, "%s %d %d", word, fine_denom, fine_flags));
      for (int w = 0; w < LM_WINDOWS; w++) begin
        void'($fscanf(fd, "%s %d", word, tot[w]));
        for (int i = 0; i < LM_FINE_BINS; i++) void'($fscanf(fd, "%d", fine_hist[w][i]));
      end

      coarse = model.coarse(cfg, hist, denom, 8'(flags), pixel, reject);
      record = model.fine(cfg, coarse, fine_hist, tot, fine_denom, 8'(fine_flags));

      void'($fscanf(fd, "%s", word));
      void'($fscanf(fd, "%d", wide));
      check($sformatf("case %0d ambient", id), wide, coarse.ambient);
      void'($fscanf(fd, "%d", wide));
      check($sformatf("case %0d threshold", id), wide, coarse.threshold);
      void'($fscanf(fd, "%d", value));
      check($sformatf("case %0d coarse flags", id), value, coarse.flags);
      void'($fscanf(fd, "%d", value));
      check($sformatf("case %0d valid candidates", id), value,
            coarse.cand_valid.sum() with (int'(item)));
      for (int j = 0; j < LM_CANDS; j++) begin
        void'($fscanf(fd, "%d", value));
        check($sformatf("case %0d cand %0d bin", id, j), value, coarse.cand_bin[j]);
        void'($fscanf(fd, "%d", wide));
        check($sformatf("case %0d cand %0d strength", id, j), wide, coarse.cand_strength[j]);
      end
      void'($fscanf(fd, "%s", word));
      if (word != "expect_prob") begin
        errors++;
        $error("%s: case %0d has no detection probabilities", path, id);
        break;
      end
      for (int j = 0; j < LM_CANDS; j++) begin
        void'($fscanf(fd, "%d", value));
        check($sformatf("case %0d cand %0d prob", id, j), value, coarse.cand_prob[j]);
        void'($fscanf(fd, "%d", value));
        check($sformatf("case %0d cand %0d cap", id, j), value, coarse.cand_cap[j]);
        void'($fscanf(fd, "%d", value));
        check($sformatf("case %0d cand %0d lambda", id, j), value, coarse.cand_lambda[j]);
      end
      void'($fscanf(fd, "%s", word));
      for (int w = 0; w < LM_WINDOWS; w++) begin
        void'($fscanf(fd, "%d", value));
        check($sformatf("case %0d window %0d valid", id, w), value, coarse.win_valid[w]);
        void'($fscanf(fd, "%d", value));
        check($sformatf("case %0d window %0d start", id, w), value, coarse.win_start[w]);
      end
      void'($fscanf(fd, "%s", word));
      void'($fscanf(fd, "%d", value));
      check($sformatf("case %0d echoes", id), value, record.echoes);
      void'($fscanf(fd, "%d", value));
      check($sformatf("case %0d record ambient", id), value, record.ambient);
      void'($fscanf(fd, "%d", value));
      check($sformatf("case %0d record flags", id), value, record.flags);
      for (int s = 0; s < LM_WINDOWS; s++) begin
        void'($fscanf(fd, "%d", wide));
        check($sformatf("case %0d slot %0d", id, s), wide, longint'(record.slot[s]));
      end
      for (int w = 0; w < LM_WINDOWS; w++) begin
        mlh_lane_echo echo;
        echo = record.window[w];
        void'($fscanf(fd, "%s", word));
        void'($fscanf(fd, "%d", value));
        if (w >= cfg.num_windows) begin
          for (int k = 0; k < 7; k++) void'($fscanf(fd, "%d", wide));
          continue;
        end
        check($sformatf("case %0d window %0d found", id, w), value, echo.found);
        void'($fscanf(fd, "%d", value));
        check($sformatf("case %0d window %0d peak", id, w), value, echo.peak_bin);
        void'($fscanf(fd, "%d", value));
        check($sformatf("case %0d window %0d offset", id, w), value, echo.offset);
        void'($fscanf(fd, "%d", wide));
        check($sformatf("case %0d window %0d time", id, w), wide, echo.time_q8);
        void'($fscanf(fd, "%d", wide));
        check($sformatf("case %0d window %0d cen_num", id, w), wide, echo.cen_num);
        void'($fscanf(fd, "%d", wide));
        check($sformatf("case %0d window %0d cen_den", id, w), wide, echo.cen_den);
        void'($fscanf(fd, "%d", value));
        check($sformatf("case %0d window %0d width", id, w), value, echo.width);
        void'($fscanf(fd, "%d", value));
        check($sformatf("case %0d window %0d flags", id, w), value, echo.flags);
      end
      void'($fscanf(fd, "%s", word));
      if (word != "end") begin
        errors++;
        $error("%s: case %0d does not end where expected", path, id);
        break;
      end
      done++;
    end
    $fclose(fd);
    check("cases read", cases, done);
    $display("lane model: %0d generated cases of %s, %0d checks", done, path, checks);
  endtask

  // ===========================================================================
  // Ghost decisions of the generated rows
  // ===========================================================================
  task automatic run_ghost_file(string path);
    int             fd;
    int             cases;
    int             done;
    int             ghosts;
    string          word;
    string          line;
    mlh_lane_cfg    cfg;
    mlh_lane_coarse pix            [];
    int             id;
    int             pixels;
    int             echoes;
    int             value;
    int             expected_ghosts[];
    string          expected_bits  [];
    int             expected_lambda[] [  LM_CANDS];
    int             expected_valid [] [LM_WINDOWS];
    int             expected_start [] [LM_WINDOWS];
    int             expected_retro [] [LM_WINDOWS];

    fd = $fopen(path, "r");
    if (fd == 0) begin
      errors++;
      $error("cannot open %s", path);
      return;
    end
    void'($fgets(line, fd));
    void'($fscanf(fd, "%s %d", word, cases));
    if (word != "cases" || cases <= 0) begin
      errors++;
      $error("%s: no case count", path);
      return;
    end
    done   = 0;
    ghosts = 0;
    for (int n = 0; n < cases; n++) begin
      cfg = new();
      if ($fscanf(fd, "%s %d %d", word, id, pixels) != 3 || word != "case") break;
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d",
          cfg.coarse_bins,
          cfg.coarse_width,
          cfg.fine_bins,
          cfg.fine_width,
          cfg.num_windows,
          echoes
      ));
      void'($fscanf(fd, "%d", value));
      cfg.ghost_en = value[0];
      void'($fscanf(fd, "%d %d %d %d", cfg.ghost_thresh, cfg.ghost_ratio, cfg.ghost_span,
                    cfg.ghost_tol));
      cfg.num_pixels  = pixels;
      model           = new(echoes);
      pix             = new[pixels];
      expected_ghosts = new[pixels];
      expected_bits   = new[pixels];
      expected_lambda = new[pixels];
      expected_valid  = new[pixels];
      expected_start  = new[pixels];
      expected_retro  = new[pixels];
      for (int p = 0; p < pixels; p++) begin
        pix[p] = new();
        void'($fscanf(fd, "%s %d %d", word, value, pix[p].denom));
        for (int j = 0; j < LM_CANDS; j++) begin
          void'($fscanf(fd, "%d", value));
          pix[p].cand_valid[j] = value[0];
          void'($fscanf(fd, "%d %d %d", pix[p].cand_bin[j], pix[p].cand_prob[j], value));
          pix[p].cand_cap[j]    = value[0];
          pix[p].cand_lambda[j] = pix[p].cand_valid[j] ? lm_lambda(pix[p].cand_prob[j]) : 0;
        end
        void'($fscanf(fd, "%s %d %s", word, expected_ghosts[p], expected_bits[p]));
        if (word != "expect") break;
        for (int j = 0; j < LM_CANDS; j++) void'($fscanf(fd, "%d", expected_lambda[p][j]));
        for (int w = 0; w < LM_WINDOWS; w++)
        void'($fscanf(
            fd, "%d %d %d", expected_valid[p][w], expected_start[p][w], expected_retro[p][w]
        ));
      end
      if (word != "expect") begin
        errors++;
        $error("%s: row %0d has no expected decision", path, id);
        break;
      end

      model.ghost_row(cfg, pix);
      foreach (pix[p]) begin
        string seen;
        seen = "";
        for (int j = 0; j < LM_CANDS; j++) begin
          seen = {seen, pix[p].cand_retro[j] ? "1" : "0", pix[p].cand_source[j] ? "1" : "0",
                  pix[p].cand_ghost[j] ? "1" : "0"};
          check($sformatf("row %0d pixel %0d cand %0d lambda", id, p, j), expected_lambda[p][j],
                pix[p].cand_lambda[j]);
        end
        checks++;
        if (seen != expected_bits[p]) begin
          errors++;
          if (errors <= 40)
            $error("row %0d pixel %0d retro, source and ghost bits %s, %s expected", id, p, seen,
                   expected_bits[p]);
        end
        check($sformatf("row %0d pixel %0d ghost count", id, p), expected_ghosts[p], pix[p].ghosts);
        for (int w = 0; w < LM_WINDOWS; w++) begin
          check($sformatf("row %0d pixel %0d window %0d valid", id, p, w), expected_valid[p][w],
                pix[p].win_valid[w]);
          check($sformatf("row %0d pixel %0d window %0d start", id, p, w), expected_start[p][w],
                pix[p].win_start[w]);
          check($sformatf("row %0d pixel %0d window %0d retro", id, p, w), expected_retro[p][w],
                pix[p].win_retro[w]);
        end
        ghosts += pix[p].ghosts;
      end
      void'($fscanf(fd, "%s", word));
      if (word != "end") begin
        errors++;
        $error("%s: row %0d does not end where expected", path, id);
        break;
      end
      done++;
    end
    $fclose(fd);
    check("rows read", cases, done);
    $display("lane model: %0d generated ghost rows of %s, %0d ghosts, %0d checks", done, path,
             ghosts, checks);
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    int code;
    errors = 0;
    checks = 0;
    void'($value$plusargs("test=%s", test_name));
    case (test_name)
      "cases": begin
        run_file(CASE_FILE, 1'b0);
      end
      "coinc_cases": begin
        run_file(COINC_FILE, 1'b1);
      end
      "ghost_cases": begin
        run_ghost_file(GHOST_FILE);
      end
      "directed": begin
        model = new(4);
        case_spike();
        case_no_denom();
        case_live_clamp();
        case_plateau();
        case_edges();
        case_no_candidates();
        case_eight();
        case_suppression();
        case_saturation();
        case_seed_example();
        case_seed_fraction();
        case_coinc_example();
        $display("lane model: %0d directed checks", checks);

        // the Python twin's own check against exact quotients
        code = $system("python3 dv/model/lane_fixed.py --selftest");
        check("integer twin self-test exit code", 0, code);
      end
      default: $fatal(1, "no case selected, +test=NAME expected");
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
