// =============================================================================
// tb_top_coinc_physics.svh : filtered row against the photon physics model
// =============================================================================

// coarse bin of the row's dump, as the DMA lays it out for parity 0
function automatic int coinc_dump_bin(int pixel, int bin);
  longint       addr;
  logic [127:0] beat;
  int           bank;
  int           lane;
  bank = pixel % 8;
  addr = longint'(DMA_BASE & 32'hffff_ff00) + longint'(pixel / 8) * 8192 + longint'(bin / 2) * 32 +
      longint'(bank / 4) * 16;
  lane = (bank % 4) * 2 + bin % 2;
  beat = u_axi.read_beat(addr);
  return int'(beat[16*lane+:16]);
endfunction

task automatic coinc_physics_test();
  string name;
  int    fd;
  int    code;
  int    range;
  int    coinc_min;
  int    photons_centi;
  int    bin_count;
  int    shots;
  int    first_pixel;
  int    last_pixel;
  real   rate;
  real   target_time;
  int    sent_ambient [];
  int    sent_signal  [];

  // one filtered row of 1 ns coarse bins with a coarse dump
  test_name = "top_coinc_physics";
  coinc_min = meas_setting("phys_coinc_min", 1);
  photons_centi = meas_setting("phys_photons", 100);
  bin_count = meas_setting("phys_bins", 512);
  shots = meas_setting("phys_shots", 256);
  quick_cfg(bin_count, 0, shots);
  cfg.fine_shots        = 16;
  cfg.coinc_en          = 1'b1;
  cfg.coinc_min         = coinc_min;
  cfg.coinc_window      = 16;
  cfg.totals_beat       = 1'b1;
  cfg.coarse_spads_log2 = 4;
  cfg.fine_spads_log2   = 4;
  cfg.coarse_dead_span  = 4;
  cfg.fine_dead_span    = 32;
  cfg.dump_coarse       = 1'b1;
  cfg.dump_fine         = 1'b0;
  cfg.shot_period       = 1125;
  if (cfg.retire_time > 8 * cfg.shot_period) cfg.shot_period = cfg.retire_time / 8 + 1;

  // ambient in photons a SPAD per 512 ns (8,192 steps), a wall over the middle pixels
  default_scene(0.0, 0.0);
  u_sensor.scene.clear_targets();
  range = cfg.coarse_range();
  rate  = real'(photons_centi) / 100.0 * real'(u_sensor.scene.spads) / 8192.0;
  for (int p = 0; p < NUM_PIXELS; p++) u_sensor.scene.ambient[p] = rate;
  first_pixel = NUM_PIXELS / 4;
  last_pixel  = NUM_PIXELS - NUM_PIXELS / 4 - 1;
  target_time = real'(range) * 0.4;
  u_sensor.scene.add_span(first_pixel, last_pixel, target_time, 0.0, 3.0);
  u_sensor.scene.burst_pixel = -1;

  u_watchdog.limit = longint'(cfg.coarse_shots + cfg.fine_shots) * cfg.shot_period + 120_000;
  apply_reset(8);
  run_rows(1);

  // detections sent in the coarse pass, by kind
  sent_ambient = new[NUM_PIXELS];
  sent_signal  = new[NUM_PIXELS];
  foreach (u_sensor.sent[i]) begin
    event_t e;
    e = u_sensor.sent[i];
    if (e.lost || e.shot >= model.shots.size() || model.shots[e.shot].pass != 0) continue;
    if (e.kind == KIND_AMBIENT) sent_ambient[e.pixel]++;
    else if (e.kind == KIND_SIGNAL) sent_signal[e.pixel]++;
  end

  void'($system("mkdir -p build/dv_dumps"));
  name = $sformatf("build/dv_dumps/%s_%0d_%0d_%0d.txt", test_name, coinc_min, photons_centi,
                   bin_count);
  fd   = $fopen(name, "w");
  $fdisplay(fd, "scene %0d %0d %0d %f %0d %0d %0d %0d %f %0d %0d %0d", NUM_PIXELS,
            u_sensor.scene.spads, u_sensor.scene.dead_steps, u_sensor.scene.pulse_sigma,
            cfg.coarse_bins, cfg.coarse_width, cfg.dither_mask, u_laser.ref_base,
            u_laser.ref_sigma, cfg.ref_limit, cfg.coinc_window, cfg.coinc_min);
  $fdisplay(fd, "shots %0d", model.rows[0].valid[0]);
  for (int p = 0; p < NUM_PIXELS; p++) $fdisplay(fd, "ambient %0d %.12e", p, rate);
  $fdisplay(fd, "span %0d %0d %f %f", first_pixel, last_pixel, target_time, 3.0);
  for (int p = 0; p < NUM_PIXELS; p++) begin
    string        line;
    logic [127:0] totals;
    line = $sformatf("coarse %0d", p);
    for (int b = 0; b < cfg.coarse_bins; b++) line = {line, $sformatf(" %0d", coinc_dump_bin(p, b))};
    $fdisplay(fd, "%s", line);
    totals = record_beat(0, p, 2);
    $fdisplay(fd, "totals %0d %0d %0d %0d %0d", p, totals[63:48], totals[47:32], totals[31:16],
              totals[15:0]);
    $fdisplay(fd, "sent %0d %0d %0d", p, sent_ambient[p], sent_signal[p]);
  end
  $fclose(fd);

  code = $system($sformatf("python3 dv/model/coinc_physics.py --name %s %s", test_name, name));
  check(code == 0, $sformatf("photon physics model exit code %0d on %s", code, name));
endtask
