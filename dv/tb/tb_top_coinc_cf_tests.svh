// =============================================================================
// tb_top_coinc_cf_tests.svh : coincidence filter rows at the top level
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================
// short passes with the filter on and finite dead spans, as the commit
// rule requires
function automatic void cf_cfg(int coinc_min, int window);
  quick_cfg(128, 0, 16);
  cfg.coinc_en         = 1'b1;
  cfg.coinc_min        = coinc_min;
  cfg.coinc_window     = window;
  cfg.totals_beat      = 1'b1;
  cfg.coarse_dead_span = 4;
  cfg.fine_dead_span   = 8;
  // a row with a coarse dump runs unpaired, so interleaved runs dump fine passes only
  cfg.dump_coarse      = !interleave_mode;
endfunction

// scene with ambient light only, targets added by each test
function automatic void cf_scene(real ambient);
  default_scene(ambient, 0.0);
  u_sensor.scene.clear_targets();
endfunction

// events of one pixel that the sensor sent as ambient photons, over the run
function automatic int cf_ambient_sent(int pixel);
  int n;
  n = 0;
  foreach (u_sensor.sent[i])
  if (u_sensor.sent[i].pixel == pixel && u_sensor.sent[i].kind == KIND_AMBIENT
        && !u_sensor.sent[i].lost)
    n++;
  return n;
endfunction

// largest gap in cycles between events of two pixels of one shot
function automatic longint cf_largest_gap(int a, int b);
  longint gap;
  gap = 0;
  foreach (u_sensor.sent[i]) begin
    if (u_sensor.sent[i].pixel != a || u_sensor.sent[i].lost) continue;
    foreach (u_sensor.sent[j]) begin
      longint d;
      if (u_sensor.sent[j].pixel != b || u_sensor.sent[j].shot != u_sensor.sent[i].shot
          || u_sensor.sent[j].lost)
        continue;
      d = u_sensor.sent[j].sent_cycle - u_sensor.sent[i].sent_cycle;
      if (d < 0) d = -d;
      if (d > gap) gap = d;
    end
  end
  return gap;
endfunction

// pairs of events of two pixels and one shot sent in the same cycle
function automatic int cf_same_cycle(int a, int b);
  int n;
  n = 0;
  foreach (u_sensor.sent[i]) begin
    if (u_sensor.sent[i].pixel != a || u_sensor.sent[i].lost) continue;
    foreach (u_sensor.sent[j])
    if (u_sensor.sent[j].pixel == b && u_sensor.sent[j].shot == u_sensor.sent[i].shot
          && u_sensor.sent[j].sent_cycle == u_sensor.sent[i].sent_cycle && !u_sensor.sent[j].lost)
      n++;
  end
  return n;
endfunction

// consecutive events of one port from adjacent pixels of one shot
function automatic int cf_back_to_back(int port);
  int     n;
  event_t last;
  bit     have;
  n    = 0;
  have = 1'b0;
  foreach (u_sensor.sent[i]) begin
    event_t e;
    e = u_sensor.sent[i];
    if (e.port != port || e.lost) continue;
    if (have && e.shot == last.shot && (e.pixel == last.pixel + 1 || e.pixel + 1 == last.pixel)
        && e.sent_cycle == last.sent_cycle + 2)
      n++;
    last = e;
    have = 1'b1;
  end
  return n;
endfunction

// the model takes the admission decisions seen at the router, since a wall
// on every pixel can fill a bank queue past its threshold
function automatic void cf_admissions();
`ifndef MLH_GLS
  model.admissions       = u_admit_monitor.log;
  u_admit_monitor.enable = 1'b1;
`endif
endfunction

function automatic int cf_rejects(int row, int pixel);
  return model.rows[row].reject[0][pixel] + model.rows[row].reject[1][pixel];
endfunction

