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
    check(c.word(REG_ROW_SHOT) == 32'h000020FF, "ROW_SHOT default word");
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
  // Binning
  // ---------------------------------------------------------------------------
  task automatic check_binning();
    mlh_row_cfg c;
    mlh_row     row;
    event_t     e;
    shot_t      s;
    int         h   [64];
    c              = new(NUM_PIXELS, NUM_ECHOES);
    c.coarse_bins  = 128;
    c.coarse_width = 0;
    c.coarse_shots = 16;
    c.fine_shots   = 16;
    c.cal[3]       = -5;
    row            = new(0, c, NUM_PIXELS, 0);
    s.dither       = 200;
    s.ref_delay    = 40;
    e.pixel        = 3;
    e.shot         = 0;
    e.tot          = 10;

    // corrected time 245 + 5 = 250, bin 15
    e.stamp        = 485;
    row.bin_event(e, s);
    check(row.coarse_hist[3][15] == 1, "coarse bin of a corrected time");

    // below zero and at the window end
    e.stamp = 234;
    row.bin_event(e, s);
    e.stamp = 240 + 2048 - 5;
    row.bin_event(e, s);
    check(row.coarse_oow[3] == 2, $sformatf("out-of-window total %0d, 2 expected", row.coarse_oow[3]
          ));
    e.stamp = 240 + 2047 - 5;
    row.bin_event(e, s);
    check(row.coarse_hist[3][127] == 1, "last coarse bin");

    // saturation
    e.stamp = 485;
    for (int i = 0; i < 5000; i++) row.bin_event(e, s);
    check(row.coarse_hist[3][15] == 4095 && row.saturated[3], "bin does not saturate at 4095");

    // fine window
    e.shot = 20;
    foreach (h[i]) h[i] = 0;
    e.stamp = 240 - 5 + 1000;
    row.bin_event(e, s);
    e.stamp = 240 - 5 + 1003;
    row.bin_event(e, s);
    row.fine_hist(3, 996, h);
    check(h[2] == 1 && h[3] == 1, "fine bins of a window at 996");
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard on a packet built from the model
  // ---------------------------------------------------------------------------
  task automatic check_scoreboard();
    mlh_row_cfg            c;
    mlh_row                row;
    mlh_scoreboard         board;
    logic          [127:0] beats [$];
    bit                    lasts [$];
    c     = new(NUM_PIXELS, NUM_ECHOES);
    row   = new(5, c, NUM_PIXELS, 0);
    board = new(NUM_PIXELS, NUM_ECHOES);
    beats.push_back(header_beat(row, NUM_PIXELS, NUM_ECHOES));
    lasts.push_back(1'b0);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      logic [127:0] b;
      b = '0;
      b[127:121] = 7'(p);
      b[117:110] = 8'(5);
      beats.push_back(b);
      lasts.push_back(1'b0);
      beats.push_back('0);
      lasts.push_back(1'b0);
    end
    beats.push_back({4'hF, 16'd5, 16'd0, 16'd0, 76'd0});
    lasts.push_back(1'b1);
    board.check_packet(row, beats, lasts, 0, beats.size());
    check(board.mismatches == 0, $sformatf("%0d mismatches on a model packet", board.mismatches));

    // one wrong pixel number and a missing TLAST are both caught
    board.quiet = 1'b1;
    beats[1+2*7][127:121] = 7'd8;
    lasts[lasts.size()-1] = 1'b0;
    board.check_packet(row, beats, lasts, 0, beats.size());
    check(board.mismatches == 2, $sformatf(
          "%0d mismatches on a corrupted packet, 2 expected", board.mismatches));
  endtask

  initial begin
    int code;
    check_words();
    check_dither();
    check_binning();
    check_scoreboard();
    void'($system("mkdir -p build/dv_dumps"));
    code = $system("python3 dv/model/accuracy.py --selftest build/dv_dumps");
    check(code == 0, $sformatf("floating-point model self-test exit code %0d", code));
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
