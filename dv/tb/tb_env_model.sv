// =============================================================================
// tb_env_model.sv : lower model layers and the floating-point model
// =============================================================================

module tb_env_model;

  timeunit 1ns; timeprecision 1ps;

  import mlh_tb_pkg::*;
  import mlh_model_pkg::*;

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

  initial begin
    int code;
    check_words();
    check_dither();
    check_coincidence();
    check_event_path();
    check_overrun();
    check_scoreboard();
    void'($system("mkdir -p build/dv_dumps"));
    code = $system("python3 dv/model/accuracy.py --selftest build/dv_dumps");
    check(code == 0, $sformatf("floating-point model self-test exit code %0d", code));
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