// ===========================================================================
// Cases
// ===========================================================================
// filtered rows with the totals beat, ambient and a wall over the row, and
// with +coinc_stall two rows with the stream and the dump stalled
task automatic tc_coinc_smoke();
  int rows;
  test_name = "tc_coinc_smoke";
  rows      = interleave_mode ? 2 : 1;
  cf_cfg(1, 16);
  cf_scene(0.0004);
  u_sensor.scene.add_span(0, NUM_PIXELS - 1, real'(cfg.coarse_range() / 2), 0.0, 4.0);
  if ($test$plusargs("coinc_stall")) begin
    test_name              = "tc_coinc_stall";
    rows                   = 2;
    u_sink.stall_percent   = 25;
    u_axi.aw_ready_percent = 70;
    u_axi.w_ready_percent  = 70;
  end
  apply_reset(8);
  cf_admissions();
  run_rows(rows);
  check(model.coinc_events > 0, "no event of the filtered rows was coincident");
  check(model.stats[STAT_COINC_REJECTS] > 0, "no event of the filtered rows was rejected");

  // port-edge pixels and one inner pixel of each port both push and reject
  for (int p = 0; p < NUM_PIXELS; p++) begin
    int pushed;
    if (p % 16 != 0 && p % 16 != 8 && p % 16 != 15) continue;
    pushed = model.rows[0].oow[0][p];
    foreach (model.rows[0].hist[p][b]) pushed += model.rows[0].hist[p][b];
    check(pushed > 0 && model.rows[0].reject[0][p] > 0, $sformatf(
          "pixel %0d: %0d events pushed and %0d rejected in the first coarse pass", p, pushed,
          model.rows[0].reject[0][p]));
  end
endtask

// two interleaved rows, the first filtered and the second not, so that the
// passes of both meet on every port
task automatic tc_coinc_mixed();
  mlh_row_cfg plain;
  test_name = "tc_coinc_mixed";
  cf_cfg(1, 16);
  cf_scene(0.0004);
  u_sensor.scene.add_span(0, NUM_PIXELS - 1, real'(cfg.coarse_range() / 2), 0.0, 4.0);
  apply_reset(8);
  cf_admissions();
  num_rows = 2;
  start_run(2);
  // the first set is taken at the first row start, before the first fire
  while (u_laser.shots.size() < 1) @(posedge clk);
  plain          = cfg.copy();
  plain.coinc_en = 1'b0;
  program_set(plain);
  commit();
  wait_packets(2);
  check_rows();
  check(model.rows.size() == 2 && model.rows[0].cfg.coinc_en && !model.rows[1].cfg.coinc_en,
        "the rows did not run filtered and then unfiltered");
  check(model.stats[STAT_COINC_REJECTS] > 0, "no event of the filtered row was rejected");
endtask

// Two rows with calibration tables of opposite sign, 300 steps apart on
// adjacent pixels, so a wall pairs only where each row's own offsets are
// taken off
task automatic tc_coinc_cal();
  mlh_row_cfg  second;
  mlh_tb_scene first_scene;
  mlh_tb_scene second_scene;
  test_name = "tc_coinc_cal";
  cf_cfg(1, 16);
  foreach (cfg.cal[p]) cfg.cal[p] = ((p % 2) ? 150 : -150) + p % 7;
  cfg.retire_time = cfg.retire_minimum(LINK_LATENCY);
  second = cfg.copy();
  foreach (second.cal[p]) second.cal[p] = -cfg.cal[p];

  cf_scene(0.0004);
  u_sensor.scene.add_span(0, NUM_PIXELS - 1, real'(cfg.coarse_range() / 2), 0.0, 4.0);
  first_scene  = u_sensor.scene.copy();
  second_scene = u_sensor.scene.copy();
  foreach (second.cal[p]) second_scene.cal[p] = second.cal[p];
  u_sensor.row_scene[0] = first_scene;
  u_sensor.row_scene[1] = second_scene;

  apply_reset(8);
  cf_admissions();
  num_rows = 2;
  start_run(2);
  while (u_laser.shots.size() < 1) @(posedge clk);
  program_set(second);
  commit();
  wait_packets(2);
  u_sensor.row_scene.delete();
  check_rows();
  check(model.rows.size() == 2 && model.rows[1].cfg.cal[0] == 150,
        "the second row did not take its own calibration");
  check(model.coinc_events > model.stats[STAT_COINC_REJECTS], $sformatf(
        "%0d coincident events and %0d rejects, the wall should pair", model.coinc_events,
        model.stats[STAT_COINC_REJECTS]));
endtask

// Design review CF-1: a wall at the target load, port 0 sending pixel 15
// last and port 1 sending pixel 16 first, so that their partners are a
// whole port backlog apart
task automatic tc_coinc_cf1();
  longint gap;
  test_name = "tc_coinc_cf1";
  // two partners needed, so pixels 15 and 16 need each other
  cf_cfg(2, 16);
  // 400 kHz at the testbench clock
  cfg.shot_period = 1125;
  cf_scene(0.0002);
  // about eight detections a pixel-shot from sixteen SPADs
  u_sensor.scene.add_span(0, NUM_PIXELS - 1, real'(cfg.coarse_range() / 2), 0.0, 11.1);
  u_sensor.send_last(0, 15);
  u_sensor.send_first(1, 16);
  apply_reset(8);
  cf_admissions();
  run_rows(1);
  u_sensor.clear_order();

  gap = cf_largest_gap(15, 16);
  $display("%s: pixels 15 and 16 up to %0d cycles apart", test_name, gap);
  check(gap >= 200, $sformatf("pixels 15 and 16 at most %0d cycles apart, the case needs 200",
                              gap));
  check(gap < model.regs.coinc_hold_run, $sformatf(
        "pixels 15 and 16 %0d cycles apart, beyond the hold of %0d", gap,
        model.regs.coinc_hold_run));
  for (int p = 15; p <= 16; p++)
  check(cf_rejects(0, p) <= cf_ambient_sent(p), $sformatf(
        "pixel %0d: %0d rejects, only %0d ambient events sent", p, cf_rejects(0, p),
        cf_ambient_sent(p)));
endtask

// CF-1 at the sensor contract's backlog: ports 0 and 1 carry about 216 events
// a shot at the smallest hold, so partners of pixels 15 and 16 come close to
// the hold apart
task automatic tc_coinc_cf1_limit();
  longint gap;
  test_name = "tc_coinc_cf1_limit";
  // two partners needed, so pixels 15 and 16 need each other
  cf_cfg(2, 16);
  cfg.shot_period = 1125;
  cf_scene(0.0);
  // about 13.5 detections a pixel-shot from sixteen SPADs
  u_sensor.scene.add_span(0, 2 * TB_PIX_PER_PORT - 1, real'(cfg.coarse_range() / 2), 0.0, 30.0);
  u_sensor.send_last(0, 15);
  u_sensor.send_first(1, 16);
  apply_reset(8);
  cf_admissions();
  u_apb.write(REG_GLB_COINC, 32'(COINC_HOLD_MIN));
  run_rows(1);
  u_sensor.clear_order();

  gap = cf_largest_gap(15, 16);
  $display("%s: pixels 15 and 16 up to %0d cycles apart", test_name, gap);
  check(gap >= 380 && gap < COINC_HOLD_MIN, $sformatf(
        "pixels 15 and 16 at most %0d cycles apart, the case needs 380 to %0d", gap,
        COINC_HOLD_MIN - 1));
  for (int p = 15; p <= 16; p++)
  check(cf_rejects(0, p) == 0, $sformatf("pixel %0d: %0d rejects without ambient light", p,
                                         cf_rejects(0, p)));
endtask

// Sharp returns whose times step by the window and by one step more from
// pixel to pixel, two partners needed, so only the row-end pixels keep
// their events
task automatic tc_coinc_window_edge();
  test_name = "tc_coinc_window_edge";
  cf_cfg(2, 8);
  cf_scene(0.0);
  u_sensor.scene.pulse_sigma = 0.0;
  for (int p = 0; p < NUM_PIXELS; p++)
  u_sensor.scene.add_target(p, real'(200 + 8 * p + p / 2), 12.0);
  apply_reset(8);
  cf_admissions();
  run_rows(1);

  check(cf_rejects(0, 0) == 0 && cf_rejects(0, NUM_PIXELS - 1) == 0,
        "a row-end pixel lost events to its partner at the window");
  for (int p = 1; p < NUM_PIXELS - 1; p++)
  check(model.rows[0].hist[p].sum() == 0 && cf_rejects(0, p) > 0, $sformatf(
        "pixel %0d kept events with a neighbor one step beyond the window", p));
endtask

// ===========================================================================
// Hold
// ===========================================================================
// The CF-1 scene at the sensor contract's backlog: ports 0 and 1 carry about
// 216 events a shot, port 0 sends pixel 15 last and port 1 pixel 16 first,
// and two partners are needed, so pixels 15 and 16 need each other. A
// negative calibration offset on pixel 16 brings its events earlier on the
// pins by about a cycle for every 36 steps of shift.
function automatic void cf_backlog_scene(int shift);
  cf_cfg(2, 16);
  cfg.shot_period = 1125;
  cfg.cal[16]     = -shift;
  cf_scene(0.0);
  u_sensor.scene.add_span(0, 2 * TB_PIX_PER_PORT - 1, real'(cfg.coarse_range() / 2), 0.0, 30.0);
  u_sensor.send_last(0, 15);
  u_sensor.send_first(1, 16);
endfunction

// GLB_COINC write with the register read back in the first cycle after it
// completes, against the refusal expected and the hold that must remain
task automatic cf_hold_write(logic [31:0] value, logic [3:0] strobe, bit refused, int expected);
  bit          write  [2] = '{1'b1, 1'b0};
  logic [11:0] addr   [2] = '{REG_GLB_COINC, REG_GLB_COINC};
  logic [31:0] wdata  [2] = '{value, 32'd0};
  logic [ 3:0] strobes[2] = '{strobe, 4'h0};
  logic [31:0] rdata  [2];
  bit          error  [2];
  u_apb.transfer_pair(write, addr, wdata, strobes, rdata, error);
  check(error[0] == refused, $sformatf("GLB_COINC write of 0x%08h, strobes %04b: PSLVERR %0d",
                                       value, strobe, error[0]));
  check(!error[1] && rdata[1] == 32'(expected), $sformatf(
        "GLB_COINC read after the write of 0x%08h: 0x%08h, %0d expected", value, rdata[1],
        expected));
endtask

// One filtered row after a reset, with the sensor and laser drawing the same
// photons and references in every call, and the hold written after the commit
task automatic cf_run_hold(int hold);
  apply_reset(8);
  u_watchdog.limit = u_watchdog.cycle + 400_000;
  il_clear_stream();
  cf_admissions();
  u_sensor.reseed(64'h5eed_c01c_0000_0015);
  u_laser.force_ref = 48;
  num_rows          = 1;
  u_apb.write(REG_GLB_DMA_BASE, DMA_BASE);
  u_apb.write(REG_GLB_ROWS, 32'd1);
  program_set(cfg);
  commit();
  cf_hold_write(32'(hold), 4'hf, 1'b0, hold);
  u_apb.write(REG_CTRL, 32'(1 << CTRL_RUN_START) | 32'(interleave_mode << CTRL_INTERLEAVE));
  wait_packets(1);
  check_rows();
  check(model.regs.coinc_hold_run == hold, $sformatf("the model ran a hold of %0d, not %0d",
                                                     model.regs.coinc_hold_run, hold));
endtask

// Of the events of pixel 15 that have a partner in pixel 16, the largest
// distance in cycles to its nearest one, with times taken net of calibration
function automatic longint cf_nearest_partner_limit(int window);
  longint limit;
  limit = 0;
  foreach (u_sensor.sent[i]) begin
    longint nearest;
    if (u_sensor.sent[i].pixel != 15 || u_sensor.sent[i].lost) continue;
    nearest = -1;
    foreach (u_sensor.sent[j]) begin
      longint d;
      int     steps;
      if (u_sensor.sent[j].pixel != 16 || u_sensor.sent[j].shot != u_sensor.sent[i].shot
          || u_sensor.sent[j].lost)
        continue;
      steps = (u_sensor.sent[j].stamp - cfg.cal[16]) - (u_sensor.sent[i].stamp - cfg.cal[15]);
      if (steps < -window || steps > window) continue;
      d = u_sensor.sent[j].sent_cycle - u_sensor.sent[i].sent_cycle;
      if (d < 0) d = -d;
      if (nearest < 0 || d < nearest) nearest = d;
    end
    if (nearest > limit) limit = nearest;
  end
  return limit;
endfunction

// Holds outside 464 to COINC_HOLD_MAX are refused, also where only the
// strobed bytes leave them outside, and the run takes the hold that remains.
// A hold of 300 would cost pixels 15 and 16 the partners of the backlog.
task automatic tc_coinc_hold_edge();
  longint gap;
  test_name = "tc_coinc_hold_edge";
  cf_backlog_scene(0);
  apply_reset(8);
  cf_admissions();

  // whole words
  cf_hold_write(32'd300, 4'hf, 1'b1, COINC_HOLD_RESET);
  cf_hold_write(32'd463, 4'hf, 1'b1, COINC_HOLD_RESET);
  cf_hold_write(32'd481, 4'hf, 1'b1, COINC_HOLD_RESET);
  cf_hold_write(32'd0, 4'hf, 1'b1, COINC_HOLD_RESET);
  cf_hold_write(32'd1023, 4'hf, 1'b1, COINC_HOLD_RESET);
  cf_hold_write(32'hffff_fc00, 4'hf, 1'b1, COINC_HOLD_RESET);
  cf_hold_write(32'hffff_fdd0, 4'hf, 1'b0, 464);

  // strobed bytes merged with the present 464 (0x1D0)
  cf_hold_write(32'h0000_0000, 4'h1, 1'b1, 464);
  cf_hold_write(32'h0000_0000, 4'h2, 1'b1, 464);
  cf_hold_write(32'h0000_00e1, 4'h1, 1'b1, 464);
  cf_hold_write(32'h0000_03d0, 4'h2, 1'b1, 464);
  cf_hold_write(32'hffff_0000, 4'hc, 1'b0, 464);
  cf_hold_write(32'h0000_0000, 4'h0, 1'b0, 464);
  cf_hold_write(32'h0000_00e0, 4'h1, 1'b0, 480);
  cf_hold_write(32'h0000_012c, 4'h3, 1'b1, 480);
  cf_hold_write(32'h0000_00d0, 4'h1, 1'b0, 464);
  cf_hold_write(32'h0000_002c, 4'h1, 1'b1, 464);

  run_rows(1);
  u_sensor.clear_order();

  gap = cf_largest_gap(15, 16);
  $display("%s: pixels 15 and 16 up to %0d cycles apart, hold %0d", test_name, gap,
           model.regs.coinc_hold_run);
  check(model.regs.coinc_hold_run == COINC_HOLD_MIN, $sformatf(
        "the model ran a hold of %0d, 464 expected", model.regs.coinc_hold_run));
  check(gap >= 380 && gap < COINC_HOLD_MIN, $sformatf(
        "pixels 15 and 16 at most %0d cycles apart, the case needs 380 to %0d", gap,
        COINC_HOLD_MIN - 1));
  for (int p = 15; p <= 16; p++)
  check(cf_rejects(0, p) == 0, $sformatf("pixel %0d: %0d rejects, a refused hold was taken", p,
                                         cf_rejects(0, p)));
endtask

// A filtered row committed at the smallest hold, then holds below and above
// the range written between the commit and the run start, each refused and
// read back in the first cycle after it; the run must keep 464
task automatic tc_coinc_hold_refused();
  longint gap;
  test_name = "tc_coinc_hold_refused";
  cf_backlog_scene(0);
  apply_reset(8);
  cf_admissions();
  num_rows = 1;
  u_apb.write(REG_GLB_DMA_BASE, DMA_BASE);
  u_apb.write(REG_GLB_ROWS, 32'd1);
  cf_hold_write(32'(COINC_HOLD_MIN), 4'hf, 1'b0, COINC_HOLD_MIN);
  program_set(cfg);
  commit();
  cf_hold_write(32'd481, 4'hf, 1'b1, COINC_HOLD_MIN);
  cf_hold_write(32'd300, 4'hf, 1'b1, COINC_HOLD_MIN);
  u_apb.write(REG_CTRL, 32'(1 << CTRL_RUN_START) | 32'(interleave_mode << CTRL_INTERLEAVE));
  wait_packets(1);
  check_rows();
  u_sensor.clear_order();

  gap = cf_largest_gap(15, 16);
  $display("%s: pixels 15 and 16 up to %0d cycles apart, hold %0d", test_name, gap,
           model.regs.coinc_hold_run);
  check(model.regs.coinc_hold_run == COINC_HOLD_MIN, $sformatf(
        "the model ran a hold of %0d, 464 expected", model.regs.coinc_hold_run));
  check(gap >= 380 && gap < COINC_HOLD_MIN, $sformatf(
        "pixels 15 and 16 at most %0d cycles apart, the case needs 380 to %0d", gap,
        COINC_HOLD_MIN - 1));
  for (int p = 15; p <= 16; p++)
  check(cf_rejects(0, p) == 0, $sformatf("pixel %0d: %0d rejects, the refused hold was taken", p,
                                         cf_rejects(0, p)));
endtask

// Runs at both ends of the hold range, 464 and 480, with partners of pixels
// 15 and 16 found between the two
localparam int CF_HOLD_SHIFT = 1000;

task automatic tc_coinc_hold_ends();
  int     holds  [2] = '{COINC_HOLD_MIN, COINC_HOLD_MAX};
  longint limit  [2];
  int     rejects[2];
  test_name = "tc_coinc_hold_ends";
  cf_backlog_scene(CF_HOLD_SHIFT);
  foreach (holds[k]) begin
    cf_run_hold(holds[k]);
    limit[k]   = cf_nearest_partner_limit(cfg.coinc_window);
    rejects[k] = cf_rejects(0, 15);
    $display("%s: hold %0d, nearest partner of pixel 15 up to %0d cycles away, %0d rejects",
             test_name, holds[k], limit[k], rejects[k]);
  end
  u_sensor.clear_order();
  u_laser.force_ref = -1;
  check(limit[0] == limit[1] && limit[0] >= COINC_HOLD_MIN && limit[0] < COINC_HOLD_MAX,
        $sformatf("nearest partners up to %0d and %0d cycles away, the case needs 464 to 479",
                  limit[0], limit[1]));
  check(rejects[0] > 0, "no event of pixel 15 lost its partner at a hold of 464");
  check(rejects[1] == 0, $sformatf("%0d events of pixel 15 rejected at a hold of 480",
                                   rejects[1]));
endtask

// The hold_ends scene run at 480, where pixel 15 keeps every event and its
// nearest partners lie at most D cycles away, then at D, where the event of
// that distance loses its partner, and at D + 1, where it keeps it again.
// Partners are found when their pin cycles differ by less than the hold.
task automatic tc_coinc_hold_exact();
  longint limit;
  longint again;
  test_name = "tc_coinc_hold_exact";
  cf_backlog_scene(CF_HOLD_SHIFT);

  cf_run_hold(COINC_HOLD_MAX);
  limit = cf_nearest_partner_limit(cfg.coinc_window);
  $display("%s: nearest partner of pixel 15 up to %0d cycles away", test_name, limit);
  check(limit >= COINC_HOLD_MIN && limit < COINC_HOLD_MAX && cf_rejects(0, 15) == 0, $sformatf(
        "run at 480: nearest partners up to %0d cycles away, %0d rejects on pixel 15, the case needs 464 to 479 and none",
        limit, cf_rejects(0, 15)));
  if (limit < COINC_HOLD_MIN || limit >= COINC_HOLD_MAX) limit = COINC_HOLD_MAX - 1;

  cf_run_hold(int'(limit));
  again = cf_nearest_partner_limit(cfg.coinc_window);
  check(again == limit, $sformatf("the second run drew partners up to %0d cycles away, not %0d",
                                  again, limit));
  check(cf_rejects(0, 15) > 0, $sformatf(
        "no event of pixel 15 lost its partner %0d cycles away at a hold of %0d", limit, limit));

  cf_run_hold(int'(limit) + 1);
  check(cf_rejects(0, 15) == 0, $sformatf(
        "%0d events of pixel 15 rejected at a hold of %0d, one above its farthest nearest partner",
        cf_rejects(0, 15), limit + 1));
  u_sensor.clear_order();
  u_laser.force_ref = -1;
endtask

// Design review CF-3: partners entering adjacent ports in the same cycle and
// back to back on one port, with row ends, and two partners needed
task automatic tc_coinc_cf3();
  int stamp;
  int offset;
  test_name = "tc_coinc_cf3";
  cf_cfg(2, 8);
  cf_scene(0.0);
  u_sensor.scene.add_span(12, 14, real'(cfg.coarse_range() / 3), 0.0, 3.0);
  u_sensor.scene.add_span(17, 19, real'(cfg.coarse_range() / 3), 0.0, 3.0);

  // Pixels 15 and 16 sit on adjacent ports. One event each, placed at the
  // same cycle in every coarse shot, so that the pair enters both ports in
  // one cycle whatever the fire timing. The stamp clears any dither and
  // reference delay.
  stamp  = cfg.coarse_range() / 3 + 255 + cfg.ref_limit;
  offset = int'($ceil(real'(stamp) / STEPS_PER_CYCLE)) + u_sensor.scene.link_latency + 1;
  for (int shot = 0; shot < cfg.coarse_shots; shot++) begin
    u_sensor.place(shot, 15, stamp, offset);
    u_sensor.place(shot, 16, stamp, offset);
  end
  u_sensor.scene.add_span(0, 1, real'(cfg.coarse_range() / 2), 0.0, 3.0);
  u_sensor.scene.add_span(NUM_PIXELS - 2, NUM_PIXELS - 1, real'(cfg.coarse_range() / 4), 0.0,
                          3.0);
  apply_reset(8);
  cf_admissions();
  run_rows(1);

  check(cf_same_cycle(15, 16) > 0, "pixels 15 and 16 never entered their ports in one cycle");
  check(cf_back_to_back(0) > 0, "port 0 never sent partners back to back");
  check(model.coinc_events > 0, "no event was coincident");
  check(cf_rejects(0, 12) > 0, "pixel 12 lacks a lower partner and has no reject");
endtask

// Design review CF-4: port 1 down for part of a filtered row or for all of
// it, with two partners needed
task automatic tc_coinc_cf4_down(bit whole);
  test_name = whole ? "tc_coinc_cf4_whole" : "tc_coinc_cf4_part";
  cf_cfg(2, 16);
  cf_scene(0.0004);
  u_sensor.scene.add_span(0, NUM_PIXELS - 1, real'(cfg.coarse_range() / 2), 0.0, 4.0);
  expect_clean = 1'b0;
  u_monitor.check_contract = 1'b0;
  apply_reset(8);
  cf_admissions();
  // a down fault takes effect before the first shot when queued at reset
  if (whole) u_sensor.inject(1, INJ_DOWN, 200000);
  start_run(1);
  num_rows = 1;
  if (!whole) begin
    while (u_laser.shots.size() < 5) @(posedge clk);
    u_sensor.inject(1, INJ_DOWN, 300);
  end
  wait_packets(1);
  // the port stays down, but its error count must stop before the statistics are read
  if (whole) u_sensor.down_left[1] = 0;
  check_rows();

  check(model.rows[0].discards[0][15] > 0, "pixel 15 counts no discarded pixel-shot");
  check(pixel_flags(0, 15) [FLAG_LINK_ERR], "pixel 15 next to the down port has no link flag");
  if (NUM_PIXELS > 32) begin
    check(model.rows[0].discards[0][32] > 0, "pixel 32 counts no discarded pixel-shot");
    check(pixel_flags(0, 32) [FLAG_LINK_ERR], "pixel 32 next to the down port has no link flag");
    check(!pixel_flags(0, 33) [FLAG_LINK_ERR], "pixel 33 has a link flag");
  end
  check(!pixel_flags(0, 14) [FLAG_LINK_ERR], "pixel 14 has a link flag");
  if (whole)
    check(model.rows[0].denom[0][15] == 0, $sformatf(
          "pixel 15 coarse denominator %0d, every shot overlaps the down port",
          model.rows[0].denom[0][15]));
endtask

// Design review CF-4: a parity error on pixel 16 flags its neighbors, and
// pixel 16 is the only pixel that port 1 sends
task automatic tc_coinc_cf4_parity();
  test_name = "tc_coinc_cf4_parity";
  cf_cfg(1, 16);
  cf_scene(0.0);
  for (int p = 0; p < TB_PIX_PER_PORT; p++) u_sensor.scene.ambient[p] = 0.0004;
  u_sensor.scene.add_span(12, 16, real'(cfg.coarse_range() / 2), 0.0, 4.0);
  expect_clean = 1'b0;
  u_monitor.check_contract = 1'b0;
  apply_reset(8);
  cf_admissions();
  start_run(1);
  num_rows = 1;
  while (u_laser.shots.size() < 3) @(posedge clk);
  u_sensor.inject(1, INJ_SINGLE_LO);
  wait_packets(1);
  check_rows();

  for (int p = 15; p <= 17; p++)
  check(pixel_flags(0, p) [FLAG_LINK_ERR], $sformatf("pixel %0d has no link flag", p));
  check(!pixel_flags(0, 14) [FLAG_LINK_ERR], "pixel 14 has a link flag");
  check(!pixel_flags(0, 18) [FLAG_LINK_ERR], "pixel 18 has a link flag");
endtask

// Design review CF-4 in an interleaved run: a parity error on pixel 16 while
// the tags of filtered row 0 and unfiltered row 1 are both live flags pixel 16
// in both rows and its neighbors in row 0 only
task automatic tc_coinc_link_il();
  mlh_row_cfg plain;
  test_name = "tc_coinc_link_il";
  cf_cfg(1, 16);
  cf_scene(0.0);
  for (int p = 0; p < TB_PIX_PER_PORT; p++) u_sensor.scene.ambient[p] = 0.0004;
  u_sensor.scene.add_span(12, 16, real'(cfg.coarse_range() / 2), 0.0, 4.0);
  expect_clean = 1'b0;
  u_monitor.check_contract = 1'b0;
  apply_reset(8);
  cf_admissions();
  num_rows = 2;
  start_run(2);
  while (u_laser.shots.size() < 1) @(posedge clk);
  plain          = cfg.copy();
  plain.coinc_en = 1'b0;
  program_set(plain);
  commit();
  il_wait_fires(1, 1);
  u_sensor.inject(1, INJ_SINGLE_LO);
  wait_packets(2);
  check_rows();

  check(model.rows.size() == 2 && model.rows[0].cfg.coinc_en && !model.rows[1].cfg.coinc_en,
        "the rows did not run filtered and then unfiltered");
  if (model.rows.size() == 2 && model.rx[1].pulses.size() > 0)
    $display("%s: pixel %0d lost an event in cycle %0d, row 0 live until %0d, row 1 fired in %0d",
             test_name, model.rx[1].pulses[0].pixel, model.rx[1].pulses[0].cycle,
             model.shots[cfg.coarse_shots-1].last_live(), model.rows[1].first_fire[0]);
  if (model.rows.size() == 2) begin
    check(model.rows[0].link_err[0][16] && model.rows[1].link_err[0][16],
          "the parity error did not reach both coarse passes");
    check(model.rows[0].link_err[0][15] && model.rows[0].link_err[0][17],
          "the neighbors of pixel 16 have no link flag in the filtered row");
    check(!model.rows[1].link_err[0][15] && !model.rows[1].link_err[0][17],
          "the neighbors of pixel 16 have a link flag in the unfiltered row");
  end
endtask

// Design review CF-4 in an interleaved run: port 1 goes down while the tags
// of filtered row 0 and unfiltered row 1 are both live, which discards the
// boundary pixel-shots of row 0 only
task automatic tc_coinc_down_il();
  mlh_row_cfg plain;
  test_name = "tc_coinc_down_il";
  cf_cfg(2, 16);
  cf_scene(0.0004);
  u_sensor.scene.add_span(0, NUM_PIXELS - 1, real'(cfg.coarse_range() / 2), 0.0, 4.0);
  expect_clean = 1'b0;
  u_monitor.check_contract = 1'b0;
  apply_reset(8);
  cf_admissions();
  num_rows = 2;
  start_run(2);
  while (u_laser.shots.size() < 1) @(posedge clk);
  plain          = cfg.copy();
  plain.coinc_en = 1'b0;
  program_set(plain);
  commit();
  il_wait_fires(1, 1);
  u_sensor.inject(1, INJ_DOWN, 60);
  wait_packets(2);
  check_rows();

  check(model.rows.size() == 2 && model.rows[0].cfg.coinc_en && !model.rows[1].cfg.coinc_en,
        "the rows did not run filtered and then unfiltered");
  if (model.rows.size() == 2) begin
    check(model.rows[0].link_err[0][16] && model.rows[1].link_err[0][16],
          "the down port did not reach both coarse passes");
    check(model.rows[0].discards[0][15] > 0 && model.rows[0].link_err[0][15],
          "pixel 15 of the filtered row lost no pixel-shot or has no link flag");
    check(model.rows[1].discards[0][15] == 0 && !model.rows[1].link_err[0][15],
          "pixel 15 of the unfiltered row lost a pixel-shot or has a link flag");
  end
endtask

// Commit rule 13 without a hold part, the settings' reset values and the hold
// taken at run start
task automatic tc_coinc_rule13();
  logic [31:0] data;
  mlh_row_cfg  good;
  int          holds[6] = '{463, 464, 480, 481, 0, 1023};
  test_name = "tc_coinc_rule13";
  cf_cfg(1, 16);
  cf_scene(0.0004);
  u_sensor.scene.add_span(0, NUM_PIXELS - 1, real'(cfg.coarse_range() / 2), 0.0, 4.0);
  apply_reset(8);
  cf_admissions();
  good = cfg.copy();

  u_apb.read(REG_GLB_COINC, data);
  check(data == 32'(COINC_HOLD_RESET), $sformatf("GLB_COINC reset value 0x%08h", data));
  u_apb.read(REG_ROW_COINC, data);
  check(data == ROW_COINC_RESET, $sformatf("ROW_COINC reset value 0x%08h", data));

  // one broken field at a time
  for (int k = 0; k < 6; k++) begin
    mlh_row_cfg bad;
    logic [31:0] rules;
    bad = good.copy();
    case (k)
      0: bad.coinc_min = 0;
      1: bad.coinc_min = 3;
      2: bad.coarse_dead_span = 0;
      3: bad.fine_dead_span = 0;
      4: bad.coinc_min = 2;
      default: begin
        bad.coinc_en         = 1'b0;
        bad.coarse_dead_span = 0;
        bad.fine_dead_span   = 0;
      end
    endcase
    program_set(bad);
    commit(k < 4);
    u_apb.read(REG_COMMIT_RULES, rules);
    check(rules == 32'(bad.rules(NUM_ECHOES)), $sformatf(
          "case %0d: COMMIT_RULES 0x%08h, 0x%08h expected", k, rules, bad.rules(NUM_ECHOES)));
    if (k >= 4) clear_pending();
  end

  // A hold outside the range is refused at the write, so every commit of a
  // good set after it is taken, whatever was written.
  program_set(good);
  foreach (holds[i]) begin
    logic [31:0] rules;
    bit          refuse;
    int          kept;
    u_apb.read(REG_GLB_COINC, data);
    refuse = holds[i] < COINC_HOLD_MIN || holds[i] > COINC_HOLD_MAX;
    kept   = refuse ? int'(data) : holds[i];
    cf_hold_write(32'(holds[i]), 4'hf, refuse, kept);
    commit();
    u_apb.read(REG_COMMIT_RULES, rules);
    check(rules == 32'd0, $sformatf("GLB_COINC write of %0d: COMMIT_RULES 0x%08h", holds[i],
                                    rules));
    clear_pending();
  end

  // a run at the smallest hold, with the register written once it runs
  cf_hold_write(32'(COINC_HOLD_MIN), 4'hf, 1'b0, COINC_HOLD_MIN);
  num_rows = 1;
  start_run(1);
  repeat (50) @(posedge clk);
  cf_hold_write(32'd4, 4'hf, 1'b1, COINC_HOLD_MIN);
  cf_hold_write(32'd470, 4'hf, 1'b0, 470);
  wait_packets(1);
  check_rows();
  check(model.regs.coinc_hold_run == COINC_HOLD_MIN, $sformatf(
        "the model took a hold of %0d", model.regs.coinc_hold_run));
endtask

// A pending commit is only taken by a row start, so an accepted commit is
// cleared by a reset, and the shadow set is written again.
task automatic clear_pending();
  mlh_row_cfg image;
  image = shadow_image;
  apply_reset(8);
  cf_admissions();
  program_set(image);
endtask

task automatic coinc_cf_test();
  string name;
  if (!$value$plusargs("coinc=%s", name)) $fatal(1, "test coinc_cf needs +coinc=NAME");
  case (name)
    "smoke":        tc_coinc_smoke();
    "mixed":        tc_coinc_mixed();
    "cal":          tc_coinc_cal();
    "cf1":          tc_coinc_cf1();
    "cf1_limit":    tc_coinc_cf1_limit();
    "hold_edge":    tc_coinc_hold_edge();
    "hold_exact":   tc_coinc_hold_exact();
    "hold_ends":    tc_coinc_hold_ends();
    "hold_refused": tc_coinc_hold_refused();
    "cf3":          tc_coinc_cf3();
    "window_edge":  tc_coinc_window_edge();
    "cf4_part":     tc_coinc_cf4_down(1'b0);
    "cf4_whole":    tc_coinc_cf4_down(1'b1);
    "cf4_parity":   tc_coinc_cf4_parity();
    "link_il":      tc_coinc_link_il();
    "down_il":      tc_coinc_down_il();
    "rule13":       tc_coinc_rule13();
    "pace":         tc_coinc_pace();
    default:        $fatal(1, "unknown coincidence case '%s'", name);
  endcase
  coinc_check_admissions();
endtask
