// =============================================================================
// tb_env_model.sv : lower model layers and the floating-point model
// =============================================================================

module tb_env_model;

  timeunit 1ns; timeprecision 1ps;

  import mlh_tb_pkg::*;
  import mlh_model_pkg::*;
  import mlh_lane_model_pkg::*;

  localparam int NUM_PIXELS = 32;
  localparam int NUM_ECHOES = 2;

  int errors = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Register words against the reset values of the register map
  // ---------------------------------------------------------------------------
  task automatic check_words();
    mlh_row_cfg c;
    c = new(128, 4);
    check(c.word(REG_ROW_COARSE) == 32'h00401100, "ROW_COARSE default word");
    check(c.word(REG_ROW_FINE) == 32'h00404120, "ROW_FINE default word");
    check(c.word(REG_ROW_TIMING) == 32'h04000708, "ROW_TIMING default word");
    check(c.word(REG_ROW_REF) == 32'h04000040, "ROW_REF default word");
    check(c.word(REG_ROW_SHOT) == 32'h000030FF, "ROW_SHOT default word");
    check(c.word(REG_ROW_PILEUP) == 32'h00000000, "ROW_PILEUP default word");
    check(c.word(REG_ROW_AMBIENT) == 32'h00010020, "ROW_AMBIENT default word");
    check(c.word(REG_ROW_PEAK) == 32'h04000003, "ROW_PEAK default word");
    check(c.word(REG_ROW_TAPS_LO) == 32'h00010201, "ROW_TAPS_LO default word");
    check(c.rules(4) == 0, $sformatf("default set breaks rules 0x%03h", c.rules(4)));
    c.coarse_width = 3;
    c.fine_width   = 3;
    c.coarse_bins  = 512;
    check(c.rules(4) == (1 << 7), $sformatf("512 bins of 8 ns give rules 0x%03h", c.rules(4)));
    c.coarse_bins = 246;
    check(c.rules(4) == 0, "246 bins of 8 ns refused");
    c.coarse_bins = 247;
    check(c.rules(4) == (1 << 7), "247 bins of 8 ns accepted");
    c.coarse_bins = 128;
    c.fine_bins   = 64;
    c.fine_width  = 0;
    check(c.rules(4) == (1 << 10), "64 fine bins of 62.5 ps with 8 ns coarse bins accepted");

    // coincidence settings and rule 13
    c = new(128, 4);
    check(c.word(REG_ROW_COINC) == ROW_COINC_RESET, "ROW_COINC default word");
    c.coinc_en = 1'b1;
    check(c.rules(4) == (1 << 13), "filtered row with dead spans of 0 accepted");
    c.coarse_dead_span = 4;
    check(c.rules(4) == (1 << 13), "filtered row with a fine dead span of 0 accepted");
    c.fine_dead_span = 8;
    check(c.rules(4) == 0, $sformatf("filtered row with dead spans refused 0x%04h", c.rules(4)));
    c.coinc_min = 3;
    check(c.rules(4) == (1 << 13), "coinc_min of 3 accepted");
    c.coinc_min = 0;
    check(c.rules(4) == (1 << 13), "coinc_min of 0 accepted");
    c.coinc_en = 1'b0;
    check(c.rules(4) == 0, "unfiltered row refused for its coinc_min");
  endtask

  // ---------------------------------------------------------------------------
  // Dither register
  // ---------------------------------------------------------------------------
  task automatic check_dither();
    mlh_dither_model d;
    d = new();
    check(d.lfsr == 16'hACE1, "dither register reset value");
    d.step();
    check(d.lfsr == 16'h59C3, $sformatf("dither register after one step 0x%04h", d.lfsr));
  endtask

  // ---------------------------------------------------------------------------
  // Event path from hand-made pin records
  // ---------------------------------------------------------------------------
  mlh_pin_log log;
  mlh_model   model;

  function automatic void send(int port, longint cycle, logic [31:0] w, bit bad_lower = 1'b0);
    log.halves.push_back('{cycle, port, 1'b0, w[31:16], ^w[31:16]});
    log.halves.push_back('{cycle + 1, port, 1'b1, w[15:0], (^w[15:0]) ^ bad_lower});
  endfunction

  task automatic check_event_path();
    log   = new();
    model = new(NUM_PIXELS, 2, NUM_ECHOES);

    // one shot, dither 10, reference 40, default row of 2 ns coarse bins
    log.fires.push_back('{100, 10, 0});
    log.strobes.push_back('{105, 40});

    // corrected time 250 is bin 7, -5 is out of window
    send(0, 120, event_word(3, 300, 20, 0, 1'b1));
    send(0, 124, event_word(3, 45, 20, 0, 1'b0));
    send(1, 120, event_word(20, 50 + 3200, 9, 0, 1'b1));
    // lower half with bad parity names pixel 21, good lower half alone slips
    send(1, 130, event_word(21, 400, 9, 0, 1'b1), 1'b1);
    log.halves.push_back('{140, 1, 1'b1, 16'h0000, 1'b0});
    // pixel 22 loses its first event, so its next one is an orphan
    send(1, 150, event_word(22, 600, 9, 0, 1'b0));
    // a stray strobe long after the shot
    log.strobes.push_back('{400, 40});
    model.run(log);

    check(model.rows.size() == 1 && model.rows[0].valid[0] == 1, "one row with one valid shot");
    check(model.rows[0].hist[3][7] == 1, "coarse bin of a corrected time");
    check(model.rows[0].hist[20][100] == 1, "coarse bin on port 1");
    check(model.stats[STAT_BINNED] == 2 && model.stats[STAT_OUT_OF_WINDOW] == 1, $sformatf(
          "binned %0d, out of window %0d", model.stats[STAT_BINNED], model.stats[STAT_OUT_OF_WINDOW]
          ));
    check(model.stats[8+STAT_P_SINGLE] == 1 && model.stats[8+STAT_P_SLIP] == 1, $sformatf(
          "port 1 single %0d slip %0d", model.stats[8+STAT_P_SINGLE], model.stats[8+STAT_P_SLIP]));
    check(model.rows[0].link_err[0][21] && !model.rows[0].link_err[0][20],
          "link flag of the pixel of a dropped upper half");
    check(model.stats[STAT_ORPHANS] == 1 && model.stats[STAT_DISCARDS] == 1,
          "orphan and its pixel-shot discard");
    check(model.rows[0].discards[0][22] == 1, "discard count of the orphan pixel");
    begin
      int stray;
      int lane;
      stray = 0;
      lane  = 0;
      foreach (model.errs[i]) begin
        stray += model.errs[i].source == SRC_SEQ && model.errs[i].code == 2;
        lane += model.errs[i].source == SRC_LANE && model.errs[i].pixel == 22;
      end
      check(model.stats[STAT_STRAY_STROBES] == 1 && stray == 1, "stray strobe record");
      check(lane == 1, "zero-denominator record of the pixel with its only shot discarded");
    end

    // a second shot with no strobe is invalid by timeout
    log.fires.push_back('{3000, 20, 0});
    model.run(log);
    check(model.stats[STAT_INVALID_SHOTS] == 1 && model.rows[0].valid[0] == 1, "timed-out shot");
  endtask

  // ---------------------------------------------------------------------------
  // Coincidence decisions from hand-made pin records
  // ---------------------------------------------------------------------------
  function automatic void apb_write(longint cycle, logic [11:0] addr, logic [31:0] data);
    log.apb.push_back('{cycle, 1'b1, addr, data, 4'hf, 1'b0, 32'd0});
  endfunction

  // One shot with dither 10 and reference 40, so a calibrated time is the
  // stamp less 50 and the pixel's offset. Hold 470, window 16, one partner.
  task automatic check_coincidence();
    int rejects[int];
    log   = new();
    model = new(NUM_PIXELS, 2, NUM_ECHOES);
    apb_write(10, REG_ROW_PILEUP, 32'h0004_0800);
    apb_write(12, REG_ROW_COINC, 32'h0001_1011);
    apb_write(14, REG_GLB_COINC, 32'd470);
    apb_write(15, REG_CAL + 12'(4 * 21), 32'd30);
    apb_write(16, REG_CTRL, 32'(1 << CTRL_COMMIT));
    apb_write(60, REG_CTRL, 32'(1 << CTRL_RUN_START));
    log.fires.push_back('{100, 10, 0});
    log.strobes.push_back('{105, 40});

    // port 0: pixels 3 and 4 are partners, pixel 5 is too late for 4, the
    // second event of pixel 3 has no partner, pixels 10 and 11 are partners
    // before the window, pixel 8 is an orphan and still a partner of 9, and
    // pixels 0 and 1 at the row end are too far apart in time
    send(0, 120, event_word(3, 300, 20, 0, 1'b1));
    send(0, 122, event_word(4, 310, 20, 0, 1'b1));
    send(0, 124, event_word(5, 400, 20, 0, 1'b1));
    send(0, 126, event_word(3, 1500, 20, 0, 1'b0));
    send(0, 150, event_word(8, 500, 20, 0, 1'b0));
    send(0, 152, event_word(9, 505, 20, 0, 1'b1));
    send(0, 160, event_word(0, 600, 20, 0, 1'b1));
    send(0, 162, event_word(1, 700, 20, 0, 1'b1));
    send(0, 170, event_word(10, 45, 20, 0, 1'b1));
    send(0, 172, event_word(11, 47, 20, 0, 1'b1));
    // outside the coarse range (8,192 steps) and alone: pixel 6 before it,
    // pixel 12 past its end, where it is still the only partner of pixel 13
    send(0, 174, event_word(6, 30, 20, 0, 1'b1));
    send(0, 176, event_word(12, 8250, 20, 0, 1'b1));
    send(0, 178, event_word(13, 8235, 20, 0, 1'b1));
    // pixels 14 and 15 late on port 0, exactly the hold after pixel 16 on port 1
    send(0, 600, event_word(15, 1000, 20, 0, 1'b1));
    send(0, 602, event_word(14, 1003, 20, 0, 1'b1));

    // port 1: pixel 16 pairs with 17 only; 20 and 21 are one cycle short of the hold and
    // 16 steps apart after the offset of 21; 22 pairs with 21; 23 is alone;
    // pixel 18 loses its lower half to a parity error
    send(1, 130, event_word(16, 1005, 20, 0, 1'b1));
    send(1, 140, event_word(17, 1010, 20, 0, 1'b1));
    send(1, 150, event_word(18, 1010, 20, 0, 1'b1), 1'b1);
    send(1, 200, event_word(20, 2000, 20, 0, 1'b1));
    send(1, 669, event_word(21, 2046, 20, 0, 1'b1));
    send(1, 700, event_word(22, 2017, 20, 0, 1'b1));
    send(1, 710, event_word(23, 2040, 20, 0, 1'b1));
    model.run(log);

    check(model.rows.size() == 1 && model.rows[0].cfg.coinc_en, "the row is not filtered");
    check(model.regs.coinc_hold_run == 470, "hold not taken at run start");
    rejects[5]  = 1;
    rejects[3]  = 1;
    rejects[0]  = 1;
    rejects[1]  = 1;
    rejects[23] = 1;
    for (int p = 0; p < NUM_PIXELS; p++) begin
      int expected;
      expected = rejects.exists(p) ? rejects[p] : 0;
      check(model.rows[0].reject[0][p] == expected, $sformatf(
            "pixel %0d: %0d coarse rejects, %0d expected", p, model.rows[0].reject[0][p], expected));
    end
    check(model.stats[STAT_COINC_REJECTS] == 5, $sformatf(
          "COINC_REJECTS %0d, 5 expected", model.stats[STAT_COINC_REJECTS]));
    check(model.coinc_events == 15 && model.coinc_pairs == 8, $sformatf(
          "%0d coincident events in %0d pairs, 15 in 8 expected", model.coinc_events,
          model.coinc_pairs));
    check(model.coinc_outside == 4, $sformatf("%0d events outside the coarse range, 4 expected",
                                              model.coinc_outside));
    check(model.rows[0].oow[0][10] == 1 && model.rows[0].oow[0][11] == 1
          && model.rows[0].oow[0][6] == 1 && model.rows[0].oow[0][12] == 1
          && model.rows[0].oow[0][3] == 0 && model.rows[0].oow[0][13] == 0,
          "out-of-window totals");
    check(model.rows[0].hist[3][7] == 1 && model.rows[0].hist[15][29] == 1
          && model.rows[0].hist[21][61] == 1 && model.rows[0].hist[13][255] == 1,
          "coincident events not binned");
    check(model.stats[STAT_ORPHANS] == 1 && model.rows[0].discards[0][8] == 1,
          "orphan partner not counted as an orphan");
    check(model.rows[0].link_err[0][17] && model.rows[0].link_err[0][18]
          && model.rows[0].link_err[0][19] && !model.rows[0].link_err[0][16],
          "link flags of the neighbors of pixel 18");
    check(model.rows[0].rec2[5] == {7'd5, 57'd0, 16'd1, 16'd0, 16'd0, 16'd0},
          $sformatf("totals beat of pixel 5 0x%032h", model.rows[0].rec2[5]));
    begin
      logic [127:0] h;
      h = header_beat(model.rows[0], NUM_PIXELS, NUM_ECHOES);
      check(h[51:40] == {1'b1, 2'd1, 8'd16, 1'b1}, $sformatf("header bits 51:40 0x%03h", h[51:40]));
    end
    check(model.rows[0].discards[0][15] == 0, "pixel 15 discarded with both ports up");

    // port 1 loses lock in the shot, which closes pixel 15 of port 0
    for (int i = 0; i < 8; i++) log.halves.push_back('{800 + i, 1, 1'b0, 16'h0001, 1'b0});
    send(0, 900, event_word(15, 3000, 20, 0, 1'b0));
    model.run(log);
    check(model.stats[8+STAT_P_DOWN] == 1, "port 1 did not go down");
    check(model.rows[0].discards[0][15] == 1 && model.rows[0].link_err[0][15],
          "pixel 15 next to the down port lost no pixel-shot or has no link flag");
    check(model.rows[0].discards[0][14] == 0 && !model.rows[0].link_err[0][14],
          "pixel 14 changed by the down port");
    check(model.stats[STAT_ORPHANS] == 2, $sformatf(
          "%0d orphans, the late event of pixel 15 is the second", model.stats[STAT_ORPHANS]));
    check(model.rows[0].hist[15][29] == 1, "pixel 15 lost its event before the port went down");
  endtask

  // ---------------------------------------------------------------------------
  // Port overrun taken from monitor records
  // ---------------------------------------------------------------------------
  // The first event of pixel 3 reaches the router four cycles after its lower
  // half (cycle 121), so a record at cycle 125 on port 0 names it, and its
  // coarse flag rises in the next cycle. The record on port 1 names no event.
  task automatic check_overrun();
    mlh_err_rec found[$];
    overrun_pins.push_back('{125, 0, 0, 1'b1});
    overrun_pins.push_back('{5000, 1, 0, 1'b1});
    overrun_flag_pins.push_back('{126, 0, 3});
    model.run(log);
    overrun_pins.delete();
    overrun_flag_pins.delete();

    check(model.rows[0].hist[3][7] == 0 && model.stats[STAT_BINNED] == 1,
          "event lost to overrun still binned");
    check(model.stats[STAT_P_OVERRUN] == 1 && model.stats[8+STAT_P_OVERRUN] == 0, $sformatf(
          "overrun statistics %0d and %0d, 1 and 0 expected",
          model.stats[STAT_P_OVERRUN],
          model.stats[8+STAT_P_OVERRUN]
          ));
    check(model.rows[0].overrun[0][3] && !model.rows[0].overrun[1][3] && model.rows[0].discards[0][3] == 0,
          "overrun flag in the coarse half without a discard");
    check(model.regs.irq_set[IRQ_OVERRUN].size() == 1, "overrun interrupt");
    foreach (model.errs[i]) if (model.errs[i].source == SRC_ROUTER) found.push_back(model.errs[i]);
    check(found.size() == 1, $sformatf("%0d router error records, 1 expected", found.size()));
    if (found.size() == 1)
      check(found[0].beat() == {4'hE, 4'd3, 8'd1, 7'd3, 1'b1, 8'd0, 32'd0, 64'd0}, $sformatf(
            "router error record 0x%032h", found[0].beat()));
    check(model.overrun_misses.size() == 1, $sformatf(
          "%0d unmatched overrun records reported, 1 expected", model.overrun_misses.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard on a packet built from the model
  // ---------------------------------------------------------------------------
  task automatic check_scoreboard();
    mlh_scoreboard         board;
    logic          [127:0] beats [$];
    bit                    lasts [$];
    mlh_err_rec            errs  [$];
    mlh_row                row;
    board = new(NUM_PIXELS, NUM_ECHOES);
    row   = model.rows[0];
    beats.push_back(header_beat(row, NUM_PIXELS, NUM_ECHOES));
    lasts.push_back(1'b0);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      beats.push_back(row.rec0[p]);
      lasts.push_back(1'b0);
      beats.push_back(row.rec1[p]);
      lasts.push_back(1'b0);
    end
    beats.push_back({4'hF, 16'd0, 16'd0, 16'd0, 76'd0});
    lasts.push_back(1'b1);
    board.check_packet(row, beats, lasts, 0, beats.size(), errs, 0);
    check(board.mismatches == 0, $sformatf("%0d mismatches on a model packet", board.mismatches));

    // a wrong range, a wrong flag and a missing TLAST are each caught
    board.quiet = 1'b1;
    beats[1+2*7][51:33] = beats[1+2*7][51:33] ^ 19'd1;
    beats[2+2*9][104+FLAG_LINK_ERR] = ~beats[2+2*9][104+FLAG_LINK_ERR];
    lasts[lasts.size()-1] = 1'b0;
    board.check_packet(row, beats, lasts, 0, beats.size(), errs, 0);
    check(board.mismatches == 3, $sformatf(
          "%0d mismatches on a corrupted packet, 3 expected", board.mismatches));
  endtask

  // ---------------------------------------------------------------------------
  // Ghost settings, rule 14 and the ROW_GHOST register
  // ---------------------------------------------------------------------------
  task automatic check_ghost_words();
    mlh_row_cfg   c;
    mlh_reg_model regs;
    mlh_row_cfg   set;
    pin_apb_t     apb  [$];
    c = new(128, 4);
    check(c.word(REG_ROW_GHOST) == ROW_GHOST_RESET, $sformatf(
          "ROW_GHOST default word 0x%08h", c.word(REG_ROW_GHOST)));
    c.set_word(REG_ROW_GHOST, 32'hABC7_F871);
    check(c.ghost_en && c.ghost_tol == 7 && c.ghost_span == 8 && c.ghost_ratio == 127
          && c.ghost_thresh == 12'hABC, "ROW_GHOST fields of a written word");
    check(c.word(REG_ROW_GHOST) == 32'hABC7_F871, "ROW_GHOST word read back");
    check(c.rules(4) == 0, $sformatf("ghost row with a span of 8 refused 0x%04h", c.rules(4)));
    c.ghost_span = 1;
    check(c.rules(4) == 0, "ghost row with a span of 1 refused");
    c.ghost_span = 0;
    check(c.rules(4) == (1 << 14), "ghost row with a span of 0 accepted");
    c.ghost_span = 9;
    check(c.rules(4) == (1 << 14), "ghost row with a span of 9 accepted");
    c.ghost_span = 15;
    check(c.rules(4) == (1 << 14), "ghost row with a span of 15 accepted");
    c.ghost_en = 1'b0;
    check(c.rules(4) == 0, "row without rejection refused for its span");

    // Reads, a refused span, writes refused while the commit checks and while
    // it is pending, and the committed set at the next row start. A commit
    // checks for NUM_PIXELS + 4 cycles.
    apb.push_back('{10, 1'b0, REG_ROW_GHOST, 32'd0, 4'h0, 1'b0, ROW_GHOST_RESET});
    apb.push_back('{12, 1'b1, REG_ROW_GHOST, 32'h4004_0901, 4'hf, 1'b0, 32'd0});
    apb.push_back('{14, 1'b0, REG_ROW_GHOST, 32'd0, 4'h0, 1'b0, 32'h4004_0901});
    apb.push_back('{16, 1'b0, 12'h074, 32'd0, 4'h0, 1'b1, 32'd0});
    apb.push_back('{17, 1'b1, 12'h074, 32'd1, 4'hf, 1'b1, 32'd0});
    apb.push_back('{18, 1'b1, REG_CTRL, 32'(1 << CTRL_COMMIT), 4'hf, 1'b0, 32'd0});
    apb.push_back('{20, 1'b1, REG_ROW_GHOST, 32'h4004_0201, 4'hf, 1'b1, 32'd0});
    apb.push_back('{22, 1'b0, REG_ROW_GHOST, 32'd0, 4'h0, 1'b0, 32'h4004_0901});
    apb.push_back('{60, 1'b1, REG_ROW_GHOST, 32'h1234_5871, 4'hf, 1'b0, 32'd0});
    apb.push_back('{61, 1'b1, REG_ROW_GHOST, 32'h0000_0700, 4'h2, 1'b0, 32'd0});
    apb.push_back('{62, 1'b1, REG_CTRL, 32'(1 << CTRL_COMMIT), 4'hf, 1'b0, 32'd0});
    apb.push_back('{120, 1'b1, REG_ROW_GHOST, 32'd0, 4'hf, 1'b1, 32'd0});
    apb.push_back('{121, 1'b0, REG_ROW_GHOST, 32'd0, 4'h0, 1'b0, 32'h1234_0771});
    regs = new(NUM_PIXELS, 2, NUM_ECHOES);
    regs.reset(apb);
    regs.advance(60);
    check(regs.commit_refused && regs.commit_rules == (1 << 14), $sformatf(
          "commit with a span of 9: refused %0d, rules 0x%04h", regs.commit_refused,
          regs.commit_rules));
    set = regs.row_start(0, 200);
    check(regs.commit_row == 0 && set.ghost_en && set.ghost_span == 7 && set.ghost_tol == 7
          && set.ghost_ratio == 8'h40 && set.ghost_thresh == 12'h123, $sformatf(
          "committed ghost set 0x%08h", set.word(REG_ROW_GHOST)));
    check(regs.slverr_errors == 0, $sformatf("%0d register answers differ from the map",
                                             regs.slverr_errors));
    foreach (regs.slverr_notes[i]) $display("  %s", regs.slverr_notes[i]);
  endtask

  // ---------------------------------------------------------------------------
  // Photon estimate
  // ---------------------------------------------------------------------------
  // The table error is one unit plus half the mantissa interval, which is at
  // most one unit (1/256 photon), so no estimate is more than two units off.
  task automatic check_lambda();
    int  last;
    real worst;
    check(lm_table_e(15) == 2662 && lm_table_f(0) == 176 && lm_table_f(127) == 1, $sformatf(
          "E[15] %0d, F[0] %0d, F[127] %0d", lm_table_e(15), lm_table_f(0), lm_table_f(127)));
    check(lm_lambda(0) == 0, "estimate at prob 0");
    check(lm_lambda(1) == 1, $sformatf("estimate at prob 1 is %0d", lm_lambda(1)));
    check(lm_lambda(32768) == 176, $sformatf("estimate at prob 32768 is %0d", lm_lambda(32768)));
    check(lm_lambda(49152) == 353, $sformatf("estimate at prob 49152 is %0d", lm_lambda(49152)));
    check(lm_lambda(65535) == 2838, $sformatf("estimate at prob 65535 is %0d", lm_lambda(65535)));
    last  = 0;
    worst = 0.0;
    for (int p = 1; p < 65536; p++) begin
      int  l;
      real error;
      l     = lm_lambda(p);
      error = real'(l) + 256.0 * $ln(1.0 - real'(p) / 65536.0);
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
      if (l < last || l > 2838) begin
        check(1'b0, $sformatf("estimate %0d at prob %0d after %0d", l, p, last));
        break;
      end
      last = l;
    end
    check(worst <= 2.0, $sformatf("estimate off by %0.3f units", worst));
  endtask

  // ---------------------------------------------------------------------------
  // Ghost decision of a hand-made row
  // ---------------------------------------------------------------------------
  localparam int GHOST_PIXELS = 16;

  // probabilities of exact estimates, worked from the tables
  localparam int PROB_1500 = 65349;
  localparam int PROB_1096 = 64629;
  localparam int PROB_1028 = 64353;
  localparam int PROB_1023 = 64329;
  localparam int PROB_275 = 43137;
  localparam int PROB_274 = 43009;
  localparam int PROB_258 = 41601;
  localparam int PROB_257 = 41473;
  localparam int PROB_100 = 20993;
  localparam int PROB_26 = 6145;
  localparam int PROB_25 = 5889;
  localparam int PROB_10 = 2305;
  localparam int PROB_5 = 1025;

  function automatic void cand(mlh_lane_coarse z, int j, int bin, int prob, bit cap = 1'b0);
    z.cand_valid[j]  = 1'b1;
    z.cand_bin[j]    = bin;
    z.cand_prob[j]   = prob;
    z.cand_cap[j]    = cap;
    z.cand_lambda[j] = lm_lambda(prob);
  endfunction

  function automatic string bits_of(mlh_lane_coarse z, string what);
    string s;
    s = "";
    for (int j = 0; j < LM_CANDS; j++) begin
      bit b;
      case (what)
        "retro":  b = z.cand_retro[j];
        "source": b = z.cand_source[j];
        default:  b = z.cand_ghost[j];
      endcase
      s = {s, b ? "1" : (z.cand_valid[j] ? "0" : ".")};
    end
    return s;
  endfunction

  // T = 1028, q = 64, D = 2 and B = 1. Pixel 3 holds two sources (estimates
  // 1096 and 1028) and a third retroreflector at bin 20 that is not a source.
  // Pixel 12 is a source only because its strongest candidate is at the cap.
  function automatic void ghost_scene(ref mlh_lane_coarse pix[]);
    foreach (pix[p]) begin
      pix[p]       = new();
      pix[p].denom = 100;
    end
    cand(pix[0], 0, 100, PROB_5);
    cand(pix[1], 0, 99, PROB_275);
    cand(pix[1], 1, 48, PROB_100);
    cand(pix[1], 2, 49, PROB_257);
    cand(pix[2], 0, 100, PROB_100);
    cand(pix[2], 1, 50, PROB_100);
    cand(pix[2], 2, 101, PROB_5);
    cand(pix[3], 0, 100, PROB_1096);
    cand(pix[3], 1, 50, PROB_1028);
    cand(pix[3], 2, 20, PROB_1500);
    cand(pix[3], 3, 200, PROB_1023);
    cand(pix[4], 0, 20, PROB_10);
    cand(pix[4], 1, 51, PROB_100);
    cand(pix[4], 2, 102, PROB_100);
    cand(pix[4], 3, 100, PROB_100, 1'b1);
    cand(pix[4], 4, 99, PROB_5);
    cand(pix[4], 5, 230, PROB_5);
    cand(pix[4], 6, 101, PROB_10);
    cand(pix[4], 7, 49, PROB_258);
    cand(pix[5], 0, 101, PROB_274);
    cand(pix[5], 1, 150, PROB_100);
    cand(pix[6], 0, 100, PROB_100);
    cand(pix[7], 0, 50, PROB_5);
    cand(pix[10], 0, 300, PROB_5);
    cand(pix[12], 0, 300, PROB_100, 1'b1);
    cand(pix[13], 0, 301, PROB_25);
    cand(pix[13], 1, 299, PROB_26);
    cand(pix[13], 2, 300, PROB_10, 1'b1);
    cand(pix[14], 0, 300, PROB_10);
    cand(pix[15], 0, 300, PROB_10);
  endfunction

  task automatic check_ghost_row();
    mlh_row_cfg     rc;
    mlh_lane_cfg    lcfg;
    mlh_lane_model  lanes;
    mlh_lane_coarse pix      [];
    mlh_row         row;
    mlh_model       m;
    string          ghosts   [GHOST_PIXELS];
    string          retros   [GHOST_PIXELS];
    int             count    [GHOST_PIXELS];
    int             valid;

    rc                = new(GHOST_PIXELS, 4);
    rc.coarse_bins    = 512;
    rc.coarse_width   = 0;
    rc.ghost_en       = 1'b1;
    rc.ghost_thresh   = 1028;
    rc.ghost_ratio    = 64;
    rc.ghost_span     = 2;
    rc.ghost_tol      = 1;
    lcfg              = rc.lane();
    lcfg.num_pixels   = GHOST_PIXELS;
    lanes             = new(4);
    pix               = new[GHOST_PIXELS];
    ghost_scene(pix);
    check(pix[3].cand_lambda[0] == 1096 && pix[3].cand_lambda[1] == 1028
          && pix[5].cand_lambda[0] == 274 && pix[1].cand_lambda[0] == 275
          && pix[1].cand_lambda[2] == 257 && pix[4].cand_lambda[7] == 258
          && pix[13].cand_lambda[0] == 25 && pix[13].cand_lambda[1] == 26,
          "estimates of the hand-made row");
    lanes.ghost_row(lcfg, pix);

    // expected ghost bits in list order, '.' for a candidate that is not valid
    foreach (ghosts[p]) begin
      ghosts[p] = "........";
      retros[p] = "........";
      count[p]  = 0;
    end
    ghosts[0]  = "0.......";
    ghosts[1]  = "001.....";
    ghosts[2]  = "111.....";
    ghosts[3]  = "0000....";
    ghosts[4]  = "01001010";
    ghosts[5]  = "10......";
    ghosts[6]  = "0.......";
    ghosts[7]  = "0.......";
    ghosts[10] = "1.......";
    ghosts[12] = "0.......";
    ghosts[13] = "100.....";
    ghosts[14] = "1.......";
    ghosts[15] = "0.......";
    count[1]   = 1;
    count[2]   = 3;
    count[4]   = 3;
    count[5]   = 1;
    count[10]  = 1;
    count[13]  = 1;
    count[14]  = 1;
    // characters of an array element change through a copy, because the
    // coverage build cannot assign into an element's character
    foreach (retros[p]) begin
      string text;
      text = retros[p];
      for (int j = 0; j < LM_CANDS; j++) if (pix[p].cand_valid[j]) text.putc(j, "0");
      retros[p] = text;
    end
    retros[3]  = "1110....";
    retros[12] = "1.......";
    for (int p = 0; p < GHOST_PIXELS; p++) begin
      check(bits_of(pix[p], "ghost") == ghosts[p], $sformatf(
            "pixel %0d ghosts %s, %s expected", p, bits_of(pix[p], "ghost"), ghosts[p]));
      check(bits_of(pix[p], "retro") == retros[p], $sformatf(
            "pixel %0d retroreflectors %s, %s expected", p, bits_of(pix[p], "retro"), retros[p]));
      check(pix[p].ghosts == count[p], $sformatf(
            "pixel %0d ghost count %0d, %0d expected", p, pix[p].ghosts, count[p]));
    end
    check(bits_of(pix[3], "source") == "1100....", $sformatf(
          "pixel 3 sources %s", bits_of(pix[3], "source")));
    check(bits_of(pix[12], "source") == "1.......", "capped strongest candidate not a source");

    // placement from the candidates left, in order, with their retroreflector bits
    check(pix[4].use_bin[0] == 20 && pix[4].use_bin[1] == 102 && pix[4].use_bin[2] == 100
          && pix[4].use_bin[3] == 230 && pix[4].use_valid.sum() with (int'(item)) == 4,
          $sformatf("pixel 4 placed from bins %0d %0d %0d %0d", pix[4].use_bin[0],
                    pix[4].use_bin[1], pix[4].use_bin[2], pix[4].use_bin[3]));
    check(pix[2].win_valid.sum() with (int'(item)) == 0, "pixel 2 of ghosts only has a window");
    check(pix[5].win_valid[0] && !pix[5].win_valid[1] && pix[5].use_bin[0] == 150,
          "pixel 5 window not moved to its second candidate");
    check(pix[3].win_valid.sum() with (int'(item)) == 4 && pix[3].win_retro[0]
          && pix[3].win_retro[1] && pix[3].win_retro[2] && !pix[3].win_retro[3],
          "retroreflector bits of the windows of pixel 3");
    check(pix[12].win_valid[0] && pix[12].win_retro[0], "window of the capped source");

    // statistic and notes
    m   = new(GHOST_PIXELS, 2, 4);
    row = new(4, rc, GHOST_PIXELS, 0);
    foreach (pix[p]) row.zoom[p] = pix[p];
    m.ghost_pass(row);
    valid = 0;
    foreach (pix[p]) valid += pix[p].cand_valid.sum() with (int'(item));
    check(m.stats[STAT_GHOSTS] == 11, $sformatf("GHOSTS %0d, 11 expected", m.stats[STAT_GHOSTS]));
    check(m.ghost_notes.size() == valid, $sformatf(
          "%0d ghost notes for %0d valid candidates", m.ghost_notes.size(), valid));
    foreach (m.ghost_notes[i]) begin
      ghost_note_t n;
      n = m.ghost_notes[i];
      if (n.pixel != 3 || n.cand != 1) continue;
      check(n.row == 4 && n.parity == 0 && n.bin == 50 && n.prob == PROB_1028 && !n.cap
            && n.lambda == 1028 && n.retro && n.source && !n.ghost, "note of pixel 3 candidate 1");
    end

    // the same candidates in a row without rejection
    rc.ghost_en   = 1'b0;
    lcfg.ghost_en = 1'b0;
    ghost_scene(pix);
    lanes.ghost_row(lcfg, pix);
    foreach (pix[p]) begin
      check(pix[p].ghosts == 0 && bits_of(pix[p], "ghost") == bits_of(pix[p], "retro"),
            $sformatf("pixel %0d has ghosts or retroreflectors without rejection", p));
      for (int w = 0; w < 4; w++)
      check(pix[p].use_valid[w] == pix[p].cand_valid[w] && pix[p].use_bin[w] == pix[p].cand_bin[w]
            && !pix[p].win_retro[w], $sformatf("pixel %0d window %0d without rejection", p, w));
    end
    m.ghost_notes.delete();
    m.stats[STAT_GHOSTS] = 0;
    foreach (pix[p]) row.zoom[p] = pix[p];
    m.ghost_pass(row);
    check(m.stats[STAT_GHOSTS] == 0 && m.ghost_notes.size() == 0,
          "statistic or notes of a row without rejection");
  endtask

  // ---------------------------------------------------------------------------
  // Third beat and header of a ghost row
  // ---------------------------------------------------------------------------
  // Pixel 3 of the row above has windows from retroreflectors 0 to 2. Only
  // windows 1 and 3 find an echo, so slot 0 takes the bit of window 1 and
  // slot 1 that of window 3.
  task automatic check_ghost_record();
    mlh_row_cfg     rc;
    mlh_lane_cfg    lcfg;
    mlh_lane_model  lanes;
    mlh_lane_coarse pix       [];
    mlh_lane_record rec;
    mlh_row         row;
    mlh_scoreboard  board;
    int             fine_hist [LM_WINDOWS] [LM_FINE_BINS];
    int             tot       [LM_WINDOWS];
    logic   [127:0] b;
    logic   [127:0] h;
    logic   [127:0] beats     [$];
    bit             lasts     [$];
    mlh_err_rec     errs      [$];

    rc              = new(GHOST_PIXELS, 4);
    rc.coarse_bins  = 512;
    rc.coarse_width = 0;
    rc.ghost_en     = 1'b1;
    rc.ghost_thresh = 1028;
    lcfg            = rc.lane();
    lanes           = new(4);
    pix             = new[GHOST_PIXELS];
    ghost_scene(pix);
    lanes.ghost_row(lcfg, pix);
    row = new(6, rc, GHOST_PIXELS, 0);
    tot = '{0, 0, 0, 0};
    for (int p = 0; p < GHOST_PIXELS; p++) begin
      fine_hist = '{default: 0};
      if (p == 3) begin
        fine_hist[1][10] = 50;
        fine_hist[3][12] = 50;
      end
      row.zoom[p]   = pix[p];
      row.record[p] = lanes.fine(lcfg, pix[p], fine_hist, tot, 100, 8'h00);
      row.rec0[p]   = {7'(p), 121'd0};
      row.rec1[p]   = '0;
      row.rec2[p]   = totals_beat(row, p);
    end
    rec = row.record[3];
    check(rec.echoes == 2 && rec.retro[0] && !rec.retro[1] && !rec.retro[2] && !rec.retro[3],
          $sformatf("pixel 3: %0d echoes, slot bits %0d%0d%0d%0d", rec.echoes, rec.retro[3],
                    rec.retro[2], rec.retro[1], rec.retro[0]));
    b = row.rec2[3];
    check(b[71:64] == 8'b0001_0000, $sformatf("third beat of pixel 3 bits 71:64 0x%02h", b[71:64]));
    b = row.rec2[4];
    check(b[71:64] == 8'h03 && b[127:121] == 7'd4, $sformatf(
          "third beat of pixel 4 bits 71:64 0x%02h", b[71:64]));
    row.record[9].retro  = '{1'b0, 1'b1, 1'b0, 1'b1};
    row.record[9].ghosts = 8;
    row.reject[0][9]     = 7;
    b                    = totals_beat(row, 9);
    check(b == {7'd9, 49'd0, 4'b1010, 4'd8, 16'd7, 48'd0}, $sformatf(
          "third beat of slots 1 and 3 with 8 ghosts 0x%032h", b));
    row.record[9].retro  = '{1'b0, 1'b0, 1'b0, 1'b0};
    row.record[9].ghosts = 0;
    row.reject[0][9]     = 0;

    // header, with and without rejection
    row.cfg.ghost_span   = 8;
    row.cfg.ghost_tol    = 7;
    row.cfg.ghost_ratio  = 255;
    row.cfg.ghost_thresh = 12'hABC;
    h = header_beat(row, GHOST_PIXELS, 4);
    check(h[40:0] == {1'b1, 1'b1, 4'd8, 3'd7, 8'd255, 12'hABC, 12'd0}, $sformatf(
          "header bits 40:0 of a ghost row 0x%011h", h[40:0]));
    check(row.beats_per_pixel() == 3, "ghost row with two-beat records");
    row.cfg.ghost_en = 1'b0;
    h = header_beat(row, GHOST_PIXELS, 4);
    check(h[40:0] == 0 && row.beats_per_pixel() == 2, $sformatf(
          "header bits 40:0 without rejection 0x%011h", h[40:0]));
    row.cfg.totals_beat = 1'b1;
    h = header_beat(row, GHOST_PIXELS, 4);
    check(h[40:0] == {1'b1, 40'd0} && row.beats_per_pixel() == 3, $sformatf(
          "header bits 40:0 with the totals beat only 0x%011h", h[40:0]));
    row.cfg.totals_beat = 1'b0;
    row.cfg.ghost_en    = 1'b1;

    // scoreboard on the packet of the row, then with a wrong retroreflector bit and count
    board = new(GHOST_PIXELS, 4);
    beats.push_back(header_beat(row, GHOST_PIXELS, 4));
    lasts.push_back(1'b0);
    for (int p = 0; p < GHOST_PIXELS; p++) begin
      beats.push_back(row.rec0[p]);
      beats.push_back(row.rec1[p]);
      beats.push_back(row.rec2[p]);
      repeat (3) lasts.push_back(1'b0);
    end
    beats.push_back({4'hF, 16'd6, 16'd0, 16'd0, 76'd0});
    lasts.push_back(1'b1);
    board.check_packet(row, beats, lasts, 0, beats.size(), errs, 0);
    check(board.mismatches == 0, $sformatf("%0d mismatches on a ghost row packet",
                                           board.mismatches));
    board.quiet = 1'b1;
    beats[1+3*3+2][68] = 1'b0;
    beats[1+3*4+2][67:64] = 4'd2;
    beats[0][11] = 1'b1;
    board.check_packet(row, beats, lasts, 0, beats.size(), errs, 0);
    check(board.mismatches == 3, $sformatf(
          "%0d mismatches on a corrupted ghost row packet, 3 expected", board.mismatches));
  endtask

  // ---------------------------------------------------------------------------
  // Ghost row from hand-made pin records
  // ---------------------------------------------------------------------------
  // One shot on 16 SPADs, so a bin of h events has prob h x 4,096. Pixel 3
  // holds 15 events in coarse bin 31 (estimate 708, T = 700), pixels 1, 2, 4,
  // 5 and 6 hold 13, 2, 1, 1 and 1 in the same bin (estimates 428, 34, 16, 16,
  // 16). With q = 64 the bound is 177, so pixels 2, 4 and 5 are ghosts, pixel
  // 1 is above the ratio and pixel 6 is beyond D = 2.
  task automatic check_ghost_pins();
    int events[int];
    int cycle;
    log   = new();
    model = new(NUM_PIXELS, 2, NUM_ECHOES);
    apb_write(10, REG_ROW_PILEUP, 32'h0000_0004);
    apb_write(12, REG_ROW_GHOST, 32'h2BC4_0211);
    apb_write(16, REG_CTRL, 32'(1 << CTRL_COMMIT));
    apb_write(60, REG_CTRL, 32'(1 << CTRL_RUN_START));
    log.fires.push_back('{100, 10, 0});
    log.strobes.push_back('{105, 40});
    events[1] = 13;
    events[2] = 2;
    events[3] = 15;
    events[4] = 1;
    events[5] = 1;
    events[6] = 1;
    cycle     = 120;
    foreach (events[p])
    for (int k = 0; k < events[p]; k++) begin
      send(0, cycle, event_word(p, 1050, 20, 0, k == 0));
      cycle += 2;
    end
    model.run(log);

    check(model.rows.size() == 1 && model.rows[0].cfg.ghost_en, "the row does not reject ghosts");
    if (model.rows.size() != 1) return;
    for (int p = 1; p <= 6; p++) begin
      mlh_lane_coarse z;
      int             j;
      bit             ghost;
      z = model.rows[0].zoom[p];
      j = 0;
      while (j < LM_CANDS - 1 && !(z.cand_valid[j] && z.cand_bin[j] == 31)) j++;
      ghost = p == 2 || p == 4 || p == 5;
      check(z.cand_valid[j] && z.cand_bin[j] == 31 && z.cand_prob[j] == 4096 * events[p]
            && z.cand_ghost[j] == ghost && z.cand_retro[j] == (p == 3), $sformatf(
            "pixel %0d bin 31: valid %0d prob %0d estimate %0d retro %0d ghost %0d", p,
            z.cand_valid[j], z.cand_prob[j], z.cand_lambda[j], z.cand_retro[j], z.cand_ghost[j]));
      check(model.rows[0].rec2[p][67:64] == 4'(ghost), $sformatf(
            "third beat ghost count of pixel %0d", p));
    end
    check(model.rows[0].zoom[3].cand_lambda[0] == 708 && model.rows[0].zoom[1].cand_lambda[0] == 428,
          "estimates of pixels 3 and 1");
    check(model.stats[STAT_GHOSTS] == 3, $sformatf("GHOSTS %0d, 3 expected",
                                                 model.stats[STAT_GHOSTS]));
    check(model.ghost_notes.size() > 0 && model.ghost_notes[0].row == 0, "no ghost notes");
    check(model.rows[0].beats_per_pixel() == 3, "ghost row with two-beat records");
  endtask

  initial begin
    int code;
    check_words();
    check_dither();
    check_coincidence();
    check_event_path();
    check_overrun();
    check_scoreboard();
    check_ghost_words();
    check_lambda();
    check_ghost_row();
    check_ghost_record();
    check_ghost_pins();
    void'($system("mkdir -p build/dv_dumps"));
    code = $system("python3 dv/model/accuracy.py --selftest build/dv_dumps");
    check(code == 0, $sformatf("floating-point model self-test exit code %0d", code));
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
