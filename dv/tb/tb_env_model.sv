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
