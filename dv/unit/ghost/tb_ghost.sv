// =============================================================================
// tb_ghost.sv : ghost stage against a reference of its rule
// =============================================================================

module tb_ghost;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

`ifdef GH_SMALL
  localparam int NUM_PIXELS = 32;
`else
  localparam int NUM_PIXELS = 128;
`endif
  localparam int PIX_PER_BANK = NUM_PIXELS / NUM_BANKS;
  localparam int LAST_LIMIT = 32;
  localparam int WATCHDOG = 2000000;

  logic                           clk = 1'b0;
  logic                           rst_n;
  row_cfg_t       [          1:0] row_cfg;
  logic           [NUM_BANKS-1:0] cand_valid;
  coarse_result_t [NUM_BANKS-1:0] cand;
  logic           [NUM_BANKS-1:0] cand_ready;
  logic                           out_valid;
  zoom_result_t                   out_result;
  logic                           stats_clear;
  logic           [  STATS_W-1:0] stat_ghosts;

  always #1 clk = ~clk;

  mlh_ghost #(
    .NUM_PIXELS   (NUM_PIXELS),
    .PIX_PER_BANK (PIX_PER_BANK)
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_row_cfg     (row_cfg),
    .i_cand_valid  (cand_valid),
    .i_cand        (cand),
    .o_cand_ready  (cand_ready),
    .o_valid       (out_valid),
    .o_result      (out_result),
    .i_stats_clear (stats_clear),
    .o_stat_ghosts (stat_ghosts)
  );

  // ---------------------------------------------------------------------------
  // Photon estimate, tables from the natural logarithm
  // ---------------------------------------------------------------------------
  int exp_table[16];
  int mant_table[128];

  initial begin
    for (int e = 0; e < 16; e++) exp_table[e] = int'($floor(256.0 * e * $ln(2.0) + 0.5));
    for (int j = 0; j < 128; j++) begin
      mant_table[j] = int'($floor(-256.0 * $ln((32768.0 + 256.0 * j + 128.0) / 65536.0) + 0.5));
    end
  end

  function automatic int lambda_of(input int prob);
    int x;
    int e;
    if (prob == 0) return 0;
    x = 65536 - prob;
    e = 0;
    while (x < 32768) begin
      x = x * 2;
      e++;
    end
    return exp_table[e] + mant_table[(x / 256) % 128];
  endfunction

  // a probability whose estimate is exactly the target, or -1
  function automatic int prob_for(input int target);
    for (int prob = 0; prob < 65536; prob++) begin
      if (lambda_of(prob) == target) return prob;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Rule reference
  // ---------------------------------------------------------------------------
  coarse_result_t rows[2][NUM_PIXELS];
  zoom_result_t   expected[2][NUM_PIXELS];
  int             row_ghosts[2];

  int hit_at_span = 0;
  int hit_at_tol = 0;
  int hit_at_ratio = 0;
  int miss_past_span = 0;
  int miss_past_tol = 0;
  int miss_past_ratio = 0;
  int kept_at_cap = 0;
  int all_ghosts = 0;
  int adjacent_retro = 0;
  int source_at[4];  // ghosts of a source at pixel 0, 7, 8 and the last pixel

  function automatic bit is_retro(input coarse_result_t r, input int c, input row_cfg_t cfg);
    return r.cands[c].valid
        && (lambda_of(r.cands[c].prob) >= cfg.ghost_thresh || (c == 0 && r.cands[c].cap));
  endfunction

  function automatic void decide_row(input int parity);
    row_cfg_t cfg;
    int       src_bin[NUM_PIXELS][2];
    int       src_lambda[NUM_PIXELS][2];
    int       src_count[NUM_PIXELS];
    cfg                = row_cfg[parity];
    row_ghosts[parity] = 0;
    for (int p = 0; p < NUM_PIXELS; p++) begin
      src_count[p] = 0;
      for (int c = 0; c < NUM_CANDS; c++) begin
        if (is_retro(rows[parity][p], c, cfg) && src_count[p] < 2) begin
          src_bin[p][src_count[p]]    = rows[parity][p].cands[c].bin;
          src_lambda[p][src_count[p]] = lambda_of(rows[parity][p].cands[c].prob);
          src_count[p]++;
        end
      end
    end
    for (int p = 1; p < NUM_PIXELS; p++) begin
      if (cfg.ghost_en && src_count[p] > 0 && src_count[p-1] > 0) adjacent_retro++;
    end
    for (int p = 0; p < NUM_PIXELS; p++) begin
      coarse_result_t r;
      zoom_result_t   z;
      bit             ghost[NUM_CANDS];
      int             kept;
      int             count;
      r        = rows[parity][p];
      z        = '0;
      z.lpix   = r.lpix;
      z.bank   = BANK_W'(p % NUM_BANKS);
      z.parity = r.parity;
      z.ambient = r.ambient;
      z.denom  = r.denom;
      z.reject = r.reject;
      z.oow    = r.oow;
      z.flags  = r.flags;
      count    = 0;
      for (int c = 0; c < NUM_CANDS; c++) begin
        int lc;
        ghost[c] = 0;
        lc       = lambda_of(r.cands[c].prob);
        if (!cfg.ghost_en || !r.cands[c].valid || is_retro(r, c, cfg)) continue;
        for (int q = 0; q < NUM_PIXELS; q++) begin
          int distance;
          distance = (q > p) ? q - p : p - q;
          for (int s = 0; s < src_count[q]; s++) begin
            int  diff;
            bit  bin_ok;
            bit  ratio_ok;
            diff     = int'(r.cands[c].bin) - src_bin[q][s];
            if (diff < 0) diff = -diff;
            bin_ok   = diff <= cfg.ghost_tol;
            ratio_ok = 256 * lc <= cfg.ghost_ratio * src_lambda[q][s];
            if (distance == 0) continue;
            if (r.cands[c].cap) begin
              if (distance <= cfg.ghost_span && bin_ok && ratio_ok) kept_at_cap++;
              continue;
            end
            if (distance <= cfg.ghost_span && bin_ok && ratio_ok) begin
              ghost[c] = 1;
              if (q == 0) source_at[0]++;
              if (q == 7) source_at[1]++;
              if (q == 8) source_at[2]++;
              if (q == NUM_PIXELS - 1) source_at[3]++;
              if (distance == cfg.ghost_span) hit_at_span++;
              if (diff == cfg.ghost_tol) hit_at_tol++;
              if (256 * lc == cfg.ghost_ratio * src_lambda[q][s]) hit_at_ratio++;
            end else begin
              if (distance == cfg.ghost_span + 1 && bin_ok && ratio_ok) miss_past_span++;
              if (distance <= cfg.ghost_span && diff == cfg.ghost_tol + 1 && ratio_ok) miss_past_tol++;
              if (distance <= cfg.ghost_span && bin_ok && 256 * lc == cfg.ghost_ratio * src_lambda[q][s] + 256) begin
                miss_past_ratio++;
              end
            end
          end
        end
        if (ghost[c]) count++;
      end
      if (count == NUM_CANDS) all_ghosts++;
      z.ghosts = GHOST_CNT_W'(count);
      kept     = 0;
      for (int c = 0; c < NUM_CANDS; c++) begin
        if (ghost[c]) continue;
        if (kept < MAX_WINDOWS) begin
          z.cands[kept].valid = r.cands[c].valid;
          z.cands[kept].bin   = r.cands[c].bin;
          z.cands[kept].retro = cfg.ghost_en && is_retro(r, c, cfg);
        end
        kept++;
      end
      if (!cfg.ghost_en) begin
        z = '0;
        z.lpix = r.lpix; z.bank = BANK_W'(p % NUM_BANKS); z.parity = r.parity;
        z.ambient = r.ambient; z.denom = r.denom; z.reject = r.reject; z.oow = r.oow;
        z.flags = r.flags;
        for (int w = 0; w < MAX_WINDOWS; w++) begin
          z.cands[w].valid = r.cands[w].valid;
          z.cands[w].bin   = r.cands[w].bin;
        end
      end
      row_ghosts[parity] += count;
      expected[parity][p] = z;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  int     errors = 0;
  string  test_name;
  bit     pending[2][NUM_PIXELS];
  longint last_take[2];
  longint last_out[2];
  int     taken_in_row[2];
  int     worst_last = 0;
  int     worst_last_net = 0;
  int     bypass_since[2];
  int     held_results = 0;
  int     bypass_results = 0;
  longint ghost_total = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n) begin
      bit bypass_seen;
      bypass_seen = 0;
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        if (cand_valid[lane] && cand_ready[lane]) begin
          automatic int parity = cand[lane].parity;
          automatic int pixel = cand[lane].lpix * NUM_BANKS + lane;
          taken_in_row[parity]++;
          if (taken_in_row[parity] == NUM_PIXELS) begin
            last_take[parity]    = cycle;
            bypass_since[parity] = 0;
          end
          if (!row_cfg[parity].ghost_en) begin
            bypass_seen = 1;
            if (!out_valid || out_result !== expected[parity][pixel]) begin
              $error("bypass result of pixel %0d not passed in its cycle\n  got  %0d %p\n  want %p",
                     pixel, out_valid, out_result, expected[parity][pixel]);
              errors++;
            end
          end
        end
      end
      if (out_valid) begin
        automatic int parity = out_result.parity;
        automatic int pixel = out_result.lpix * NUM_BANKS + out_result.bank;
        if (pixel >= NUM_PIXELS || !pending[parity][pixel]) begin
          $error("result of parity %0d pixel %0d not expected or duplicated", parity, pixel);
          errors++;
        end else begin
          pending[parity][pixel] = 0;
          if (out_result !== expected[parity][pixel]) begin
            $error("parity %0d pixel %0d\n  got  %p\n  want %p", parity, pixel, out_result,
                   expected[parity][pixel]);
            errors++;
          end
          if (row_cfg[parity].ghost_en) begin
            held_results++;
            if (bypass_seen) begin
              $error("held result in a bypass cycle");
              errors++;
            end
            last_out[parity] = cycle;
            if (taken_in_row[parity] == NUM_PIXELS && cycle - last_take[parity] > worst_last) begin
              worst_last = int'(cycle - last_take[parity]);
            end
            if (taken_in_row[parity] == NUM_PIXELS
                && cycle - last_take[parity] - bypass_since[parity] > worst_last_net) begin
              worst_last_net = int'(cycle - last_take[parity] - bypass_since[parity]);
            end
          end else begin
            bypass_results++;
            bypass_since[0]++;
            bypass_since[1]++;
          end
        end
        ghost_total += out_result.ghosts;
      end
      if ($countones(cand_ready) != 1) begin
        $error("ready %b is not one-hot", cand_ready);
        errors++;
      end
    end else if (cand_ready !== '0) begin
      $error("ready in reset");
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Rows
  // ---------------------------------------------------------------------------
  function automatic void clear_row(input int parity);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      rows[parity][p]        = '0;
      rows[parity][p].lpix   = LPIX_W'(p / NUM_BANKS);
      rows[parity][p].parity = parity[0];
      rows[parity][p].denom  = SHOTS_W'(100 + p);
      rows[parity][p].ambient = CBIN_W'(p * 7);
      rows[parity][p].reject = PIX_TOTAL_W'(p);
      rows[parity][p].oow    = PIX_TOTAL_W'(3 * p);
      rows[parity][p].flags  = pix_flags_t'(p);
    end
  endfunction

  function automatic void put(input int parity, input int p, input int c, input int bin,
                              input int prob, input bit cap = 0);
    if (p < 0 || p >= NUM_PIXELS) return;
    rows[parity][p].cands[c].valid    = 1'b1;
    rows[parity][p].cands[c].bin      = BIN_IDX_W'(bin);
    rows[parity][p].cands[c].prob     = PROB_W'(prob);
    rows[parity][p].cands[c].cap      = cap;
    rows[parity][p].cands[c].strength = FILT_W'(1000 - c);
  endfunction

  // random candidates, distinct bins, often near the bins of a few sources
  function automatic void random_row(input int parity, input bit full);
    int centres[4];
    clear_row(parity);
    foreach (centres[i]) centres[i] = $urandom_range(10, 500);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      int count;
      int used[$];
      count = full ? NUM_CANDS : $urandom_range(0, NUM_CANDS);
      if ($urandom_range(0, 15) == 0) begin
        rows[parity][p].denom = '0;
        count = 0;
      end
      for (int c = 0; c < count; c++) begin
        int  bin;
        int  prob;
        bit  fresh;
        do begin
          bin   = ($urandom_range(0, 2) != 0) ? centres[$urandom_range(0, 3)] + $urandom_range(0, 18) - 9
                                              : $urandom_range(0, 511);
          fresh = bin >= 0 && bin < 512;
          foreach (used[k]) if (used[k] == bin) fresh = 0;
        end while (!fresh);
        used.push_back(bin);
        case ($urandom_range(0, 5))
          0: prob = 65535;
          1: prob = $urandom_range(60000, 65535);
          2: prob = $urandom_range(0, 2000);
          3: prob = 0;
          default: prob = $urandom_range(0, 65535);
        endcase
        put(parity, p, c, bin, prob, $urandom_range(0, 7) == 0);
      end
    end
  endfunction

  function automatic row_cfg_t random_cfg();
    row_cfg_t cfg;
    cfg              = '0;
    cfg.ghost_en     = 1'b1;
    cfg.ghost_thresh = PHOTON_W'($urandom_range(200, 2900));
    cfg.ghost_ratio  = GHOST_RATIO_W'($urandom);
    cfg.ghost_span   = GHOST_SPAN_W'($urandom_range(1, 8));
    cfg.ghost_tol    = GHOST_TOL_W'($urandom);
    return cfg;
  endfunction

  // lanes present lpix 0, 1, ... one pixel time apart, all lanes together
  task automatic run_row(input int parity, input int pixel_time, input bit back_to_back = 0);
    decide_row(parity);
    for (int p = 0; p < NUM_PIXELS; p++) pending[parity][p] = 1;
    taken_in_row[parity] = 0;
    // lanes are driven and sampled at falling edges, so the loop never reads
    // the slot in the cycle it moves and never meets its own clear of a lane
    @(negedge clk);
    for (int lpix = 0; lpix < PIX_PER_BANK; lpix++) begin
      int                   waited;
      logic [NUM_BANKS-1:0] taken_now;
      for (int bank = 0; bank < NUM_BANKS; bank++) cand[bank] = rows[parity][lpix*NUM_BANKS+bank];
      cand_valid = '1;
      waited = 0;
      do begin
        taken_now = cand_valid & cand_ready;
        @(negedge clk);
        cand_valid = cand_valid & ~taken_now;
        waited++;
      end while (cand_valid != '0);
      repeat (pixel_time - waited) @(negedge clk);
    end
    if (back_to_back) return;
    repeat (LAST_LIMIT + 8) @(posedge clk);
    check_row(parity);
  endtask

  task automatic wait_left(input int parity);
    for (int tick = 0; tick < 400; tick++) begin
      bit held = 0;
      for (int p = 0; p < NUM_PIXELS; p++) held |= pending[parity][p];
      if (!held) return;
      @(posedge clk);
    end
  endtask

  task automatic check_row(input int parity);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      if (pending[parity][p]) begin
        $error("parity %0d pixel %0d lost", parity, p);
        errors++;
        pending[parity][p] = 0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed rows
  // ---------------------------------------------------------------------------
  // A source of estimate lr at pixel s and bin b, with candidates around it
  // at the span, the tolerance and the ratio and one step past each.
  task automatic edge_row(input int parity, input int span, input int tol, input int ratio,
                          input int sources[$]);
    int ps;
    int lr;
    int p_at;
    int p_past;
    row_cfg_t cfg;
    // a source estimate whose scaled value is a whole number of 1/256
    ps = 65535;
    forever begin
      lr     = lambda_of(ps);
      p_at   = ((ratio * lr) % 256 == 0) ? prob_for(ratio * lr / 256) : -1;
      p_past = (p_at >= 0) ? prob_for(ratio * lr / 256 + 1) : -1;
      if (p_at >= 0 && p_past >= 0) break;
      ps--;
    end
    cfg              = '0;
    cfg.ghost_en     = 1'b1;
    cfg.ghost_thresh = PHOTON_W'(lr);
    cfg.ghost_ratio  = GHOST_RATIO_W'(ratio);
    cfg.ghost_span   = GHOST_SPAN_W'(span);
    cfg.ghost_tol    = GHOST_TOL_W'(tol);
    row_cfg[parity]  = cfg;
    clear_row(parity);
    foreach (sources[i]) begin
      automatic int s = sources[i];
      automatic int b = 40 + 60 * i;
      put(parity, s, 0, b, ps, 1'b1);
      // at the span, at the tolerance and at the ratio: ghosts
      put(parity, s + span, 1, b + tol, p_at);
      put(parity, s - span, 1, b - tol, p_at);
      // one step past each: kept
      put(parity, s + span + 1, 2, b, p_at);
      put(parity, s - span - 1, 2, b, p_at);
      if (span > 1) begin
        put(parity, s + 1, 3, b + tol + 1, p_at);
        put(parity, s + 1, 4, b - tol, p_past);
        // a ghost at the cap is kept
        put(parity, s - 1, 3, b, p_at, 1'b1);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic reset_pulse(input int cycles);
    rst_n      <= 1'b0;
    cand_valid <= '0;
    ghost_total = 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    foreach (source_at[i]) source_at[i] = 0;
    rst_n       = 1'b0;
    cand_valid  = '0;
    cand        = '0;
    row_cfg     = '0;
    stats_clear = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "directed": begin
        automatic int last = NUM_PIXELS - 1;
        // edges of D, B and q, sources at the row ends and at a group boundary
        edge_row(0, 8, 7, 255, '{0, 7, 8, last});
        run_row(0, 67);
        edge_row(1, 1, 0, 1, '{0, 8, last});
        run_row(1, 67);
        edge_row(0, 3, 2, 128, '{0, 7, 20, last});
        run_row(0, 67);
        edge_row(1, 2, 1, 77, '{7, 8, last - 1});
        run_row(1, 67);
        // two adjacent retroreflectors, a saturated source, a pixel whose every
        // candidate is a ghost, and a zero-denominator pixel beside a source
        row_cfg[0]              = '0;
        row_cfg[0].ghost_en     = 1'b1;
        row_cfg[0].ghost_thresh = 12'd1500;
        row_cfg[0].ghost_ratio  = 8'd64;
        row_cfg[0].ghost_span   = 4'd2;
        row_cfg[0].ghost_tol    = 3'd7;
        clear_row(0);
        put(0, 12, 0, 200, 65535, 1'b1);
        put(0, 13, 0, 200, 65500);
        put(0, 13, 1, 300, 100);
        for (int c = 0; c < NUM_CANDS; c++) put(0, 14, c, 196 + c, 2000 + c);
        rows[0][11].denom = '0;
        put(0, 10, 0, 203, 300);
        put(0, 10, 1, 100, 300);
        run_row(0, 67);
        // ghost rows of both parities back to back, with different settings,
        // and ghost-off rows between them
        for (int pair = 0; pair < 4; pair++) begin
          row_cfg[0] = random_cfg();
          row_cfg[1] = random_cfg();
          if (pair == 1) row_cfg[1].ghost_en = 1'b0;
          if (pair == 2) row_cfg[0].ghost_en = 1'b0;
          random_row(0, 0);
          random_row(1, 0);
          run_row(0, 67, 1);
          run_row(1, 67, 1);
          repeat (LAST_LIMIT + 8) @(posedge clk);
          check_row(0);
          check_row(1);
        end
        // a reset while the last groups are decided, with a result taken in
        // the first cycle after it
        for (int pulse = 1; pulse <= 3; pulse++) begin
          row_cfg[1] = random_cfg();
          random_row(1, 0);
          fork
            run_row(1, 67, 1);
          join
          repeat (pulse * 4) @(posedge clk);
          rst_n      <= 1'b0;
          cand_valid <= '0;
          repeat (pulse) @(posedge clk);
          ghost_total = 0;
          for (int p = 0; p < NUM_PIXELS; p++) pending[1][p] = 0;
          row_cfg[0] = random_cfg();
          random_row(0, 1);
          rst_n <= 1'b1;
          run_row(0, 67);
        end
        if (hit_at_span == 0 || hit_at_tol == 0 || hit_at_ratio == 0 || miss_past_span == 0
            || miss_past_tol == 0 || miss_past_ratio == 0 || kept_at_cap == 0 || all_ghosts == 0
            || adjacent_retro == 0 || source_at[0] == 0 || source_at[1] == 0 || source_at[2] == 0
            || source_at[3] == 0) begin
          $error("cases not reached: span %0d/%0d tol %0d/%0d ratio %0d/%0d cap %0d all %0d adjacent %0d sources %p",
                 hit_at_span, miss_past_span, hit_at_tol, miss_past_tol, hit_at_ratio,
                 miss_past_ratio, kept_at_cap, all_ghosts, adjacent_retro, source_at);
          errors++;
        end
      end
      "random": begin
        for (int row = 0; row < 16; row++) begin
          // a row's settings change only after the row before it of the same
          // parity has left the stage, as the row schedule gives
          wait_left(row % 2);
          row_cfg[row%2] = random_cfg();
          if ($urandom_range(0, 4) == 0) row_cfg[row%2].ghost_en = 1'b0;
          random_row(row % 2, 0);
          run_row(row % 2, (!row_cfg[row%2].ghost_en && $urandom_range(0, 1)) ? NUM_BANKS : ($urandom_range(0, 1) ? 24 : 67), $urandom_range(0, 1));
          if (row % 5 == 4) begin
            wait_left(0);
            wait_left(1);
            stats_clear <= 1'b1;
            @(posedge clk);
            stats_clear <= 1'b0;
            ghost_total = 0;
          end
        end
        repeat (LAST_LIMIT + 8) @(posedge clk);
        check_row(0);
        check_row(1);
      end
      "period": begin
        // every pixel holds eight candidates, a source in every group and
        // ghosts at D = 8 across the group boundaries, at the 67-cycle period
        for (int row = 0; row < 4; row++) begin
          row_cfg[row%2]              = '0;
          row_cfg[row%2].ghost_en     = 1'b1;
          row_cfg[row%2].ghost_thresh = 12'd2000;
          row_cfg[row%2].ghost_ratio  = 8'd128;
          row_cfg[row%2].ghost_span   = 4'd8;
          row_cfg[row%2].ghost_tol    = 3'd1;
          clear_row(row % 2);
          for (int p = 0; p < NUM_PIXELS; p++) begin
            automatic int group = p / NUM_BANKS;
            automatic int source = group * NUM_BANKS + (group + row) % NUM_BANKS;
            if (p == source) begin
              put(row % 2, p, 0, 100 + group, 65535, 1'b1);
              put(row % 2, p, 1, 300 + group, 65500);
            end else begin
              put(row % 2, p, 0, 400 + (p % 50), 30000);
              put(row % 2, p, 1, 300 + group, 200);
            end
            // bins of the sources of the groups on both sides
            put(row % 2, p, 2, 100 + group - 1, 500);
            put(row % 2, p, 3, 100 + group + 1, 500);
            put(row % 2, p, 4, 300 + group - 1 + 2, 400);
            for (int c = 5; c < NUM_CANDS; c++) put(row % 2, p, c, 20 + 3 * c + (p % 3), 1000);
          end
          run_row(row % 2, 67);
        end
      end
      default: $fatal(1, "no case selected, +test=NAME expected");
    endcase

    @(posedge clk);
    if (stat_ghosts != STATS_W'(ghost_total)) begin
      $error("ghost statistic %0d, results carried %0d", stat_ghosts, ghost_total);
      errors++;
    end
    if (held_results == 0) begin
      $error("no ghost row result seen");
      errors++;
    end
    if (worst_last_net > LAST_LIMIT) begin
      $error("%0d cycles from a row's last result to its last output", worst_last);
      errors++;
    end
    $display("held %0d, bypass %0d, ghosts %0d", held_results, bypass_results, ghost_total);
    $display("worst cycles from a row's last result to its last output %0d, %0d without bypass cycles",
             worst_last, worst_last_net);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
