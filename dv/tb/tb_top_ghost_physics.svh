// =============================================================================
// tb_top_ghost_physics.svh : ghost row against the photon physics model
// =============================================================================

// retroreflector of the scene, as the physics model reads it back
task automatic ghost_physics_retro(int fd, int pixel, real time_steps, real photons, int spread,
                                   real fraction);
  u_sensor.scene.add_retro(pixel, time_steps, photons, spread, fraction);
  $fdisplay(fd, "retro %0d %f %f %0d %f", pixel, time_steps, photons, spread, fraction);
endtask

task automatic ghost_physics_target(int fd, int pixel, real time_steps, real photons);
  u_sensor.scene.add_target(pixel, time_steps, photons);
  $fdisplay(fd, "target %0d %f %f", pixel, time_steps, photons);
endtask

task automatic ghost_physics_test();
  string name;
  int    fd;
  int    code;
  int    shots;
  int    notes;
  int    ghosts;
  int    spads;
  real   rate;

  // one ghost row of 128 coarse bins of 1 ns, 16 SPADs and a 64-step dead time
  shots     = meas_setting("phys_shots", 16);
  test_name = $sformatf("top_ghost_physics_s%0d", shots);
  quick_cfg(128, 0, shots);
  cfg.fine_shots        = 16;
  cfg.coarse_spads_log2 = 4;
  cfg.fine_spads_log2   = 4;
  cfg.coarse_dead_span  = 4;
  cfg.fine_dead_span    = 64 >> cfg.fine_width;
  cfg.dump_coarse       = 1'b0;
  cfg.dump_fine         = 1'b0;
  cfg.ghost_en          = 1'b1;
  cfg.ghost_thresh      = 768;
  cfg.ghost_ratio       = 64;
  cfg.ghost_span        = 2;
  cfg.ghost_tol         = 1;
  cfg.shot_period       = 1125;
  if (cfg.retire_time > 8 * cfg.shot_period) cfg.shot_period = cfg.retire_time / 8 + 1;

  void'($system("mkdir -p build/dv_dumps"));
  name = $sformatf("build/dv_dumps/%s.txt", test_name);
  fd   = $fopen(name, "w");

  // Photons are per SPAD and shot in the design review's case and per pixel
  // in the scene. Targets sit in the middle of their bins, so that a pulse
  // stays in one bin.
  default_scene(0.0, 0.0);
  u_sensor.scene.clear_targets();
  spads = u_sensor.scene.spads;
  rate  = 0.05 * real'(spads) / real'(cfg.coarse_range());
  for (int p = 0; p < NUM_PIXELS; p++) begin
    u_sensor.scene.ambient[p] = rate;
    $fdisplay(fd, "ambient %0d %.12e", p, rate);
  end
  ghost_physics_retro(fd, 5, 40.5 * 16.0, 100.0 * spads, 2, 0.02);
  ghost_physics_retro(fd, 13, 70.5 * 16.0, 5.0 * spads, 2, 0.01);
  ghost_physics_target(fd, 14, 70.5 * 16.0, 0.5 * spads);
  ghost_physics_retro(fd, 24, 100.5 * 16.0, 2.0 * spads, 2, 0.02);
  for (int p = 0; p < NUM_PIXELS; p++)
  ghost_physics_target(fd, p, (20.5 + real'(p % 8)) * 16.0, 0.1 * spads);
  u_sensor.scene.burst_pixel = -1;

  u_watchdog.limit = longint'(cfg.coarse_shots + cfg.fine_shots) * cfg.shot_period + 120_000;
  apply_reset(8);
  run_rows(1);

  $fdisplay(fd, "scene %0d %0d %0d %f %0d %0d %0d %0d", NUM_PIXELS, spads,
            u_sensor.scene.dead_steps, u_sensor.scene.pulse_sigma, cfg.coarse_bins,
            cfg.coarse_width, cfg.coarse_spads_log2, cfg.coarse_dead_span);
  $fdisplay(fd, "ghost %0d %0d %0d %0d", cfg.ghost_thresh, cfg.ghost_ratio, cfg.ghost_span,
            cfg.ghost_tol);
  for (int p = 0; p < NUM_PIXELS; p++)
  $fdisplay(fd, "denom %0d %0d", p, model.rows[0].denom[0][p]);
  notes  = 0;
  ghosts = 0;
  foreach (model.ghost_notes[i]) begin
    ghost_note_t n;
    n = model.ghost_notes[i];
    if (n.row != model.rows[0].number) continue;
    $fdisplay(fd, "note %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", n.row, n.parity, n.pixel,
              n.cand, n.bin, n.prob, n.cap, n.lambda, n.retro, n.source, n.ghost);
    notes++;
    ghosts += n.ghost;
  end
  $fclose(fd);
  $display("%s: %0d ghost notes, %0d ghosts", test_name, notes, ghosts);
  check(notes > 0, "the model gave no ghost note for the row");

  // the checker first passes its own drawn rows, so that a broken model fails
  code = $system(
      "python3 dv/model/ghost_physics.py --selftest build/dv_dumps > build/dv_dumps/ghost_physics_selftest.log");
  check(code == 0, $sformatf("photon physics self-test exit code %0d", code));
  code = $system($sformatf("python3 dv/model/ghost_physics.py --name %s %s", test_name, name));
  check(code == 0, $sformatf("photon physics model exit code %0d on %s", code, name));
endtask
