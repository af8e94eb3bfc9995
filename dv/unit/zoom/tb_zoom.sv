// =============================================================================
// tb_zoom.sv : zoom window placement and table against a model of its spec
// =============================================================================

module tb_zoom;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

`ifdef ZM_SMALL
  localparam int NUM_PIXELS = 32;
  localparam int NUM_ECHOES = 2;
`else
  localparam int NUM_PIXELS = 128;
  localparam int NUM_ECHOES = 4;
`endif
  localparam int PIX_PER_BANK = NUM_PIXELS / NUM_BANKS;
  // done is high in the cycle that starts 3 x NUM_ECHOES + 9 edges after the
  // last valids are raised, and it is sampled at the edge after
  localparam int DONE_LIMIT = 3 * NUM_ECHOES + 10;
  localparam int WATCHDOG = 400000;

  logic                                               clk = 1'b0;
  logic                                               rst_n;
  row_cfg_t [1:0]                                     row_cfg;
  logic [NUM_BANKS-1:0]                               cand_valid;
  coarse_result_t [NUM_BANKS-1:0]                     cand;
  logic [NUM_BANKS-1:0]                               cand_ready;
  logic                                               zoom_valid;
  zoom_result_t                                       zoom_in;
  zoom_pixel_t [1:0][NUM_BANKS-1:0][PIX_PER_BANK-1:0] zoom_table;
  logic                                               zoom_done;

  always #1 clk = ~clk;

  mlh_zoom #(
    .NUM_PIXELS   (NUM_PIXELS),
    .PIX_PER_BANK (PIX_PER_BANK),
    .NUM_ECHOES   (NUM_ECHOES)
  ) dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_row_cfg    (row_cfg),
    .i_valid      (zoom_valid),
    .i_result     (zoom_in),
    .o_zoom_table (zoom_table),
    .o_zoom_done  (zoom_done)
  );

  // ---------------------------------------------------------------------------
  // Lane slot ahead of the controller, with random retroreflector bits
  // ---------------------------------------------------------------------------
  // The ghost stage passes one result a cycle. Here a fixed slot stands in
  // for it and adds the retroreflector bits and ghost count of each pixel.
  logic [BANK_W-1:0]      slot_r;
  logic [MAX_WINDOWS-1:0] retro_of[2][NUM_BANKS][PIX_PER_BANK];
  int                     ghosts_of[2][NUM_BANKS][PIX_PER_BANK];

  always_ff @(posedge clk) begin
    if (!rst_n) slot_r <= '0;
    else slot_r <= slot_r + 1'b1;
  end

  function automatic zoom_result_t to_zoom(input coarse_result_t r, input int bank);
    zoom_result_t z;
    z         = '0;
    z.lpix    = r.lpix;
    z.bank    = BANK_W'(bank);
    z.parity  = r.parity;
    z.ambient = r.ambient;
    z.denom   = r.denom;
    z.reject  = r.reject;
    z.oow     = r.oow;
    z.flags   = r.flags;
    z.ghosts  = GHOST_CNT_W'(ghosts_of[r.parity][bank][r.lpix]);
    for (int w = 0; w < MAX_WINDOWS; w++) begin
      z.cands[w].valid = r.cands[w].valid;
      z.cands[w].bin   = r.cands[w].bin;
      z.cands[w].retro = retro_of[r.parity][bank][r.lpix][w];
    end
    return z;
  endfunction

  assign cand_ready = rst_n ? (NUM_BANKS'(1) << slot_r) : '0;
  assign zoom_valid = rst_n && cand_valid[slot_r];
  assign zoom_in    = to_zoom(cand[slot_r], int'(slot_r));

  // ---------------------------------------------------------------------------
  // Placement model, from the zoom controller section of the specification
  // ---------------------------------------------------------------------------
  int placed_count  = 0;
  int moved_count   = 0;
  int dropped_count = 0;
  int clip_lo_count = 0;
  int clip_hi_count = 0;
  int retro_placed_count = 0;

  function automatic zoom_pixel_t model(input zoom_result_t r, input row_cfg_t cfg);
    zoom_pixel_t entry;
    longint      cw;
    longint      range_end;
    longint      span;
    longint      half;
    longint      nwin;
    longint      centre[NUM_ECHOES];
    longint      start[NUM_ECHOES];
    bit          active[NUM_ECHOES];
    bit          placed[NUM_ECHOES];

    entry              = '0;
    entry.coarse_denom = r.denom;
    entry.ambient      = r.ambient;
    entry.coarse_flags = r.flags;
    entry.coarse_reject = r.reject;
    entry.coarse_oow   = r.oow;
    entry.ghosts       = r.ghosts;
    cw        = 16 << cfg.coarse_width;
    range_end = longint'(cfg.coarse_bins) << (4 + cfg.coarse_width);
    span      = longint'(cfg.fine_bins) << cfg.fine_width;
    half      = span / 2;
    nwin      = (cfg.num_windows < NUM_ECHOES) ? cfg.num_windows : NUM_ECHOES;

    for (int w = 0; w < NUM_ECHOES; w++) begin
      longint raw;
      active[w] = (w < nwin) && r.cands[w].valid && (r.denom != 0);
      centre[w] = longint'(r.cands[w].bin) * cw + cw / 2;
      raw       = centre[w] - half;
      start[w]  = raw;
      if (start[w] < 0) start[w] = 0;
      if (start[w] > range_end - span) start[w] = range_end - span;
      if (active[w] && raw < 0) clip_lo_count++;
      if (active[w] && raw > range_end - span) clip_hi_count++;
      placed[w] = 0;
    end

    for (int w = 0; w < NUM_ECHOES; w++) begin
      longint lo;
      longint hi;
      longint left_centre;
      longint right_centre;
      bit     have_left;
      bit     have_right;
      if (!active[w]) continue;
      lo         = 0;
      hi         = range_end;
      have_left  = 0;
      have_right = 0;
      for (int j = 0; j < w; j++) begin
        if (!placed[j]) continue;
        if (centre[j] < centre[w]) begin
          if (!have_left || centre[j] > left_centre) begin
            have_left   = 1;
            left_centre = centre[j];
            lo          = start[j] + span;
          end
        end else begin
          if (!have_right || centre[j] < right_centre) begin
            have_right   = 1;
            right_centre = centre[j];
            hi           = start[j];
          end
        end
      end
      if (lo <= centre[w] && centre[w] < hi && hi - span >= lo) begin
        longint moved;
        moved = start[w];
        if (moved < lo) moved = lo;
        if (moved > hi - span) moved = hi - span;
        if (moved != start[w]) moved_count++;
        start[w]  = moved;
        placed[w] = 1;
        placed_count++;
      end else begin
        dropped_count++;
      end
    end

    for (int w = 0; w < NUM_ECHOES; w++) begin
      if (placed[w]) begin
        entry.windows[w].valid = 1'b1;
        entry.windows[w].start = STAMP_W'(start[w]);
        entry.windows[w].retro = r.cands[w].retro;
        if (r.cands[w].retro) retro_placed_count++;
      end
    end
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Configurations and results
  // ---------------------------------------------------------------------------
  // legal settings: range within the timestamp, window no narrower than a
  // coarse bin and no wider than the range
  function automatic row_cfg_t random_cfg();
    row_cfg_t cfg;
    forever begin
      cfg              = '0;
      cfg.coarse_width = 2'($urandom);
      cfg.coarse_bins  = COARSE_BINS_W'($urandom_range(128, 512));
      cfg.fine_width   = 2'($urandom);
      cfg.fine_bins    = FINE_BINS_W'($urandom_range(16, 64));
      cfg.num_windows  = 3'($urandom_range(1, 5));
      if ((longint'(cfg.coarse_bins) << (4 + cfg.coarse_width)) <= 32768
          && (longint'(cfg.fine_bins) << cfg.fine_width) >= (16 << cfg.coarse_width)) begin
        return cfg;
      end
    end
  endfunction

  function automatic coarse_result_t random_result(input row_cfg_t cfg, input int lpix,
                                                   input bit parity);
    coarse_result_t r;
    int             count;
    int             used[$];
    r         = '0;
    r.lpix    = LPIX_W'(lpix);
    r.parity  = parity;
    r.denom   = SHOTS_W'(($urandom_range(0, 15) == 0) ? 0 : $urandom_range(1, 1024));
    r.ambient = CBIN_W'($urandom);
    r.flags   = pix_flags_t'($urandom);
    count     = $urandom_range(0, NUM_CANDS);
    // distinct bins, often clustered so that windows meet
    for (int c = 0; c < count; c++) begin
      int bin;
      bit fresh;
      do begin
        case ($urandom_range(
          0, 5
        ))
          0: bin = $urandom_range(0, 2);
          1: bin = cfg.coarse_bins - 1 - $urandom_range(0, 2);
          2: bin = (used.size() > 0) ? used[0] + $urandom_range(1, 6) : $urandom_range(0, 50);
          3: bin = (used.size() > 0) ? used[0] - $urandom_range(1, 6) : $urandom_range(0, 50);
          default: bin = $urandom_range(0, cfg.coarse_bins - 1);
        endcase
        fresh = (bin >= 0) && (bin < cfg.coarse_bins);
        for (int k = 0; k < used.size(); k++) if (used[k] == bin) fresh = 0;
      end while (!fresh);
      used.push_back(bin);
      r.cands[c].valid    = 1'b1;
      r.cands[c].bin      = BIN_IDX_W'(bin);
      r.cands[c].strength = FILT_W'(1000 - c);
    end
    r.reject = PIX_TOTAL_W'($urandom);
    r.oow    = PIX_TOTAL_W'($urandom);
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Lanes and checks
  // ---------------------------------------------------------------------------
  zoom_pixel_t expected[2][NUM_BANKS][PIX_PER_BANK];
  bit          known[2][NUM_BANKS][PIX_PER_BANK];

  longint cycle = 0;
  int     errors = 0;
  string  test_name;
  int     taken = 0;
  int     done_count = 0;
  int     max_wait = 0;
  realtime last_present = 0;
  int      done_delay_max = 0;
  int     row_parity = 0;
  bit     checking_other = 0;
  int     done_parity_q[$];  // rows sent back to back, in order, waiting for their done

  always @(posedge clk) cycle <= cycle + 1;

  // the result taken this cycle updates the model table
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        if (cand_valid[lane] && cand_ready[lane]) begin
          expected[cand[lane].parity][lane][cand[lane].lpix] = model(to_zoom(cand[lane], lane),
                                                                    row_cfg[cand[lane].parity]);
          known[cand[lane].parity][lane][cand[lane].lpix] = 1;
          taken++;
        end
      end
      if ($countones(cand_ready) != 1) begin
        $error("ready %b is not one-hot", cand_ready);
        errors++;
      end
    end
  end

  task automatic compare_parity(input int parity, input string when);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int lpix = 0; lpix < PIX_PER_BANK; lpix++) begin
        if (known[parity][bank][lpix] && zoom_table[parity][bank][lpix] !== expected[parity][bank][lpix]) begin
          $error("%s: parity %0d bank %0d lpix %0d\n  got  %p\n  want %p", when, parity, bank,
                 lpix, zoom_table[parity][bank][lpix], expected[parity][bank][lpix]);
          errors++;
        end
      end
    end
  endtask

  // nothing is taken while in reset, and done is low from the first edge
  int reset_edges = 0;

  always @(posedge clk) begin
    reset_edges = rst_n ? 0 : reset_edges + 1;
    if (!rst_n && cand_ready !== '0) begin
      $error("ready %b in reset", cand_ready);
      errors++;
    end
    if (reset_edges > 1 && zoom_done !== 1'b0) begin
      $error("done in reset");
      errors++;
    end
  end

  // the table of the other parity never changes while a row is written
  always @(posedge clk) begin
    if (rst_n && checking_other) begin
      compare_parity(1 - row_parity, "other parity disturbed");
    end
    if (rst_n && zoom_done) begin
      done_count++;
      if (int'(($realtime - last_present) / 2.0) > done_delay_max) begin
        done_delay_max = int'(($realtime - last_present) / 2.0);
      end
      if (($realtime - last_present) / 2.0 > DONE_LIMIT) begin
        $error("done %0d edges after the last valids", int'(($realtime - last_present) / 2.0));
        errors++;
      end
      if (done_parity_q.size() > 0) compare_parity(done_parity_q.pop_front(), "table at done of a row pair");
      else compare_parity(row_parity, "table at done");
    end
  end

  // one row: lane l presents lpix 0, 1, ... every pixel time, all lanes together;
  // a row sent back to back leaves its done to the caller
  task automatic run_row(input int parity, input int pixel_time, input int directed_set,
                         input bit back_to_back = 1'b0);
    coarse_result_t results[NUM_BANKS][PIX_PER_BANK];
    int             done_before;
    done_before = done_count;
    row_parity  = parity;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int lpix = 0; lpix < PIX_PER_BANK; lpix++) begin
        results[bank][lpix] = random_result(row_cfg[parity], lpix, parity[0]);
      end
    end
    if (directed_set) directed_results(results, parity);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int lpix = 0; lpix < PIX_PER_BANK; lpix++) begin
        retro_of[parity][bank][lpix]  = MAX_WINDOWS'($urandom);
        ghosts_of[parity][bank][lpix] = $urandom_range(0, NUM_CANDS);
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int lpix = 0; lpix < PIX_PER_BANK; lpix++) begin
        known[parity][bank][lpix] = 0;
      end
    end
    checking_other = !back_to_back;
    if (back_to_back) done_parity_q.push_back(parity);
    for (int lpix = 0; lpix < PIX_PER_BANK; lpix++) begin
      int waited;
      @(posedge clk);
      last_present = $realtime;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        cand[bank]       <= results[bank][lpix];
        cand_valid[bank] <= 1'b1;
      end
      waited = 0;
      do begin
        @(posedge clk);
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (cand_valid[bank] && cand_ready[bank]) cand_valid[bank] <= 1'b0;
        end
        waited++;
        if (waited > pixel_time) begin
          $error("lanes still waiting after a pixel time of %0d cycles", pixel_time);
          errors++;
          break;
        end
      end while ((cand_valid & ~cand_ready) != '0);
      if (waited > max_wait) max_wait = waited;
      repeat (pixel_time - waited - 1) @(posedge clk);
    end
    if (back_to_back) return;
    repeat (DONE_LIMIT + 4) @(posedge clk);
    checking_other = 0;
    if (done_count != done_before + 1) begin
      $error("row of parity %0d gave %0d done pulses", parity, done_count - done_before);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed pixels, on the configuration of the row
  // ---------------------------------------------------------------------------
  function automatic cand_t make_cand(input int bin, input int rank);
    cand_t c;
    c          = '0;
    c.valid    = 1'b1;
    c.bin      = BIN_IDX_W'(bin);
    c.strength = FILT_W'(100 - rank);
    return c;
  endfunction

  task automatic directed_results(inout coarse_result_t results[NUM_BANKS][PIX_PER_BANK],
                                  input int parity);
    int last;
    last = row_cfg[parity].coarse_bins - 1;
    // centred, away from the ends
    results[0][0].cands       = '0;
    results[0][0].cands[0]    = make_cand(60, 0);
    results[0][0].denom       = 11'd100;
    // clipped at both ends of the range
    results[1][0].cands       = '0;
    results[1][0].cands[0]    = make_cand(0, 0);
    results[1][0].cands[1]    = make_cand(last, 1);
    results[1][0].denom       = 11'd100;
    // neighbours that must be moved to abut, on both sides
    results[2][0].cands       = '0;
    results[2][0].cands[0]    = make_cand(60, 0);
    results[2][0].cands[1]    = make_cand(61, 1);
    results[2][0].cands[2]    = make_cand(59, 2);
    results[2][0].cands[3]    = make_cand(62, 3);
    results[2][0].denom       = 11'd100;
    // a weaker centre between two placed windows is dropped
    results[3][0].cands       = '0;
    results[3][0].cands[0]    = make_cand(40, 0);
    results[3][0].cands[1]    = make_cand(44, 1);
    results[3][0].cands[2]    = make_cand(42, 2);
    results[3][0].denom       = 11'd100;
    // one candidate for four windows
    results[4][0].cands       = '0;
    results[4][0].cands[0]    = make_cand(100, 0);
    results[4][0].denom       = 11'd100;
    // zero denominator gets no window
    results[5][0].cands       = '0;
    results[5][0].cands[0]    = make_cand(100, 0);
    results[5][0].cands[1]    = make_cand(20, 1);
    results[5][0].denom       = 11'd0;
    // no candidate above threshold
    results[6][0].cands       = '0;
    results[6][0].denom       = 11'd100;
    // eight candidates, only the first windows are used
    results[7][0].cands       = '0;
    for (int c = 0; c < NUM_CANDS; c++) results[7][0].cands[c] = make_cand(10 + 14 * c, c);
    results[7][0].denom = 11'd100;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  row_cfg_t cfg_a;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    rst_n      = 1'b0;
    cand_valid = '0;
    cand       = '0;
    row_cfg    = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "reset": begin
        // a reset in the middle of a row drops its partial count, and the row
        // sent again from its first pixel gives one done
        row_cfg[0] = random_cfg();
        run_row(0, 64, 0);
        for (int pulse = 0; pulse < 3; pulse++) begin
          row_cfg[1] = random_cfg();
          fork
            run_row(1, 64, 0);
            repeat ($urandom_range(10, 64 * PIX_PER_BANK - 10)) @(posedge clk);
          join_any
          disable fork;
          rst_n      <= 1'b0;
          cand_valid <= '0;
          repeat ($urandom_range(1, 4)) @(posedge clk);
          rst_n <= 1'b1;
          taken = 8 * PIX_PER_BANK * done_count;
          run_row(1, 64, 0);
          row_cfg[0] = random_cfg();
          run_row(0, 64, 0);
        end
      end
      "stress": begin
        // results back to back at the slot rate
        for (int row = 0; row < 6; row++) begin
          row_cfg[row%2] = random_cfg();
          run_row(row % 2, NUM_BANKS, 0);
        end
      end
      "pair": begin
        // coarse results of two rows back to back, as in an interleaved run,
        // each row writing its own parity's table with one done each, in order
        for (int pair = 0; pair < 4; pair++) begin
          automatic int done_before = done_count;
          row_cfg[0] = random_cfg();
          row_cfg[1] = random_cfg();
          run_row(0, (pair < 2) ? NUM_BANKS : 64, pair == 0, 1'b1);
          run_row(1, (pair < 2) ? NUM_BANKS : 64, pair == 0, 1'b1);
          repeat (DONE_LIMIT + 4) @(posedge clk);
          if (done_count != done_before + 2 || done_parity_q.size() != 0) begin
            $error("row pair %0d gave %0d done pulses, %0d rows without one", pair,
                   done_count - done_before, done_parity_q.size());
            errors++;
          end
          compare_parity(0, "parity 0 after the pair");
          compare_parity(1, "parity 1 after the pair");
        end
      end
      "place": begin
        // 128 coarse bins of 2 ns, four windows of 64 bins at 125 ps: wide windows
        // that meet often, at the full pixel rate of 64 cycles
        cfg_a              = '0;
        cfg_a.coarse_bins  = 10'd128;
        cfg_a.coarse_width = 2'd1;
        cfg_a.fine_bins    = 7'd64;
        cfg_a.fine_width   = 2'd1;
        cfg_a.num_windows  = 3'd4;
        row_cfg[0] = cfg_a;
        run_row(0, 64, 1);

        // the other parity with another setting, parity 0 must hold
        row_cfg[1] = random_cfg();
        run_row(1, 64, 1);

        // rewrite parity 0 under a new setting while parity 1 is checked
        for (int row = 2; row < 8; row++) begin
          row_cfg[row%2] = random_cfg();
          run_row(row % 2, 64, row < 4);
        end
      end
      default: $fatal(1, "no case selected, +test=NAME expected");
    endcase

    if (taken != 8 * PIX_PER_BANK * done_count || done_count == 0) begin
      $error("%0d results taken for %0d rows", taken, done_count);
      errors++;
    end
    if (placed_count == 0 || moved_count == 0 || dropped_count == 0
        || clip_lo_count == 0 || clip_hi_count == 0 || retro_placed_count == 0) begin
      $error("cases not reached: placed %0d moved %0d dropped %0d clipped %0d %0d", placed_count,
             moved_count, dropped_count, clip_lo_count, clip_hi_count);
      errors++;
    end
    $display(
      "rows %0d, placed %0d, moved %0d, dropped %0d, clipped low %0d high %0d, max wait %0d, done after %0d edges",
      done_count, placed_count, moved_count, dropped_count, clip_lo_count, clip_hi_count, max_wait,
      done_delay_max);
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
