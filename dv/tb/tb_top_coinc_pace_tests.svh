// =============================================================================
// tb_top_coinc_pace_tests.svh : paced marker release at the top level
// =============================================================================

// ===========================================================================
// Scene
// ===========================================================================
// Start of the filtered burst on pixel 15, and of the unfiltered traffic of
// the other row on port 0, in TDC steps
localparam int PACE_BURST_AT = 100;
localparam int PACE_NEXT_AT = 100;

// Row 0 is filtered and row 1 is not, both at the largest queue threshold.
// Row 0 sends a 64-event burst on pixel 15 every shot. Its only partners are
// on pixel 16, which port 1 sends after some 200 events of pixels 17 to 31,
// so the whole burst waits in the marker and is final at once about 400
// cycles after the fire. Row 1 sends events on port 0 from the start of each
// shot, among them pixel 7 of the same bank, so at the pass boundaries C(0)
// to C(1) and F(0) to F(1) they reach the port while the burst leaves the
// marker. With +coinc_next_burst they are a 64-event burst on pixel 7.
function automatic void pace_scenes(bit next_burst);
  mlh_tb_scene filtered;
  mlh_tb_scene plain;
  cf_scene(0.0);
  u_sensor.scene.pulse_sigma = 1.0;

  filtered              = u_sensor.scene.copy();
  filtered.burst_pixel  = 15;
  filtered.burst_start  = PACE_BURST_AT;
  filtered.burst_events = 64;
  filtered.burst_every  = 1;
  filtered.add_target(16, real'(PACE_BURST_AT + 32), 6.0);
  filtered.add_span(17, 2 * TB_PIX_PER_PORT - 1, real'(PACE_BURST_AT + 32), 0.0, 30.0);

  plain = u_sensor.scene.copy();
  if (next_burst) begin
    plain.burst_pixel  = 7;
    plain.burst_start  = PACE_NEXT_AT;
    plain.burst_events = 64;
    plain.burst_every  = 1;
  end else begin
    // a flat return of about eight detections on every pixel, which every
    // port sends in pixel order, so all ports reach one bank at once
    foreach (plain.ambient[p]) plain.ambient[p] = 0.0004;
    plain.add_span(0, NUM_PIXELS - 1, real'(PACE_NEXT_AT), 0.0, 11.1);
  end

  u_sensor.row_scene[0] = filtered;
  u_sensor.row_scene[1] = plain;
  u_sensor.send_last(1, 16);
endfunction

// ===========================================================================
// Checks
// ===========================================================================
// Events of row 1 on port 0 sent within 128 cycles of the first pixel 16
// event of the last shot of each row 0 pass, when the burst of that shot
// leaves the marker; the fewest over the pass boundaries
function automatic int pace_overlap(bit burst_only, output int boundaries);
  int fewest;
  fewest     = -1;
  boundaries = 0;
  for (int s = 0; s + 1 < u_laser.shots.size(); s++) begin
    longint release_at;
    int     n;
    if (u_laser.shots[s].row != 0 || u_laser.shots[s+1].row != 1) continue;
    boundaries++;
    release_at = -1;
    foreach (u_sensor.sent[i])
    if (u_sensor.sent[i].shot == s && u_sensor.sent[i].pixel == 16 && !u_sensor.sent[i].lost
          && (release_at < 0 || u_sensor.sent[i].sent_cycle < release_at))
      release_at = u_sensor.sent[i].sent_cycle;
    n = 0;
    foreach (u_sensor.sent[i])
    if (u_sensor.sent[i].shot == s + 1 && u_sensor.sent[i].port == 0 && !u_sensor.sent[i].lost
          && (!burst_only || u_sensor.sent[i].kind == KIND_BURST) && release_at >= 0
          && u_sensor.sent[i].sent_cycle >= release_at
          && u_sensor.sent[i].sent_cycle < release_at + 128)
      n++;
    $display("%s: shot %0d released from cycle %0d, %0d events of shot %0d on port 0 meet it",
             test_name, s, release_at, n, s + 1);
    if (fewest < 0 || n < fewest) fewest = n;
  end
  return fewest;
endfunction

// no event lost to an overrun: statistics, flags, error records, interrupt
task automatic pace_nothing_lost();
  logic [31:0] irq_status;
  for (int p = 0; p < NUM_PORTS; p++)
  check(stat_seen[8*p+STAT_P_OVERRUN] == 0, $sformatf("port %0d lost %0d events to overrun", p,
                                                      stat_seen[8*p+STAT_P_OVERRUN]));
  for (int r = 0; r < u_sink.packets; r++) begin
    for (int p = 0; p < NUM_PIXELS; p++)
    check(!pixel_flags(r, p) [FLAG_OVERRUN], $sformatf("row %0d pixel %0d has an overrun flag", r,
                                                      p));
    check(error_records(r, SRC_ROUTER, 1) == 0, $sformatf("row %0d holds %0d overrun records", r,
                                                          error_records(r, SRC_ROUTER, 1)));
  end
  u_apb.read(REG_IRQ_STATUS, irq_status);
  check(!irq_status[IRQ_OVERRUN], "OVERRUN interrupt status set");
endtask

// ===========================================================================
// Cases
// ===========================================================================
// Interleaved filtered and unfiltered rows at the queue threshold of 63. With
// +coinc_next_burst the unfiltered row sends a 64-event burst on pixel 7
// that arrives while the filtered burst of pixel 15 is released.
task automatic tc_coinc_pace();
  mlh_row_cfg plain;
  bit         next_burst;
  int         boundaries;
  int         fewest;
  next_burst = $test$plusargs("coinc_next_burst");
  test_name  = next_burst ? "tc_coinc_pace_burst" : "tc_coinc_pace";
  cf_cfg(1, 48);
  cfg.queue_threshold = 63;
  cfg.shot_period     = 450;
  pace_scenes(next_burst);
  apply_reset(8);
  cf_admissions();
  cf_hold_write(32'(COINC_HOLD_MAX), 4'hf, 1'b0, COINC_HOLD_MAX);
  num_rows = 2;
  start_run(2);
  while (u_laser.shots.size() < 1) @(posedge clk);
  plain          = cfg.copy();
  plain.coinc_en = 1'b0;
  program_set(plain);
  commit();
  wait_packets(2);
  u_sensor.row_scene.delete();
  check_rows();
  u_sensor.clear_order();

  check(model.rows.size() == 2 && model.rows[0].cfg.coinc_en && !model.rows[1].cfg.coinc_en
        && model.rows[0].cfg.queue_threshold == 63 && model.rows[1].cfg.queue_threshold == 63,
        "the rows did not run filtered and then unfiltered at the threshold of 63");
  check(model.interleaved, "the run was not interleaved");
  fewest = pace_overlap(next_burst, boundaries);
  check(boundaries == 2 && fewest >= (next_burst ? 16 : 4), $sformatf(
        "%0d pass boundaries from row 0 to row 1, at least %0d events meet a release", boundaries,
        fewest));
  check(model.coinc_events > 0, "no event of the filtered row was coincident");
  $display("%s: %0d pixel-shots discarded at admission", test_name, stat_seen[STAT_DISCARDS]);
`ifndef MLH_GLS
  for (int b = 0; b < ADMIT_BANKS; b++)
  $display("%s: bank queue %0d reached %0d entries", test_name, b,
           u_admit_monitor.log.max_level[b]);
`endif
  pace_nothing_lost();
endtask
