// =============================================================================
// tb_top_coinc_tests.svh : coincidence-filtered rows at the top level
// =============================================================================

// ===========================================================================
// Settings
// ===========================================================================
// A filtered row needs finite dead spans, or the commit is refused.
function automatic void coinc_set(mlh_row_cfg c, bit enable, int min_count, int window,
                                  bit totals);
  c.coinc_en     = enable;
  c.coinc_min    = min_count;
  c.coinc_window = window;
  c.totals_beat  = totals;
  if (enable && c.coarse_dead_span == 0) c.coarse_dead_span = 16;
  if (enable && c.fine_dead_span == 0) c.fine_dead_span = 8;
endfunction

// taken by the block at the next run start
task automatic coinc_hold(int cycles);
  u_apb.write(REG_GLB_COINC, 32'(cycles));
endtask

// A wall on many pixels can fill a bank queue past its threshold, so the
// model takes the admission decisions seen at the router.
function automatic void coinc_admissions();
`ifndef MLH_GLS
  model.admissions       = u_admit_monitor.log;
  u_admit_monitor.enable = 1'b1;
`endif
endfunction

// ===========================================================================
// Scenes
// ===========================================================================
// no ambient and no pulse spread, so partners follow from the target times
function automatic void coinc_sharp_scene();
  default_scene(0.0, 0.0);
  u_sensor.scene.clear_targets();
  u_sensor.scene.pulse_sigma = 0.0;
endfunction

// the default scene plus a wall across the row a little after range / 2
function automatic void coinc_wall_scene(real ambient, real signal, real wall_signal);
  int wall;
  default_scene(ambient, signal);
  wall = cfg.coarse_range() / 2 + 40;
  for (int p = 0; p < NUM_PIXELS; p++)
    u_sensor.scene.add_target(p, real'(wall + 3 * (p % 3)), wall_signal);
endfunction

// ===========================================================================
// Stream helpers
// ===========================================================================
function automatic logic [127:0] coinc_beat(int packet, int pixel, int beat);
  return u_sink.beats[u_sink.packet_start[packet]+1+pixel_beats(packet)*pixel+beat];
endfunction

// Events that the model found no router record for, or decisions against
// the threshold rule. The scoreboard does not report them itself.
function automatic void coinc_check_admissions();
  foreach (model.admit_faults[i])
    if (i < 10) $error("admission: %s", model.admit_faults[i]);
  check(model.admit_faults.size() == 0, $sformatf("%0d admission faults",
                                                  model.admit_faults.size()));
endfunction

// filter fields of every header against the row's own set, and the pixel
// field and beat count of every record
function automatic void coinc_check_framing();
  coinc_check_admissions();
  for (int r = 0; r < u_sink.packets && r < model.rows.size(); r++) begin
    logic       [127:0] header;
    mlh_row_cfg         c;
    int                 per_record;
    header     = u_sink.beats[u_sink.packet_start[r]];
    c          = model.rows[r].cfg;
    per_record = c.totals_beat ? 3 : 2;
    // an unfiltered row sends its minimum and window as zero, as release 1.1
    check(header[127:124] == BEAT_HEADER && header[51] == c.coinc_en
          && header[50:49] == (c.coinc_en ? 2'(c.coinc_min) : 2'd0)
          && header[48:41] == (c.coinc_en ? 8'(c.coinc_window) : 8'd0)
          && header[40] == c.totals_beat, $sformatf(
          "row %0d header filter fields 0x%03h, set %0d/%0d/%0d/%0d", r, header[51:40],
          c.coinc_en, c.coinc_min, c.coinc_window, c.totals_beat));
    check(packet_beats(r) >= 2 + per_record * NUM_PIXELS, $sformatf(
          "row %0d packet of %0d beats, %0d records of %0d beats expected", r, packet_beats(r),
          NUM_PIXELS, per_record));
    if (packet_beats(r) < 2 + per_record * NUM_PIXELS) continue;
    for (int p = 0; p < NUM_PIXELS; p++)
      for (int b = 0; b < per_record; b += 2)
        check(coinc_beat(r, p, b) [127:121] == 7'(p), $sformatf(
              "row %0d record %0d beat %0d names pixel %0d", r, p, b, coinc_beat(r, p, b) [127:121]));
    check(u_sink.lasts[u_sink.packet_start[r]+packet_beats(r)-1]
          && u_sink.beats[u_sink.packet_start[r]+packet_beats(r)-1][127:124] == BEAT_TRAILER,
          $sformatf("row %0d does not end in a trailer with TLAST", r));
  end
endfunction

// events of one pixel that the sensor delivered intact, by pass of a
// single release row (shot index below the coarse shot count is coarse)
function automatic int coinc_sent(int pixel, int pass);
  int n;
  n = 0;
  foreach (u_sensor.sent[i])
    if (u_sensor.sent[i].pixel == pixel && !u_sensor.sent[i].lost
        && ((u_sensor.sent[i].shot >= cfg.coarse_shots) == pass))
      n++;
  return n;
endfunction

// events whose only neighbor within the window and hold is an event of an
// earlier shot of the same tag, from the sensor's and laser's records, for
// rows without calibration offsets
function automatic int coinc_stale_only(int window, int hold);
  int n;
  n = 0;
  foreach (u_sensor.sent[i]) begin
    event_t e;
    bit     same;
    bit     stale;
    e     = u_sensor.sent[i];
    same  = 1'b0;
    stale = 1'b0;
    if (e.lost) continue;
    foreach (u_sensor.sent[j]) begin
      event_t f;
      int     apart;
      f = u_sensor.sent[j];
      if (f.lost || (f.pixel != e.pixel + 1 && f.pixel + 1 != e.pixel) || f.tag != e.tag) continue;
      apart = (e.stamp - u_laser.shots[e.shot].dither - u_laser.shots[e.shot].ref_delay)
            - (f.stamp - u_laser.shots[f.shot].dither - u_laser.shots[f.shot].ref_delay);
      if (apart < -window || apart > window) continue;
      if (e.sent_cycle - f.sent_cycle >= hold || f.sent_cycle - e.sent_cycle >= hold) continue;
      if (f.shot == e.shot) same = 1'b1;
      else if (f.shot < e.shot) stale = 1'b1;
    end
    n += stale && !same;
  end
  return n;
endfunction

// ===========================================================================
// Tests
// ===========================================================================
task automatic coinc_all_reject();
  // even pixels early and odd ones late, so no event has a partner; a retire
  // time 40 cycles short of the minimum closes the late events' copies at
  // the retire and lets the early ones expire
  int  range;
  longint rejects;
  test_name = "tc_coinc_all_reject";
  quick_cfg(128, 0, 16);
  coinc_set(cfg, 1'b1, 1, 16, 1'b1);
  cfg.retire_time = cfg.retire_minimum(LINK_LATENCY) - 40;
  coinc_sharp_scene();
  range = cfg.coarse_range();
  for (int p = 0; p < NUM_PIXELS; p++)
    u_sensor.scene.add_target(p, real'((p % 2) ? range - 100 : 40), 2.0);
  apply_reset(8);
  coinc_admissions();
  coinc_hold(COINC_HOLD_MAX);
  run_rows(1);
  coinc_check_framing();
  if (u_sink.packets == 0) return;

  rejects = 0;
  for (int p = 0; p < NUM_PIXELS; p++) begin
    logic [127:0] totals;
    totals = coinc_beat(0, p, 2);
    rejects += totals[63:48] + totals[47:32];
    check(coinc_beat(0, p, 0) [120:118] == 0, $sformatf("pixel %0d reports echoes", p));
    check(totals[63:48] == coinc_sent(p, 0) && totals[47:32] == coinc_sent(p, 1)
          && totals[31:0] == 0, $sformatf(
          "pixel %0d totals 0x%016h, %0d coarse and %0d fine rejects expected", p, totals[63:0],
          coinc_sent(p, 0), coinc_sent(p, 1)));
  end
  check(rejects == u_sensor.sent.size() && rejects > 0, $sformatf(
        "%0d rejects in the totals for %0d events sent", rejects, u_sensor.sent.size()));
  check(stat_seen[STAT_COINC_REJECTS] == rejects, $sformatf(
        "COINC_REJECTS %0d, %0d expected", stat_seen[STAT_COINC_REJECTS], rejects));
endtask

task automatic coinc_tag_reuse();
  // Eight tags fire every 20 cycles and each refires as soon as it retires,
  // 160 cycles after its fire, so the next shot of a tag arrives while the
  // copies of the old one are well inside the hold. A copy that is not
  // closed at the retire gives the new shot's lone events a partner. The
  // retire time is below the minimum of the sequencer, which the register
  // block does not check, and still covers every event of this light scene.
  test_name = "tc_coinc_tag_reuse";
  quick_cfg(128, 0, 16);
  coinc_set(cfg, 1'b1, 1, 8, 1'b1);
  cfg.dither_mask = 0;
  cfg.ref_timeout = 16;
  cfg.retire_time = 160;
  cfg.shot_period = 20;
  coinc_sharp_scene();
  for (int p = 0; p < NUM_PIXELS; p++)
    if (p % 16 <= 2 || p % 16 >= 14) u_sensor.scene.add_target(p, 300.0, 0.6);
  apply_reset(8);
  coinc_admissions();
  coinc_hold(COINC_HOLD_MAX);
  run_rows(1);
  coinc_check_framing();
  begin
    int stale;
    stale = coinc_stale_only(cfg.coinc_window, COINC_HOLD_MAX);
    $display("%s: %0d events with a neighbor only in the old shot of their tag", test_name, stale);
    check(stale > 0, "no event had a neighbor only in the old shot of its tag");
  end
endtask

task automatic coinc_burst();
  // 64 events a shot on pixel 15, the last of port 0, with returns on its
  // neighbors 14 and 16 inside the burst; the second row needs both
  test_name = "tc_coinc_burst";
  quick_cfg(128, 0, 16);
  coinc_set(cfg, 1'b1, 1, 16, 1'b1);
  default_scene(0.0004, 0.0);
  u_sensor.scene.clear_targets();
  u_sensor.scene.pulse_sigma = 1.0;
  u_sensor.scene.burst_pixel = 15;
  u_sensor.scene.burst_start = 700;
  u_sensor.scene.burst_every = 1;
  u_sensor.scene.add_target(16, 730.0, 3.0);
  u_sensor.scene.add_target(14, 760.0, 3.0);
  cfg_next = cfg.copy();
  coinc_set(cfg_next, 1'b1, 2, 16, 1'b1);
  apply_reset(8);
  coinc_admissions();
  coinc_hold(COINC_HOLD_MAX);
  num_rows = 2;
  start_run(2);
  while (u_laser.shots.size() < 6) @(posedge clk);
  program_set(cfg_next);
  commit();
  wait_packets(2);
  check_rows();
  coinc_check_framing();
endtask

task automatic coinc_saturate();
  // 1,024 coarse shots of a 64-event burst on pixel 5 with no neighbor
  // events, 65,536 rejects, one past the top of the total
  test_name = "tc_coinc_saturate";
  quick_cfg(128, 0, 1024);
  cfg.fine_shots = 16;
  coinc_set(cfg, 1'b1, 1, 0, 1'b1);
  coinc_sharp_scene();
  u_sensor.scene.burst_pixel = 5;
  u_sensor.scene.burst_start = 900;
  u_sensor.scene.burst_every = 1;
  apply_reset(8);
  coinc_admissions();
  u_watchdog.limit = u_watchdog.cycle + (cfg.coarse_shots + cfg.fine_shots) * cfg.shot_period
      + 100_000;
  coinc_hold(COINC_HOLD_MIN);
  run_rows(1);
  coinc_check_framing();
  if (u_sink.packets == 0) return;
  begin
    logic [127:0] totals;
    int coarse;
    int fine;
    coarse = coinc_sent(5, 0);
    fine   = coinc_sent(5, 1);
    totals = coinc_beat(0, 5, 2);
    check(coarse > 65535, $sformatf("only %0d coarse events on pixel 5", coarse));
    check(totals[63:48] == 16'hffff && totals[47:32] == 16'(fine), $sformatf(
          "pixel 5 reject totals %0d and %0d, 65535 and %0d expected", totals[63:48],
          totals[47:32], fine));
    check(stat_seen[STAT_COINC_REJECTS] == coarse + fine, $sformatf(
          "COINC_REJECTS %0d, %0d expected, saturated totals still count",
          stat_seen[STAT_COINC_REJECTS], coarse + fine));
  end
endtask

task automatic coinc_commit();
  // four rows: A, B by a commit in mid-row 0, B carried on, and unfiltered
  // by a commit in mid-row 2
  mlh_row_cfg set_a;
  mlh_row_cfg set_b;
  mlh_row_cfg set_u;
  int expected_window[4];
  test_name = "tc_coinc_commit";
  quick_cfg(128, 0, 16);
  set_a = cfg.copy();
  set_b = cfg.copy();
  set_u = cfg.copy();
  coinc_set(set_a, 1'b1, 1, 8, 1'b1);
  coinc_set(set_b, 1'b1, 2, 120, 1'b0);
  coinc_set(set_u, 1'b0, 1, 16, 1'b1);
  set_u.coarse_dead_span = set_b.coarse_dead_span;
  set_u.fine_dead_span   = set_b.fine_dead_span;
  expected_window = '{8, 120, 120, 16};
  cfg = set_a;
  coinc_wall_scene(0.0020, 2.0, 2.0);
  apply_reset(8);
  coinc_admissions();
  u_watchdog.limit = u_watchdog.cycle + 600_000;
  coinc_hold(COINC_HOLD_RESET);
  num_rows = 4;
  start_run(4);
  while (u_laser.shots.size() < 5) @(posedge clk);
  program_set(set_b);
  commit();
  while (u_laser.shots.size() < 2 * (cfg.coarse_shots + cfg.fine_shots) + 5) @(posedge clk);
  program_set(set_u);
  commit();
  wait_packets(4);
  check_rows();
  coinc_check_framing();
  for (int r = 0; r < 4 && r < model.rows.size(); r++)
    check(model.rows[r].cfg.coinc_window == expected_window[r], $sformatf(
          "row %0d ran window %0d, %0d intended", r, model.rows[r].cfg.coinc_window,
          expected_window[r]));
endtask

task automatic coinc_interleaved();
  // rows 0 and 1 filtered with windows 4 and 200 pair, then a filtered row
  // next to an unfiltered one
  mlh_row_cfg sets[4];
  test_name = "tc_coinc_il";
  il_cfg();
  for (int r = 0; r < 4; r++) sets[r] = cfg.copy();
  coinc_set(sets[0], 1'b1, 1, 4, 1'b1);
  coinc_set(sets[1], 1'b1, 2, 200, 1'b1);
  coinc_set(sets[2], 1'b1, 1, 64, 1'b0);
  coinc_set(sets[3], 1'b0, 1, 16, 1'b1);
  sets[3].coarse_dead_span = sets[2].coarse_dead_span;
  sets[3].fine_dead_span   = sets[2].fine_dead_span;
  cfg = sets[0];
  coinc_wall_scene(0.0020, 2.0, 2.0);
  interleave_mode = 1'b1;
  apply_reset(8);
  coinc_admissions();
  u_watchdog.limit = u_watchdog.cycle + 600_000;
  coinc_hold(COINC_HOLD_MAX);
  num_rows = 4;
  start_run(4);
  for (int r = 1; r < 4; r++) begin
    il_wait_fires(r - 1, 3);
    program_set(sets[r]);
    commit();
  end
  wait_packets(4);
  check_rows();
  coinc_check_framing();
  for (int r = 0; r < 4 && r < model.rows.size(); r++)
    check(model.rows[r].cfg.coinc_en == sets[r].coinc_en
          && model.rows[r].cfg.coinc_window == sets[r].coinc_window, $sformatf(
          "row %0d ran filter %0d window %0d, %0d and %0d intended", r, model.rows[r].cfg.coinc_en,
          model.rows[r].cfg.coinc_window, sets[r].coinc_en, sets[r].coinc_window));
  check(model.passes.size() == 8 && model.passes[1].row == 1 && model.passes[5].row == 3,
        "the filtered rows did not pair");
endtask

task automatic coinc_stop();
  // a run with no row count stopped in the fifth shot of the coarse pass,
  // then in the fifth shot of the fine pass
  for (int pass = 0; pass < 2; pass++) begin
    test_name = $sformatf("tc_coinc_stop_%0d", pass);
    quick_cfg(128, 0, 16);
    coinc_set(cfg, 1'b1, 1, 24, 1'b1);
    coinc_wall_scene(0.0020, 2.0, 2.0);
    apply_reset(8);
    coinc_admissions();
    u_watchdog.limit = u_watchdog.cycle + 300_000;
    il_clear_stream();
    coinc_hold(COINC_HOLD_RESET);
    num_rows = 1;
    start_run(0);
    while (u_laser.shots.size() < pass * cfg.coarse_shots + 5) @(posedge clk);
    u_apb.write(REG_CTRL, 32'(1 << CTRL_RUN_STOP));
    wait_packets(1);
    repeat (4000) @(posedge clk);
    check_rows();
    coinc_check_framing();
    check(u_sink.packets == 1, $sformatf("stop in pass %0d: %0d rows sent, 1 expected", pass,
                                         u_sink.packets));
  end
endtask

// event forced onto port 0 in the first cycles after a reset
logic [31:0] coinc_pin_word;

task automatic coinc_reset();
  // Reset while copies are held, with an ID read and the upper half of an
  // event on port 0 in the first cycle after it. The event names tag 0 with
  // no shot fired, so the sensor contract is off for this test. A filtered
  // row with other settings follows.
  logic [31:0] id;
  test_name = "tc_coinc_reset";
  quick_cfg(128, 0, 16);
  coinc_set(cfg, 1'b1, 1, 32, 1'b1);
  coinc_wall_scene(0.0020, 2.0, 4.0);
  expect_clean             = 1'b0;
  u_monitor.check_contract = 1'b0;
  apply_reset(8);
  coinc_admissions();
  coinc_hold(COINC_HOLD_MAX);
  start_run(1);
  while (u_laser.shots.size() < 6) @(posedge clk);
  repeat (40) @(posedge clk);

  coinc_pin_word = event_word(1, 200, 5, 0, 1'b1);
  shadow_image = null;
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  fork
    begin
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      // off the edge, so the last reset edge still samples an idle port
      #(CLK_PERIOD_NS / 4.0);
      force ev_valid  = NUM_PORTS'(1);
      force ev_seg    = '0;
      force ev_data   = {(NUM_PORTS * TB_HALF_W) {1'b0}} | coinc_pin_word[31:16];
      force ev_parity = NUM_PORTS'(even_parity(coinc_pin_word[31:16]));
      @(posedge clk);
      #(CLK_PERIOD_NS / 4.0);
      force ev_seg    = NUM_PORTS'(1);
      force ev_data   = {(NUM_PORTS * TB_HALF_W) {1'b0}} | coinc_pin_word[15:0];
      force ev_parity = NUM_PORTS'(even_parity(coinc_pin_word[15:0]));
      @(posedge clk);
      #(CLK_PERIOD_NS / 4.0);
      release ev_valid;
      release ev_seg;
      release ev_data;
      release ev_parity;
    end
    u_apb.read(REG_ID, id);
  join
  check(id == ID_VALUE, $sformatf("ID read in the first cycle after reset 0x%08h", id));

  il_clear_stream();
  u_laser.shots.delete();
  u_sensor.sent.delete();
  fire_cycles.delete();
  coinc_set(cfg, 1'b1, 2, 48, 1'b1);
  coinc_hold(COINC_HOLD_MIN + 2);
  run_rows(1);
  coinc_check_framing();
endtask

task automatic coinc_pairs();
  // Pairs placed by hand with no spread: 15 and 16 in the same cycle on
  // adjacent ports, 3 and 4 back to back on port 0, row-end pixels 0 and
  // N-1 with their one neighbor, 9 between 8 and 10, and 12 alone. Row 0
  // needs one neighbor and row 1 two, and port 1 goes down in row 1.
  int last;
  test_name = "tc_coinc_pairs";
  quick_cfg(128, 0, 16);
  coinc_set(cfg, 1'b1, 1, 8, 1'b1);
  coinc_sharp_scene();
  last = NUM_PIXELS - 1;
  u_sensor.scene.add_target(15, 400.0, 2.0);
  u_sensor.scene.add_target(16, 400.0, 2.0);
  u_sensor.scene.add_target(3, 900.0, 2.0);
  u_sensor.scene.add_target(4, 904.0, 2.0);
  u_sensor.scene.add_target(0, 1300.0, 2.0);
  u_sensor.scene.add_target(1, 1306.0, 2.0);
  u_sensor.scene.add_target(8, 1600.0, 2.0);
  u_sensor.scene.add_target(9, 1600.0, 2.0);
  u_sensor.scene.add_target(10, 1605.0, 2.0);
  u_sensor.scene.add_target(12, 1800.0, 2.0);
  u_sensor.scene.add_target(last, 600.0, 2.0);
  u_sensor.scene.add_target(last - 1, 597.0, 2.0);
  u_sensor.scene.add_target(24, 200.0, 2.0);
  cfg_next = cfg.copy();
  coinc_set(cfg_next, 1'b1, 2, 8, 1'b1);
  expect_clean             = 1'b0;
  u_monitor.check_contract = 1'b0;
  apply_reset(8);
  coinc_admissions();
  coinc_hold(COINC_HOLD_MAX);
  num_rows = 2;
  start_run(2);
  while (u_laser.shots.size() < 6) @(posedge clk);
  program_set(cfg_next);
  commit();
  while (u_laser.shots.size() < cfg.coarse_shots + cfg.fine_shots + 4) @(posedge clk);
  u_sensor.inject(1, INJ_DOWN, 150);
  wait_packets(2);
  check_rows();
  coinc_check_framing();
endtask

// events of one pixel, row and pass that the sensor delivered intact, with
// calibrated times outside the coarse range and within it, from the
// sensor's and laser's records
function automatic void coinc_range_sent(int row, int pass, int pixel, output int outside,
                                         output int in_range);
  int range;
  outside  = 0;
  in_range = 0;
  range    = model.rows[row].cfg.coarse_range();
  foreach (u_sensor.sent[i]) begin
    event_t e;
    int     t;
    e = u_sensor.sent[i];
    if (e.lost || e.pixel != pixel || e.shot >= model.shots.size()) continue;
    if (model.shots[e.shot].row != row || model.shots[e.shot].pass != pass) continue;
    t = e.stamp - u_laser.shots[e.shot].dither - u_laser.shots[e.shot].ref_delay
        - model.rows[row].cfg.cal[pixel];
    if (t < 0 || t >= range) outside++;
    else in_range++;
  end
endfunction

task automatic coinc_outside();
  // Two filtered rows of 128 coarse bins of 1 ns under strong ambient light
  // over the whole arrival span, so that dither and reference delay put many
  // events before 0 and past the range. Walls sit across the range start on
  // the lower half of the row and across its end on every pixel, so events
  // outside the range pair with events inside it. The second row takes
  // opposite calibration offsets, two neighbors and a wider window.
  mlh_row_cfg  second;
  mlh_tb_scene first_scene;
  mlh_tb_scene second_scene;
  int          range;
  longint      early_events;
  longint      late_events;
  test_name = "tc_coinc_outside";
  quick_cfg(128, 0, 16);
  coinc_set(cfg, 1'b1, 1, 16, 1'b1);
  cfg.coarse_dead_span = 4;
  cfg.dump_coarse      = !interleave_mode;
  foreach (cfg.cal[p]) cfg.cal[p] = ((p % 2) ? 40 : -40) + p % 5;
  second = cfg.copy();
  coinc_set(second, 1'b1, 2, 24, 1'b1);
  foreach (second.cal[p]) second.cal[p] = -cfg.cal[p];
  cfg.retire_time = cfg.retire_minimum(LINK_LATENCY);
  if (second.retire_minimum(LINK_LATENCY) > cfg.retire_time)
    cfg.retire_time = second.retire_minimum(LINK_LATENCY);
  second.retire_time = cfg.retire_time;
  cfg.shot_period    = (cfg.retire_time / 2 > 450) ? cfg.retire_time / 2 : 450;
  second.shot_period = cfg.shot_period;

  range = cfg.coarse_range();
  default_scene(0.004, 0.0);
  u_sensor.scene.clear_targets();
  u_sensor.scene.add_span(0, NUM_PIXELS / 2 - 1, 3.0, 0.0, 2.0);
  u_sensor.scene.add_span(0, NUM_PIXELS - 1, real'(range - 3), 0.0, 2.0);
  first_scene  = u_sensor.scene.copy();
  second_scene = u_sensor.scene.copy();
  foreach (second.cal[p]) second_scene.cal[p] = second.cal[p];
  u_sensor.row_scene[0] = first_scene;
  u_sensor.row_scene[1] = second_scene;

  apply_reset(8);
  coinc_admissions();
  u_watchdog.limit = u_watchdog.cycle + 400_000;
  coinc_hold(COINC_HOLD_MAX);
  num_rows = 2;
  start_run(2);
  // the first set is taken at the first row start, before the first fire
  while (u_laser.shots.size() < 1) @(posedge clk);
  program_set(second);
  commit();
  wait_packets(2);
  u_sensor.row_scene.delete();
  check_rows();
  coinc_check_framing();
  check(model.rows.size() == 2 && model.rows[1].cfg.cal[0] == -cfg.cal[0]
        && model.rows[1].cfg.coinc_min == 2, "the second row did not take its own set");
  if (u_sink.packets < 2 || model.rows.size() < 2) return;

  // Outside the range an event is counted out of window, never rejected.
  // Fine windows lie within the range, so the fine totals only bound it.
  early_events = 0;
  late_events  = 0;
  foreach (u_sensor.sent[i]) begin
    event_t e;
    int     t;
    e = u_sensor.sent[i];
    if (e.lost || e.shot >= model.shots.size() || model.shots[e.shot].row > 1) continue;
    t = e.stamp - u_laser.shots[e.shot].dither - u_laser.shots[e.shot].ref_delay
        - model.rows[model.shots[e.shot].row].cfg.cal[e.pixel];
    early_events += t < 0;
    late_events += t >= range;
  end
  $display("%s: %0d events before the range, %0d past it, %0d final at entry in the model",
           test_name, early_events, late_events, model.coinc_outside);
  check(early_events > 0 && late_events > 0, "no event fell before or past the coarse range");
  check(model.coinc_outside > 0, "the model found no event outside the coarse range");

  for (int r = 0; r < 2; r++) begin
    for (int p = 0; p < NUM_PIXELS; p++) begin
      logic [127:0] totals;
      int           outside  [2];
      int           in_range [2];
      bit           clean    [2];
      totals = coinc_beat(r, p, 2);
      for (int pass = 0; pass < 2; pass++) begin
        coinc_range_sent(r, pass, p, outside[pass], in_range[pass]);
        clean[pass] = model.rows[r].discards[pass][p] == 0 && !model.rows[r].overrun[pass][p];
      end
      if (clean[0])
        check(totals[31:16] == 16'(outside[0]) && totals[63:48] <= in_range[0], $sformatf(
              "row %0d pixel %0d coarse: %0d out of window and %0d rejects, %0d events outside the range and %0d within",
              r, p, totals[31:16], totals[63:48], outside[0], in_range[0]));
      if (clean[1])
        check(totals[15:0] >= outside[1] && totals[47:32] <= in_range[1], $sformatf(
              "row %0d pixel %0d fine: %0d out of window and %0d rejects, %0d events outside the range and %0d within",
              r, p, totals[15:0], totals[47:32], outside[1], in_range[1]));

      // every coarse event within the range is binned or rejected
      if (r == 0 && cfg.dump_coarse && clean[0]) begin
        int binned;
        binned = 0;
        for (int b = 0; b < cfg.coarse_bins; b++) binned += coinc_dump_bin(p, b);
        check(binned + totals[63:48] == in_range[0], $sformatf(
              "row 0 pixel %0d: %0d binned and %0d rejected, %0d events within the range", p,
              binned, totals[63:48], in_range[0]));
      end
    end
  end
endtask

// ===========================================================================
// Test by name
// ===========================================================================
task automatic coinc_test();
  string name;
  if (!$value$plusargs("coinc=%s", name)) $fatal(1, "test coinc needs +coinc=NAME");
  case (name)
    "all_reject": coinc_all_reject();
    "tag_reuse":  coinc_tag_reuse();
    "burst":      coinc_burst();
    "saturate":   coinc_saturate();
    "commit":     coinc_commit();
    "il":         coinc_interleaved();
    "stop":       coinc_stop();
    "reset":      coinc_reset();
    "pairs":      coinc_pairs();
    "outside":    coinc_outside();
    default:      $fatal(1, "unknown coincidence test '%s'", name);
  endcase
endtask
