// =============================================================================
// tb_top_overrun_tests.svh : port FIFO overrun beyond the sensor contract
// =============================================================================

// ===========================================================================
// Strong returns on one bank from every port
// ===========================================================================
// One pixel of bank 0 on each port (pixel 16 x port) returns about 51 events
// a shot at one time, so every port sends at its full rate into one bank
// queue and the port FIFOs overrun. The shot period lets the bank queue drain
// before the next shot, so every pixel-shot is admitted and the loss is the
// overrun alone.
task automatic test_overrun();
  int rows;
  int lost         [NUM_PORTS] [2];
  int flagged      [int];
  int pixel_events;

  test_name = "top_port_overrun";
  rows      = 2;
  quick_cfg(128, 0, 16);
  cfg.coarse_spads_log2 = 4;
  cfg.fine_spads_log2   = 4;
  cfg.shot_period       = 1500;
  default_scene(0.0, 0.0);
  u_sensor.scene.clear_targets();
  for (int port = 0; port < NUM_PORTS; port++)
    u_sensor.scene.add_target(TB_PIX_PER_PORT * port, 1000.0, 180.0);
  u_sensor.scene.spads       = 16;
  u_sensor.scene.dead_steps  = 16;
  u_sensor.scene.pulse_sigma = 16.0;
  u_watchdog.limit           = u_watchdog.cycle + rows *
      ((cfg.coarse_shots + cfg.fine_shots) * cfg.shot_period + 60_000);
  apply_reset(8);
  run_rows(rows);

  // load on pixel 0
  pixel_events = 0;
  foreach (u_sensor.sent[i]) pixel_events += (u_sensor.sent[i].pixel == 0);
  $display("%s: %0.1f events a pixel-shot on the bank 0 pixels, %0d overruns, %0d flag rises",
           test_name, real'(pixel_events) / real'(u_laser.shots.size()), overrun_pins.size(),
           overrun_flag_pins.size());

  // losses by port and half, against the statistic
  foreach (lost[p, h]) lost[p][h] = 0;
  foreach (overrun_pins[i]) lost[overrun_pins[i].port][overrun_pins[i].half]++;
  for (int port = 0; port < NUM_PORTS; port++) begin
    check(lost[port][0] > 0 && lost[port][1] > 0, $sformatf(
          "port %0d lost %0d coarse and %0d fine events, overrun in both halves expected",
          port,
          lost[port][0],
          lost[port][1]
          ));
    check(stat_seen[8*port+STAT_P_OVERRUN] == lost[port][0] + lost[port][1], $sformatf(
          "port %0d overrun statistic %0d, %0d events lost at the router",
          port,
          stat_seen[8*port+STAT_P_OVERRUN],
          lost[port][0] + lost[port][1]
          ));
  end
  check(stat_seen[STAT_DISCARDS] == 0 && stat_seen[STAT_ORPHANS] == 0, $sformatf(
        "discards %0d and orphans %0d, the load was to be admitted whole",
        stat_seen[STAT_DISCARDS],
        stat_seen[STAT_ORPHANS]
        ));

  // overrun flags on the bank 0 pixels only, error events one a port and half
  for (int r = 0; r < u_sink.packets; r++) begin
    for (int p = 0; p < NUM_PIXELS; p++) begin
      bit expected;
      expected = model.rows[r].overrun[0][p] || model.rows[r].overrun[1][p];
      check(pixel_flags(r, p) [FLAG_OVERRUN] == expected, $sformatf(
            "row %0d pixel %0d overrun flag %0d", r, p, pixel_flags(r, p) [FLAG_OVERRUN]));
      if (pixel_flags(r, p) [FLAG_OVERRUN]) flagged[p] = 1'b1;
    end
    check(error_records(r, SRC_ROUTER, 1) == 2 * NUM_PORTS, $sformatf(
          "row %0d holds %0d overrun error records, %0d expected",
          r,
          error_records(r, SRC_ROUTER, 1),
          2 * NUM_PORTS
          ));
  end
  foreach (flagged[p])
    check(p % TB_PIX_PER_PORT == 0, $sformatf("pixel %0d outside bank 0 flagged with an overrun", p));
  check(flagged.size() == NUM_PORTS, $sformatf(
        "%0d pixels flagged with an overrun, the %0d bank 0 pixels expected",
        flagged.size(),
        NUM_PORTS
        ));
endtask
