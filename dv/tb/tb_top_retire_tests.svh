// =============================================================================
// tb_top_retire_tests.svh : events at the end of their tag, one-SPAD points
// =============================================================================

// ===========================================================================
// Events forwarded in the last live cycles of their tag
// ===========================================================================
// Shots 0 to 7 of each pass carry one event of the last pixel whose upper
// half is on the port 543 + k cycles after the fire, so time correction
// checks it 546 + k cycles after the fire. With a retire time of 550 the tag
// is live through fire + 549, so k = 0 to 3 are forwarded and k = 4 to 7 are
// late. The retire time is the sequencer's minimum for a link latency of 16
// cycles, and the late events break the sensor contract on purpose.
localparam int RETIRE_EDGE_TIME = 550;
localparam int RETIRE_EDGE_PERIOD = 120;
localparam int RETIRE_EDGE_OFFSET = 543;
localparam int RETIRE_EDGE_EVENTS = 8;
localparam int RETIRE_EDGE_STAMP = 700;
localparam int RETIRE_EDGE_STROBE = 3;
localparam int RETIRE_EDGE_LATENCY = 16;

task automatic retire_last_live_test();
  int pixel;
  int forwarded[2];
  int late;
  int placed_seen;
  int coarse_sum;
  int fine_events;

`ifdef MLH_SMALL
  test_name = "top_retire_last_live_small";
`else
  test_name = "top_retire_last_live";
`endif
  quick_cfg(128, 0, 16);
  cfg.dither_mask = 255;
  cfg.ref_limit   = 100;
  cfg.ref_timeout = 40;
  cfg.retire_time = RETIRE_EDGE_TIME;
  cfg.shot_period = RETIRE_EDGE_PERIOD;

  // light traffic on the other pixels, none of the scene on the last one
  default_scene(0.0001, 1.0);
  pixel = NUM_PIXELS - 1;
  u_sensor.scene.targets[pixel].delete();
  u_sensor.scene.ambient[pixel] = 0.0;
  u_sensor.scene.link_latency   = RETIRE_EDGE_LATENCY;
  for (int pass = 0; pass < 2; pass++)
    for (int k = 0; k < RETIRE_EDGE_EVENTS; k++)
      u_sensor.place(pass * cfg.coarse_shots + k, pixel, RETIRE_EDGE_STAMP, RETIRE_EDGE_OFFSET + k);
  u_laser.strobe_after     = RETIRE_EDGE_STROBE;
  u_monitor.check_contract = 1'b0;
  apply_reset(8);
  run_rows(1);

  // the stimulus as seen on the pins
  check(u_sensor.placed_late == 0, $sformatf(
        "%0d placed events left the sensor late", u_sensor.placed_late));
  foreach (u_pins.log.strobes[i])
    check(
        i < u_pins.log.fires.size() &&
          u_pins.log.strobes[i].cycle == u_pins.log.fires[i].cycle + RETIRE_EDGE_STROBE,
        $sformatf(
        "strobe %0d in cycle %0d, not %0d cycles after its fire",
        i,
        u_pins.log.strobes[i].cycle,
        RETIRE_EDGE_STROBE
        ));

  // Lookup two cycles after the lower half, late once the tag has retired.
  // This is the expectation of the sequencer's live span, apart from the
  // transaction model.
  forwarded   = '{0, 0};
  late        = 0;
  placed_seen = 0;
  foreach (u_pins.log.halves[i]) begin
    pin_half_t upper;
    longint    fire_at;
    longint    lookup;
    int        shot;
    int        pass;
    bit        lower;
    upper = u_pins.log.halves[i];
    if (upper.port != pixel / TB_PIX_PER_PORT || upper.seg || int'(upper.data[15:9]) != pixel)
      continue;
    shot = -1;
    foreach (u_pins.log.fires[f])
    if (u_pins.log.fires[f].cycle + RETIRE_EDGE_OFFSET <= upper.cycle &&
          upper.cycle < u_pins.log.fires[f].cycle + RETIRE_EDGE_OFFSET + RETIRE_EDGE_EVENTS)
      shot = f;
    placed_seen++;
    if (shot < 0) begin
      check(0, $sformatf("event of pixel %0d in cycle %0d at no placed cycle", pixel, upper.cycle));
      continue;
    end
    fire_at = u_pins.log.fires[shot].cycle;
    pass    = shot / cfg.coarse_shots;
    check(shot % cfg.coarse_shots == int'(upper.cycle - fire_at) - RETIRE_EDGE_OFFSET, $sformatf(
          "event of shot %0d on the port %0d cycles after its fire", shot, upper.cycle - fire_at));
    lower = 1'b0;
    for (int j = i + 1; j < u_pins.log.halves.size(); j++) begin
      if (u_pins.log.halves[j].cycle > upper.cycle + 1) break;
      if (u_pins.log.halves[j].port == upper.port)
        lower = u_pins.log.halves[j].cycle == upper.cycle + 1 && u_pins.log.halves[j].seg;
    end
    check(lower, $sformatf("lower half of shot %0d not in the cycle after its upper half", shot));
    lookup = upper.cycle + 1 + LOOKUP_DELAY;
    if (lookup <= fire_at + RETIRE_EDGE_TIME - 1) forwarded[pass]++;
    else late++;
  end
  check(
      placed_seen == 2 * RETIRE_EDGE_EVENTS && forwarded[0] == 4 && forwarded[1] == 4 && late == 8,
      $sformatf(
      "%0d placed events seen, %0d and %0d forwarded, %0d late; 16, 4, 4 and 8 intended",
      placed_seen,
      forwarded[0],
      forwarded[1],
      late
      ));

  // transaction model against the live span
  coarse_sum = 0;
  for (int b = 0; b < cfg.coarse_bins; b++) coarse_sum += model.rows[0].hist[pixel][b];
  fine_events = model.rows[0].oow[1][pixel];
  for (int w = 0; w < cfg.windows(); w++)
    for (int b = 0; b < cfg.fine_bins; b++) fine_events += model.rows[0].fine[pixel][w][b];
  check(coarse_sum == forwarded[0] && fine_events == forwarded[1], $sformatf(
        "model bins %0d coarse and %0d fine events of pixel %0d, %0d and %0d forwarded",
        coarse_sum,
        fine_events,
        pixel,
        forwarded[0],
        forwarded[1]
        ));
  check(model.stats[STAT_LATE_EVENTS] == late && model.stats[STAT_ORPHANS] == 0, $sformatf(
        "model counts %0d late events and %0d orphans, %0d and 0 expected",
        model.stats[STAT_LATE_EVENTS],
        model.stats[STAT_ORPHANS],
        late
        ));

  // block statistics, also compared slot by slot with the model
  check(
      stat_seen[STAT_LATE_EVENTS] == late && stat_seen[STAT_ORPHANS] == 0 &&
        stat_seen[STAT_DISCARDS] == 0,
      $sformatf(
      "LATE_EVENTS %0d, ORPHANS %0d, DISCARDS %0d; %0d, 0 and 0 expected",
      stat_seen[STAT_LATE_EVENTS],
      stat_seen[STAT_ORPHANS],
      stat_seen[STAT_DISCARDS],
      late
      ));
endtask

// ===========================================================================
// One SPAD a pixel in the measurement points
// ===========================================================================
// Pile-up at its worst: one SPAD with a 40-step dead time detects at most one
// photon of each target return. Four targets of 1.5 photons and 5 ambient
// photons a gate give about 8 detections a pixel-shot. The 64-event burst is
// left out, as one SPAD cannot detect it.
localparam real ONE_SPAD_AMBIENT = 5.0;
localparam int ONE_SPAD_DEAD_STEPS = 40;

function automatic void meas_one_spad_cfg();
`ifdef MLH_SMALL
  test_name = {"top_meas_sp1_small_", test_name.substr(9, test_name.len() - 1)};
