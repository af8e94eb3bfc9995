// =============================================================================
// tb_top_cover_tests.svh : top-level tests of the remaining cover points
// =============================================================================

// ===========================================================================
// Pin helpers
// ===========================================================================
// completing cycle of the latest CTRL write with COMMIT set
function automatic longint commit_write_cycle();
  for (int i = u_pins.log.apb.size() - 1; i >= 0; i--)
  if (u_pins.log.apb[i].write && u_pins.log.apb[i].addr == REG_CTRL
        && u_pins.log.apb[i].wdata[CTRL_COMMIT])
    return u_pins.log.apb[i].cycle;
  return -1;
endfunction

task automatic wait_fires(int count);
  while (u_pins.log.fires.size() < count) @(posedge clk);
endtask

task automatic wait_until_cycle(longint cycle);
  while (u_pins.cycle < cycle) @(posedge clk);
endtask

// ===========================================================================
// Commit in the row wait, the zoom decision and the run end
// ===========================================================================
// The run is started on the reset values, so row 0 waits in the row wait for
// the clear of half 0 after reset (PIX_PER_BANK x 64 cycles) while the first
// set is committed. Row 1 takes the set committed in the zoom decision of
// row 0, and the set committed at the run end stays pending into the next run.
task automatic cover_commit_phases();
  mlh_row_cfg        zoom_set;
  mlh_row_cfg        end_set;
  mlh_row_cfg        end_bad;
  logic       [31:0] data;
  logic       [31:0] status;
  bit                error;
  longint            wait_commit;
  longint            zoom_commit;
  longint            end_commit;
  longint            coarse_end;
  longint            fine_end;

  test_name = "top_cover_commit_phases";
  quick_cfg(128, 0, 16);
  default_scene(0.0004, 3.0);
  zoom_set            = cfg.copy();
  zoom_set.fine_width = 0;
  zoom_set.taps       = '{1, 3, 1, 0, 0, 0, 0, 0};
  for (int p = 0; p < NUM_PIXELS; p++) zoom_set.cal[p] = (p % 5) - 2;
  for (int i = 0; i < 64; i++) zoom_set.walk[i] = 4 * i;
  end_set                 = zoom_set.copy();
  end_set.fine_width      = 1;
  end_set.fine_bins       = 48;
  end_set.num_taps        = 5;
  end_set.taps            = '{1, 2, 4, 2, 1, 0, 0, 0};
  end_set.interp_parabola = 1'b1;
  end_bad                 = end_set.copy();
  end_bad.coarse_bins     = 600;
  apply_reset(8);
  num_rows = 2;

  // row wait, accepted and then refused while pending
  u_apb.write(REG_GLB_DMA_BASE, DMA_BASE);
  u_apb.write(REG_GLB_ROWS, 32'd2);
  u_apb.write(REG_CTRL, 32'(1 << CTRL_RUN_START));
  program_set(cfg);
  commit();
  wait_commit = commit_write_cycle();
  u_apb.transfer(1'b1, REG_CTRL, 32'(1 << CTRL_COMMIT), 4'hf, data, error);
  check(error, "commit request while a commit is pending was not refused");
  u_apb.read(REG_STATUS, status);
  check(status[STATUS_COMMIT_PENDING] && !status[STATUS_COMMIT_REFUSED], $sformatf(
        "STATUS 0x%08h after the refused request, pending expected", status));

  // zoom decision of row 0
  wait_fires(cfg.coarse_shots);
  coarse_end = u_pins.log.fires[cfg.coarse_shots-1].cycle + cfg.retire_time + 40;
  wait_until_cycle(coarse_end);
  program_set(zoom_set);
  commit();
  zoom_commit = commit_write_cycle();
  u_apb.transfer(1'b1, REG_ROW_PEAK, cfg.word(REG_ROW_PEAK), 4'hf, data, error);
  check(error, "row register write while a commit is pending was not refused");
  u_apb.transfer(1'b1, REG_CTRL, 32'(1 << CTRL_COMMIT), 4'hf, data, error);
  check(error, "commit request while a commit is pending was not refused");

  // run end, after the last fine pass and before the last trailer
  wait_fires(2 * (cfg.coarse_shots + cfg.fine_shots));
  fine_end = u_pins.log.fires[2*(cfg.coarse_shots+cfg.fine_shots)-1].cycle + cfg.retire_time + 40;
  wait_until_cycle(fine_end);
  program_set(end_bad);
  commit(1'b1);
  u_apb.read(REG_COMMIT_RULES, data);
  check(data == 32'(end_bad.rules(NUM_ECHOES)), $sformatf(
        "COMMIT_RULES 0x%04h, 0x%04h broken", data, end_bad.rules(NUM_ECHOES)));
  program_set(end_set);
  commit();
  end_commit = commit_write_cycle();
  wait_packets(2);
  check_rows();

  // placement of each request against the fires and the stream
  check(wait_commit < u_pins.log.fires[0].cycle - ROW_START_LEAD - NUM_PIXELS - 8, $sformatf(
        "row wait commit in cycle %0d, not pending before row 0 fired in cycle %0d",
        wait_commit,
        u_pins.log.fires[0].cycle
        ));
  check(zoom_commit < u_pins.log.fires[cfg.coarse_shots].cycle, $sformatf(
        "zoom commit in cycle %0d after the first fine fire in cycle %0d",
        zoom_commit,
        u_pins.log.fires[cfg.coarse_shots].cycle
        ));
  check(end_commit < u_sink.beat_cycle[u_sink.beats.size()-1], $sformatf(
        "run end commit in cycle %0d after the last trailer in cycle %0d",
        end_commit,
        u_sink.beat_cycle[u_sink.beats.size()-1]
        ));

  $display(
      "%s: commits in cycle %0d (row 0 fires from %0d), %0d (coarse fires end %0d, fine fires start %0d), %0d (fine fires end %0d, last trailer %0d)",
      test_name, wait_commit, u_pins.log.fires[0].cycle, zoom_commit,
      u_pins.log.fires[cfg.coarse_shots-1].cycle, u_pins.log.fires[cfg.coarse_shots].cycle,
      end_commit, u_pins.log.fires[2*(cfg.coarse_shots+cfg.fine_shots)-1].cycle,
      u_sink.beat_cycle[u_sink.beats.size()-1]);

  // row 0 took the first set, row 1 the zoom set, the run end set waits
  u_apb.read(REG_COMMIT_ROW, data);
  check(data[15:0] == 16'd1, $sformatf("COMMIT_ROW %0d after the run, 1 expected", data[15:0]));
  check(
      model.rows[0].cfg.fine_width == cfg.fine_width && model.rows[1].cfg.fine_width == 0
        && model.rows[1].cfg.taps == zoom_set.taps,
      "model rows do not follow the commits");
  u_apb.read(REG_STATUS, status);
  check(status[STATUS_COMMIT_PENDING], "run end commit not pending after the run");

  // the next run takes the pending set at its first row, scored with both runs
  u_apb.write(REG_GLB_ROWS, 32'd1);
  u_apb.write(REG_CTRL, 32'(1 << CTRL_RUN_START));
  wait_packets(3);
  num_rows = 3;
  check_rows();
  check(model.rows.size() == 3 && model.rows[2].number == 0 && model.rows[2].cfg.interp_parabola,
        "the model does not run the next run's row on the run end set");
  u_apb.read(REG_COMMIT_ROW, data);
  check(data[15:0] == 16'd0, $sformatf("COMMIT_ROW %0d after the next run, 0 expected", data[15:0]
        ));
  u_apb.read(REG_STATUS, status);
  check(!status[STATUS_COMMIT_PENDING], "run end commit still pending after the next run");
  u_apb.read(REG_IRQ_STATUS, data);
  check(data[IRQ_COMMIT_DONE], "COMMIT_DONE not set by the next run");
  begin
    logic   [127:0] header;
    logic   [127:0] expected;
    mlh_row         next_row;
    next_row = new(0, end_set, NUM_PIXELS, 0);
    header   = u_sink.beats[u_sink.packet_start[2]];
    expected = header_beat(next_row, NUM_PIXELS, NUM_ECHOES);
    check(header[127:107] == expected[127:107] && header[84:52] == expected[84:52], $sformatf(
          "header of the next run 0x%032h, set fields of 0x%032h expected", header, expected));
  end
endtask

// ===========================================================================
// Segment slip on the upper half
// ===========================================================================
// The lower half of an event is never sent, so the next upper half on the
// port arrives while one is held.
task automatic cover_slip_upper();
  int injected[NUM_PORTS];
  test_name = "top_cover_slip_upper";
  quick_cfg(128, 0, 16);
  default_scene(0.0004, 3.0);
  expect_clean             = 1'b0;
  u_monitor.check_contract = 1'b0;
  foreach (injected[p]) injected[p] = 0;
  apply_reset(8);
  num_rows = 1;
  start_run(1);
  wait_fires(3);
  for (int p = 0; p < NUM_PORTS; p++) begin
    u_sensor.inject(p, INJ_SLIP_HI);
    injected[p]++;
  end
  // a bad upper half behind the held one drops both as one single-bit error
  wait_fires(20);
  u_sensor.inject(0, INJ_SLIP_HI);
  u_sensor.inject(0, INJ_SINGLE_HI);
  wait_packets(1);
  check_rows();
  for (int p = 0; p < NUM_PORTS; p++) begin
    int slips;
    int singles;
    read_stat(8 * p + STAT_P_SLIP, slips);
    read_stat(8 * p + STAT_P_SINGLE, singles);
    check(slips == injected[p] && singles == (p == 0), $sformatf(
          "port %0d counts %0d segment slips and %0d single-bit errors, %0d and %0d injected",
          p,
          slips,
          singles,
          injected[p],
          p == 0
          ));
  end
endtask

// ===========================================================================
// Heaviest burst on every port, no overrun
// ===========================================================================
// The 1 MHz worst load of eight events a pixel-shot on every pixel, and a
// 64-event burst in every shot that moves to the next port and bank shot by
// shot, with the stream stalled for 25% of cycles.
bit burst_walk_done = 1'b0;

function automatic int burst_pixel_of(int shot);
  int port;
  int pixels_per_port;
  pixels_per_port = NUM_PIXELS / NUM_PORTS;
  port            = shot % NUM_PORTS;
  return port * pixels_per_port + (shot / NUM_PORTS + port) % pixels_per_port;
endfunction

task automatic cover_port_bursts();
  bit burst_port[NUM_PORTS];
  test_name = "top_cover_port_bursts";
  quick_cfg(128, 0, 16);
  default_scene(0.0, 6.0);
  for (int p = 0; p < NUM_PIXELS; p++)
    u_sensor.scene.ambient[p] = 2.0 / real'(u_sensor.scene.gate_steps);
  u_sensor.scene.burst_start = cfg.coarse_range() / 2;
  u_sensor.scene.burst_every = 1;
  u_sink.stall_percent       = 25;
  apply_reset(8);
  burst_walk_done = 1'b0;
  fork
    while (!burst_walk_done) begin
      u_sensor.scene.burst_pixel = burst_pixel_of(u_laser.shots.size());
      @(posedge clk);
    end
  join_none
  run_rows(2);
  burst_walk_done = 1'b1;

  foreach (burst_port[p]) burst_port[p] = 1'b0;
  foreach (u_sensor.sent[i])
    if (u_sensor.sent[i].kind == KIND_BURST) burst_port[u_sensor.sent[i].port] = 1'b1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    int overrun;
    read_stat(8 * p + STAT_P_OVERRUN, overrun);
    check(overrun == 0, $sformatf("port %0d lost %0d events to overrun", p, overrun));
    check(burst_port[p], $sformatf("no burst was sent on port %0d", p));
  end
  check(
      stat_seen[STAT_DISCARDS] == 0 && stat_seen[STAT_ORPHANS] == 0
        && stat_seen[STAT_LATE_EVENTS] == 0,
      $sformatf(
      "discards %0d, orphans %0d, late events %0d under the burst load",
      stat_seen[STAT_DISCARDS],
      stat_seen[STAT_ORPHANS],
      stat_seen[STAT_LATE_EVENTS]
      ));
endtask

// ===========================================================================
// DMA same-slot wait
// ===========================================================================
// The response of row 0's last coarse burst is held until row 4, the next row
// of slot 0, has read out part of its coarse pass. Row 4's first coarse burst
// carries the same write ID and must wait for that response.
task automatic cover_dma_same_slot();
  int     coarse_bursts;
  int     held;
  int     row_shots;
  int     first_row4;
  longint row4_coarse_end;
  longint release_at;
  longint released;
  test_name = "top_cover_dma_same_slot";
  quick_cfg(128, 0, 16);
  default_scene(0.0004, 3.0);
  row_shots        = cfg.coarse_shots + cfg.fine_shots;
  coarse_bursts    = (NUM_PIXELS / 8) * ((cfg.coarse_bins / 2) * 2 / 16);
  held             = coarse_bursts - 1;
  u_watchdog.limit = 800_000;
  apply_reset(8);
  u_axi.hold_index    = held;
  u_axi.release_cycle = 64'h7fff_ffff_ffff;
  num_rows            = 5;
  start_run(5);

  // release once row 4's coarse readout has run for a while
  wait_fires(4 * row_shots + cfg.coarse_shots);
  row4_coarse_end = u_pins.log.fires[4*row_shots+cfg.coarse_shots-1].cycle + cfg.retire_time + 8;
  wait_until_cycle(row4_coarse_end + 1000);
  release_at          = u_pins.cycle;
  u_axi.release_cycle = u_axi.cycle;
  wait_packets(5);
  check_rows();

  check(u_axi.bursts[held].id == 4'b0000, $sformatf(
        "held burst %0d has ID %0d, row 0 coarse expected", held, u_axi.bursts[held].id));
  released   = u_axi.bursts[held].b_cycle;
  first_row4 = -1;
  foreach (u_axi.bursts[i]) begin
    if (i == held || u_axi.bursts[i].id != 4'b0000) continue;
    if (i > held && first_row4 < 0) first_row4 = i;
    check(u_axi.bursts[i].aw_cycle > released || i < held, $sformatf(
          "burst %0d of slot 0 presented in cycle %0d while burst %0d was outstanding",
          i,
          u_axi.bursts[i].aw_cycle,
          held
          ));
  end
  check(first_row4 >= 0, "row 4 wrote no coarse burst");
  check(u_pins.log.fires[4*row_shots+cfg.coarse_shots].cycle > release_at, $sformatf(
        "row 4's fine pass fired in cycle %0d, before the release in cycle %0d, so its coarse readout did not wait",
        u_pins.log.fires[4*row_shots+cfg.coarse_shots].cycle,
        release_at
        ));
  if (first_row4 >= 0)
    $display(
        "%s: burst %0d of slot 0 answered in cycle %0d, %0d cycles after row 4's coarse pass end; row 4's first coarse burst %0d presented in cycle %0d, its fine pass fired from cycle %0d",
        test_name,
        held,
        released,
        released - row4_coarse_end,
        first_row4,
        u_axi.bursts[first_row4].aw_cycle,
        u_pins.log.fires[4*row_shots+cfg.coarse_shots].cycle
    );
  check(released >= release_at, $sformatf(
        "held response accepted in cycle %0d, before its release in cycle %0d", released, release_at
        ));
endtask

// ===========================================================================
// Row settings at both ends of every range
// ===========================================================================
// One run of fifteen rows. Each row takes the set committed during the
// previous row, so every row has its own widths, counts, taps, windows,
// SPADS, threshold and interpolation. A link fault, a port down, a DMA error
// response and a missing strobe fall in the run.
localparam int ROW_END_ROWS = 15;

function automatic mlh_row_cfg row_end_set(int k);
  // coarse width, fine width, coarse bins, fine bins
  int plan[ROW_END_ROWS][4] = '{
      '{0, 0, 128, 16},
      '{0, 1, 300, 32},
      '{0, 2, 512, 64},
      '{0, 3, 160, 20},
      '{1, 0, 512, 32},
      '{1, 1, 256, 16},
      '{1, 2, 200, 40},
      '{1, 3, 128, 64},
      '{2, 0, 448, 64},
      '{2, 1, 300, 32},
      '{2, 2, 128, 16},
      '{2, 3, 506, 24},
      '{3, 1, 246, 64},
      '{3, 2, 128, 32},
      '{3, 3, 200, 16}
  };
  mlh_row_cfg c;
  int taps;
  c              = cfg.copy();
  c.coarse_width = plan[k][0];
  c.fine_width   = plan[k][1];
  c.coarse_bins  = plan[k][2];
  c.fine_bins    = plan[k][3];
  c.num_windows  = k % NUM_ECHOES + 1;
  taps           = k % 8 + 1;
  c.num_taps     = taps;
  foreach (c.taps[i]) c.taps[i] = (i < taps) ? ((i == (taps - 1) / 2) ? 4 : 1) : 0;
  c.coarse_spads_log2 = k % 5;
  c.fine_spads_log2   = k % 5;
  c.interp_parabola   = k % 2;
  c.queue_threshold   = (k == 5) ? 0 : (k == 2) ? 63 : 48;
  c.coarse_shots      = (k == 6) ? 64 : 16;
  c.fine_shots        = 16;
  c.dump_coarse       = c.coarse_bins <= 256;
  c.dump_fine         = 1'b1;
  c.retire_time       = c.retire_minimum(LINK_LATENCY);
  c.shot_period       = (c.retire_time / 2 > 450) ? c.retire_time / 2 : 450;
  return c;
endfunction

task automatic cover_row_ends();
  mlh_row_cfg sets      [    ROW_END_ROWS];
  int         first_fire[ROW_END_ROWS + 1];
  test_name = "top_cover_row_ends";
  quick_cfg(128, 0, 16);
  foreach (sets[k]) sets[k] = row_end_set(k);
  first_fire[0] = 0;
  foreach (sets[k]) first_fire[k+1] = first_fire[k] + sets[k].coarse_shots + sets[k].fine_shots;
  foreach (sets[k])
    check(sets[k].rules(NUM_ECHOES) == 0, $sformatf(
          "row set %0d breaks commit rules 0x%04h", k, sets[k].rules(NUM_ECHOES)));

  // set 0 has the shortest range, so the scene fits every row
  cfg = sets[0].copy();
  default_scene(0.0004, 3.0);
  expect_clean             = 1'b0;
  u_monitor.check_contract = 1'b0;
  u_watchdog.limit         = 1_500_000;
  u_axi.inject(40, 2'b10);
  u_laser.drop_strobe.push_back(first_fire[9] + 3);
  apply_reset(8);
  num_rows = ROW_END_ROWS;
  start_run(ROW_END_ROWS);
  for (int k = 0; k < ROW_END_ROWS; k++) begin
    wait_fires(first_fire[k] + 2);
    if (k == 3) u_sensor.inject(1, INJ_SINGLE_HI);
    if (k == 7) u_sensor.inject(NUM_PORTS - 1, INJ_DOWN, 300);
    if (k + 1 < ROW_END_ROWS) begin
      program_set(sets[k+1]);
      commit();
    end
  end
  wait_packets(ROW_END_ROWS);
  check_rows();

  foreach (sets[k]) begin
    check(k < model.rows.size(), $sformatf("row %0d never fired", k));
    if (k < model.rows.size())
      check(
          model.rows[k].cfg.coarse_bins == sets[k].coarse_bins
            && model.rows[k].cfg.fine_width == sets[k].fine_width
            && model.rows[k].cfg.num_taps == sets[k].num_taps,
          $sformatf("row %0d does not run its own set", k));
  end
endtask

// ===========================================================================
// Port down and relock while tags of both parities are live
// ===========================================================================
// The retire time of six shot periods keeps the last tags of C(0) live well
// into C(1). The port goes down on its first event after the first fire of
// C(1) and relocks on the rest of that shot's events, both inside that window.
task automatic cover_relock_parities();
  test_name = "top_cover_two_parities";
  quick_cfg(128, 0, 16);
  cfg.dump_coarse = 1'b0;
  cfg.retire_time = 6 * cfg.shot_period;
  default_scene(0.0004, 6.0);
  expect_clean             = 1'b0;
  u_monitor.check_contract = 1'b0;
  interleave_mode          = 1'b1;
  apply_reset(8);
  num_rows = 2;
  start_run(2);

  il_wait_fires(1, 1);
  repeat (2) @(posedge clk);
  u_sensor.inject(NUM_PORTS - 1, INJ_DOWN, 40);

  wait_packets(2);
  check_rows();
  check(il_model_errs(SRC_RX, 1, 0) == 1 && il_model_errs(SRC_RX, 1, 1) == 1, $sformatf(
        "port-down events of parity 0 and 1: %0d and %0d, one each expected",
        il_model_errs(SRC_RX, 1, 0), il_model_errs(SRC_RX, 1, 1)));
  check(il_model_errs(SRC_RX, 2, 0) == 1 && il_model_errs(SRC_RX, 2, 1) == 1, $sformatf(
        "relock events of parity 0 and 1: %0d and %0d, one each expected",
        il_model_errs(SRC_RX, 2, 0), il_model_errs(SRC_RX, 2, 1)));
endtask