`else
  test_name = {"top_meas_sp1_", test_name.substr(9, test_name.len() - 1)};
`endif
  cfg.coarse_spads_log2 = 0;
  cfg.fine_spads_log2   = 0;
  cfg.coarse_dead_span  = 4;
  cfg.fine_dead_span    = 48;
  cfg.num_taps          = 3;
  cfg.taps              = '{1, 2, 1, 0, 0, 0, 0, 0};
endfunction

function automatic void meas_one_spad_scene();
  u_sensor.scene.spads       = 1;
  u_sensor.scene.dead_steps  = ONE_SPAD_DEAD_STEPS;
  u_sensor.scene.burst_every = 0;
  for (int p = 0; p < NUM_PIXELS; p++)
  u_sensor.scene.ambient[p] = ONE_SPAD_AMBIENT / real'(u_sensor.scene.gate_steps);
endfunction

// Accuracy of every row of the run together, which fails the test when under
// the target. The pooled figure over the seeds is left to the summary.
task automatic meas_judge_accuracy(string name, int rows_run, int photon_seed);
  string files;
  int    code;
  files = "";
  for (int r = 0; r < rows_run; r++)
    files = {
      files,
      $sformatf(" build/dv_dumps/%s_%08h_row%0d.txt", name, photon_seed, model.rows[r].number)
    };
  code = $system($sformatf("python3 dv/model/accuracy.py --min-echoes 1 --name %s_accuracy_run%s",
                           name, files));
  check(code == 0, $sformatf(
        "accuracy of the %0d rows of %s under its target, exit code %0d", rows_run, name, code));
endtask
