// =============================================================================
// tb_top_ghost_tests.svh : retroreflector ghost rejection at the top level
// =============================================================================

localparam int GHOST_SLOT = 80;

typedef enum int {
  EXPECT_GHOST,
  EXPECT_KEPT,
  EXPECT_RETRO
} ghost_expect_e;

typedef struct {
  int            row;
  int            pixel;
  int            bin;
  ghost_expect_e kind;
} ghost_expect_t;

ghost_expect_t ghost_expects[$];
mlh_tb_scene   ghost_scenes [int];

// ===========================================================================
// Settings
// ===========================================================================
function automatic void ghost_set(mlh_row_cfg c, bit enable, int span, int tol, int ratio,
                                  int thresh);
  c.ghost_en     = enable;
  c.ghost_span   = span;
  c.ghost_tol    = tol;
  c.ghost_ratio  = ratio;
  c.ghost_thresh = thresh;
endfunction

// The lanes count the scene's SPADs, and the dead spans cover its 64-step
// dead time, so a bin's detection probability is the scene's.
function automatic void ghost_cfg(int bin_count, int width, int shots, int spads_log2);
  quick_cfg(bin_count, width, shots);
  cfg.coarse_spads_log2 = spads_log2;
  cfg.fine_spads_log2   = spads_log2;
  cfg.coarse_dead_span  = (64 + cfg.coarse_step() - 1) / cfg.coarse_step();
  cfg.fine_dead_span    = 64 >> cfg.fine_width;
  ghost_set(cfg, 1'b1, 2, 1, 64, 1024);
endfunction

// sharp pulses, so a return lands in the bin whose centre it is placed at
function automatic void ghost_scene(real ambient);
  default_scene(ambient, 0.0);
  u_sensor.scene.clear_targets();
  u_sensor.scene.pulse_sigma = 1.0;
  u_sensor.scene.spads       = 1 << cfg.coarse_spads_log2;
  u_sensor.scene.dead_steps  = 64;
endfunction

function automatic real ghost_at(int bin);
  return real'(bin * cfg.coarse_step() + cfg.coarse_step() / 2);
endfunction

function automatic int ghost_bin_of(mlh_row_cfg c, real time_steps);
  return int'($floor(time_steps / real'(c.coarse_step())));
endfunction

// ===========================================================================
// Photon estimate of the specification
// ===========================================================================
function automatic int ghost_lambda(int prob);
  int x;
  int e;
  int m;
  int j;
  if (prob == 0) return 0;
  x = 65536 - prob;
  e = 0;
  while (e < 15 && !x[15-e]) e++;
  m = (x << e) & 16'hffff;
  j = (m >> 8) & 7'h7f;
  return int'($floor(256.0 * real'(e) * $ln(2.0) + 0.5))
       + int'($floor(-256.0 * $ln((32768.0 + 256.0 * real'(j) + 128.0) / 65536.0) + 0.5));
endfunction

// ===========================================================================
// Expectations
// ===========================================================================
function automatic void ghost_expect(int row, int pixel, int bin, ghost_expect_e kind);
  ghost_expect_t x;
  x.row   = row;
  x.pixel = pixel;
  x.bin   = bin;
  x.kind  = kind;
  ghost_expects.push_back(x);
endfunction

function automatic void ghost_drop_pixel(int pixel);
  for (int i = ghost_expects.size() - 1; i >= 0; i--)
    if (ghost_expects[i].pixel == pixel) ghost_expects.delete(i);
endfunction

function automatic mlh_tb_scene ghost_scene_of(int row);
  return ghost_scenes.exists(row) ? ghost_scenes[row] : u_sensor.scene;
endfunction

// Expectations from the scene of one row, for scenes whose blooms lie well
// below the ratio of their source and whose real targets lie well above it.
// A bloom is a ghost when the row rejects ghosts and it lies within D pixels
// and B bins of its source, unless a real target shares its bin. The
// strongest target of a source pixel is a retroreflector, and a real target
// of at least min_real photons is kept.
function automatic void ghost_expect_scene(int row, real min_real);
  mlh_tb_scene s;
  mlh_row_cfg  c;
  if (row >= model.rows.size()) return;
  s = ghost_scene_of(row);
  c = model.rows[row].cfg;
  if (!c.ghost_en) return;
  for (int p = 0; p < NUM_PIXELS; p++) begin
    int strongest;
    bit is_source;
    strongest = -1;
    is_source = 1'b0;
    foreach (s.targets[p][k]) begin
      if (s.targets[p][k].bloom_of >= 0) continue;
      if (strongest < 0 || s.targets[p][k].signal > s.targets[p][strongest].signal) strongest = k;
    end
    for (int q = 0; q < NUM_PIXELS; q++)
      foreach (s.targets[q][k]) if (s.targets[q][k].bloom_of == p) is_source = 1'b1;

    foreach (s.targets[p][k]) begin
      mlh_tb_target t;
      int           bin;
      t   = s.targets[p][k];
      bin = ghost_bin_of(c, t.time_steps);
      if (t.bloom_of < 0) begin
        if (is_source && k == strongest) ghost_expect(row, p, bin, EXPECT_RETRO);
        else if (t.signal >= min_real) ghost_expect(row, p, bin, EXPECT_KEPT);
      end else begin
        bit shared;
        int source_bin;
        int distance;
        shared = 1'b0;
        foreach (s.targets[p][i])
          if (s.targets[p][i].bloom_of < 0
              && ghost_bin_of(c, s.targets[p][i].time_steps) - bin <= 1
              && bin - ghost_bin_of(c, s.targets[p][i].time_steps) <= 1)
            shared = 1'b1;
        if (shared) continue;
        source_bin = -1000;
        begin
          real best;
          best = -1.0;
          foreach (s.targets[t.bloom_of][i])
            if (s.targets[t.bloom_of][i].bloom_of < 0 && s.targets[t.bloom_of][i].signal > best) begin
              best       = s.targets[t.bloom_of][i].signal;
              source_bin = ghost_bin_of(c, s.targets[t.bloom_of][i].time_steps);
            end
        end
        distance = (p > t.bloom_of) ? p - t.bloom_of : t.bloom_of - p;
        if (c.ghost_ratio > 0 && distance <= c.ghost_span && bin - source_bin <= c.ghost_tol
            && source_bin - bin <= c.ghost_tol)
          ghost_expect(row, p, bin, EXPECT_GHOST);
        else ghost_expect(row, p, bin, EXPECT_KEPT);
      end
    end
  end
endfunction

// ===========================================================================
// Checks
// ===========================================================================
function automatic int ghost_note_count(int row, int pixel, bit ghosts_only);
  int n;
  n = 0;
  foreach (model.ghost_notes[i])
    if (model.ghost_notes[i].row == row && model.ghost_notes[i].pixel == pixel
        && (!ghosts_only || model.ghost_notes[i].ghost))
      n++;
  return n;
endfunction

function automatic void ghost_print_notes(int row, int pixel);
  foreach (model.ghost_notes[i]) begin
    ghost_note_t g;
    g = model.ghost_notes[i];
    if (g.row == row && g.pixel == pixel)
      $display("%s: row %0d pixel %0d candidate %0d bin %0d prob %0d cap %0d lambda %0d retro %0d source %0d ghost %0d",
               test_name, g.row, g.pixel, g.cand, g.bin, g.prob, g.cap, g.lambda, g.retro,
               g.source, g.ghost);
  end
endfunction

// A reset that also hands the model the admission decisions at the router,
// because a strong source fills its bank queue in a few cycles.
task automatic ghost_apply_reset();
  apply_reset(8);
  coinc_admissions();
endtask

// Each expectation against the model's decisions. A ghost expectation needs
// every candidate in its bin and the bins beside it to be a ghost, a kept or
// retroreflector one needs the strongest candidate there to be kept.
function automatic void ghost_check_expects();
  int checked;
  checked = 0;
  foreach (ghost_expects[i]) begin
    ghost_expect_t x;
    int            found;
    int            best;
    x     = ghost_expects[i];
    found = 0;
    best  = -1;
    foreach (model.ghost_notes[n]) begin
      ghost_note_t g;
      g = model.ghost_notes[n];
      if (g.row != x.row || g.pixel != x.pixel || g.bin - x.bin > 1 || x.bin - g.bin > 1)
        continue;
      found++;
      if (best < 0 || g.cand < model.ghost_notes[best].cand) best = n;
      if (x.kind == EXPECT_GHOST)
        check(g.ghost, $sformatf(
              "row %0d pixel %0d bin %0d: bloom candidate %0d kept (lambda %0d, cap %0d, retro %0d)",
              x.row, x.pixel, g.bin, g.cand, g.lambda, g.cap, g.retro));
    end
    // a weak real target may be crowded out of a full list of eight
    if (found == 0 && x.kind == EXPECT_KEPT && ghost_note_count(x.row, x.pixel, 1'b0) == 8)
      continue;
    check(found > 0, $sformatf("row %0d pixel %0d bin %0d: no candidate for the %s", x.row,
                               x.pixel, x.bin, (x.kind == EXPECT_GHOST) ? "bloom" : "target"));
    if (found == 0) continue;
    checked++;
    if (x.kind == EXPECT_GHOST && ghost_note_count(x.row, x.pixel, 1'b1) == 0
        || x.kind != EXPECT_GHOST && model.ghost_notes[best].ghost)
      ghost_print_notes(x.row, x.pixel);
    if (x.kind != EXPECT_GHOST)
      check(!model.ghost_notes[best].ghost, $sformatf(
            "row %0d pixel %0d bin %0d: real target rejected as a ghost (lambda %0d)", x.row,
            x.pixel, model.ghost_notes[best].bin, model.ghost_notes[best].lambda));
    // only the first two retroreflectors of a pixel are sources
    if (x.kind == EXPECT_RETRO) begin
      int ahead;
      ahead = 0;
      foreach (model.ghost_notes[n])
        if (model.ghost_notes[n].row == x.row && model.ghost_notes[n].pixel == x.pixel
            && model.ghost_notes[n].retro && model.ghost_notes[n].cand < model.ghost_notes[best].cand)
          ahead++;
      check(model.ghost_notes[best].retro && model.ghost_notes[best].source == (ahead < 2),
            $sformatf(
            "row %0d pixel %0d bin %0d: retro %0d source %0d, retroreflector expected (lambda %0d, cap %0d, %0d ahead of it)",
            x.row, x.pixel, model.ghost_notes[best].bin, model.ghost_notes[best].retro,
            model.ghost_notes[best].source, model.ghost_notes[best].lambda,
            model.ghost_notes[best].cap, ahead));
    end
  end
  $display("%s: %0d scene expectations checked, %0d ghost notes", test_name, checked,
           model.ghost_notes.size());
endfunction

// Ghost fields of the stream, from the spec and the model's notes, beside the
// scoreboard: header settings, beats a record, the ghost count of every
// record and its retroreflector bits against the model's record.
function automatic void ghost_check_stream();
  longint total;
  total = 0;
  for (int r = 0; r < u_sink.packets && r < model.rows.size(); r++) begin
    logic       [127:0] header;
    logic       [ 28:0] fields;
    mlh_row_cfg         c;
    int                 per_record;
    header     = u_sink.beats[u_sink.packet_start[r]];
    c          = model.rows[r].cfg;
    per_record = (c.ghost_en || c.totals_beat) ? 3 : 2;
    fields     = c.ghost_en ? {1'b1, 1'b1, 4'(c.ghost_span), 3'(c.ghost_tol),
                               8'(c.ghost_ratio), 12'(c.ghost_thresh)}
                            : {c.totals_beat, 28'd0};
    check(header[40:12] == fields, $sformatf("row %0d header bits 40:12 0x%08h, 0x%08h expected",
                                             r, header[40:12], fields));
    check(packet_beats(r) >= 2 + per_record * NUM_PIXELS, $sformatf(
          "row %0d packet of %0d beats, %0d records of %0d beats expected", r, packet_beats(r),
          NUM_PIXELS, per_record));
    if (packet_beats(r) < 2 + per_record * NUM_PIXELS) continue;
    for (int p = 0; p < NUM_PIXELS; p++) begin
      logic [127:0] first;
      logic [127:0] third;
      int           ghosts;
      int           echoes;
      first  = record_beat(r, p, 0);
      echoes = int'(first[120:118]);
      ghosts = ghost_note_count(model.rows[r].number, p, 1'b1);
      if (per_record < 3) begin
        check(ghosts == 0, $sformatf("row %0d pixel %0d: %0d ghosts in a two-beat row", r, p,
                                     ghosts));
        continue;
      end
      third = record_beat(r, p, 2);
      check(third[127:121] == 7'(p), $sformatf("row %0d record %0d third beat names pixel %0d", r,
                                               p, third[127:121]));
      check(int'(third[67:64]) == ghosts, $sformatf(
            "row %0d pixel %0d ghost count %0d, %0d ghosts in the model's decisions", r, p,
            third[67:64], ghosts));
      check(third[71:68] == model.rows[r].rec2[p][71:68], $sformatf(
            "row %0d pixel %0d retroreflector bits 0x%0h, model 0x%0h", r, p, third[71:68],
            model.rows[r].rec2[p][71:68]));
      for (int n = 0; n < 4; n++)
        if (n >= echoes || n >= NUM_ECHOES || !c.ghost_en)
          check(!third[68+n], $sformatf("row %0d pixel %0d retroreflector bit of empty slot %0d",
                                        r, p, n));
      total += ghosts;
      if (!c.ghost_en) check(ghosts == 0 && third[71:64] == 0, $sformatf(
            "row %0d pixel %0d ghost fields in a row without rejection", r, p));
    end
  end
  check(longint'(stat_seen[GHOST_SLOT]) == total, $sformatf(
        "GHOSTS statistic %0d, %0d ghosts in the records", stat_seen[GHOST_SLOT], total));
endfunction

function automatic void ghost_check_all();
  coinc_check_admissions();
  foreach (model.rows[r]) ghost_check_row_notes(r);
  ghost_check_stream();
  ghost_check_expects();
endfunction

// notes only for ghost rows, and every note by the rule's own terms
function automatic void ghost_check_row_notes(int r);
  int n;
  n = 0;
  foreach (model.ghost_notes[i])
    if (model.ghost_notes[i].row == model.rows[r].number) begin
      ghost_note_t g;
      g = model.ghost_notes[i];
      n++;
      check(g.lambda == ghost_lambda(g.prob), $sformatf(
            "row %0d pixel %0d candidate %0d: lambda %0d of prob %0d, %0d by the table", r,
            g.pixel, g.cand, g.lambda, g.prob, ghost_lambda(g.prob)));
      check(!(g.ghost && (g.retro || g.cap)), $sformatf(
            "row %0d pixel %0d candidate %0d: ghost that is a retroreflector or at the cap", r,
            g.pixel, g.cand));
    end
  check(model.rows[r].cfg.ghost_en || n == 0, $sformatf(
        "row %0d without rejection has %0d ghost notes", r, n));
endfunction

// the ghost rows to check, with their scenes, then the framing checks
task automatic ghost_run(int rows, real min_real);
  run_rows(rows);
  ghost_finish(min_real);
endtask

function automatic void ghost_finish(real min_real);
  for (int r = 0; r < model.rows.size(); r++) ghost_expect_scene(r, min_real);
  ghost_check_all();
endfunction

// ===========================================================================
// Scenes of the review rows
// ===========================================================================
// GR-1 at 16 shots and 16 SPADs, T of 1 photon and q of 40: a strong
// retroreflector at the cap with 2% blooms (0.5 photon a SPAD against a limit
// of 1.73) and a real target beside it that is a retroreflector itself, and a
// weak one of 1.5 photons a SPAD with 5% blooms (0.075) and real targets of
// 0.5 beside it, above its limit of about 0.23
function automatic void ghost_gr1_block(int base);
  int shift;
  shift = 5 * (base / 32);
  u_sensor.scene.add_retro(base + 6, ghost_at(40 + shift), 400.0, 3, 0.02);
  u_sensor.scene.add_target(base + 4, ghost_at(40 + shift), 32.0);
  u_sensor.scene.add_target(base + 8, ghost_at(90 + shift), 8.0);
  u_sensor.scene.add_retro(base + 22, ghost_at(70 + shift), 24.0, 2, 0.05);
  u_sensor.scene.add_target(base + 25, ghost_at(70 + shift), 8.0);
  u_sensor.scene.add_target(base + 21, ghost_at(70 + shift), 8.0);
endfunction

task automatic ghost_gr1();
  test_name = "tg_ghost_gr1";
  ghost_cfg(128, 0, 16, 4);
  ghost_set(cfg, 1'b1, 3, 1, 40, 256);
  ghost_scene(0.0002);
  for (int base = 0; base < NUM_PIXELS; base += 32) ghost_gr1_block(base);
  ghost_apply_reset();
  ghost_run(1, 4.0);
endtask

// GR-1 as the review gives it, at 1,024 shots and four SPADs so that the weak
// source stays below 4,095: 100 photons with 2% blooms, 5 photons with 2%
// blooms and a 10% real target beside it, q of 16 and T of 0.875 photon
task automatic ghost_gr1_long();
  test_name = "tg_ghost_gr1_s1024";
  ghost_cfg(128, 0, 1024, 2);
  ghost_set(cfg, 1'b1, 3, 1, 16, 224);
  ghost_scene(0.0002);
  u_sensor.scene.add_retro(6, ghost_at(40), 100.0, 3, 0.02);
  u_sensor.scene.add_target(9, ghost_at(40), 1.2);
  u_sensor.scene.add_retro(22, ghost_at(70), 5.0, 2, 0.02);
  u_sensor.scene.add_target(25, ghost_at(70), 0.5);
  u_sensor.scene.add_target(21, ghost_at(70), 0.5);
  u_watchdog.limit = 2 * 1024 * longint'(cfg.shot_period) + 400_000;
  ghost_apply_reset();
  ghost_run(1, 0.5);
endtask

// GR-2: a source on pixel 15 and its blooms across the port boundary, and a
// weak source on pixel 16 with a real target on pixel 15; port 1 is down for
// three shot periods of the coarse pass and pixels 14 and 17 lose pixel-shots
task automatic ghost_gr2();
  test_name = "tg_ghost_gr2";
  ghost_cfg(128, 0, 16, 4);
  ghost_set(cfg, 1'b1, 2, 1, 40, 256);
  ghost_scene(0.0002);
  u_sensor.scene.add_retro(15, ghost_at(40), 400.0, 2, 0.02);
  u_sensor.scene.add_retro(16, ghost_at(80), 24.0, 2, 0.05);
  u_sensor.scene.add_target(15, ghost_at(80), 8.0);
  u_sensor.strip(14, 2, 2);
  u_sensor.strip(17, 1, 3);
  expect_clean             = 1'b0;
  u_monitor.check_contract = 1'b0;
  ghost_apply_reset();
  num_rows = 1;
  start_run(1);
  while (u_laser.shots.size() < 5) @(posedge clk);
  u_sensor.inject(1, INJ_DOWN, 3 * cfg.shot_period);
  wait_packets(1);
  check_rows();
  ghost_finish(4.0);
  check(model.rows.size() > 0 && model.rows[0].denom[0][16] < cfg.coarse_shots
        && model.rows[0].denom[0][15] == cfg.coarse_shots && model.rows[0].denom[0][14] < 12,
        "the port boundary pixels did not get different denominators");
  u_sensor.strip_more_from.delete();
  u_sensor.strip_more_every.delete();
endtask

// GR-3 and GR-4: a source in every group at its own place and bin, blooming
// only at the given distances, and real targets on every pixel
function automatic void ghost_group_scene(int distances[$], int targets, real target_signal,
                                          real bloom_fraction, int retro_bin);
  int spacing;
  spacing = (retro_bin - 4) / targets;
  for (int p = 0; p < NUM_PIXELS; p++)
    for (int k = 0; k < targets; k++)
      u_sensor.scene.add_target(p, ghost_at(4 + spacing * k + (p % 2)), target_signal);
  for (int g = 0; g < NUM_PIXELS / 8; g++)
    u_sensor.scene.add_retro_at(8 * g + g % 8, ghost_at(retro_bin + 3 * (g % 4)), 400.0,
                                distances, bloom_fraction);
endfunction

// GR-3: zoom latency, from the last coarse fire to the sequencer's zoom-done
// input, of a row without rejection and then a ghost row on the same scene.
// Readout is one word a cycle whatever the counts, so the two differ by the
// stage's cycles only. The budget is that of the specification: retire time,
// readout with its padding, 114 cycles of pipeline and 32 of the stage.
task automatic ghost_gr3();
  int         bin_count;
  int         width;
  int         period;
  int         distances[$];
  longint     taken     [2];
  mlh_row_cfg ghost_row;
  if (!$value$plusargs("ghost_bins=%d", bin_count)) bin_count = 512;
  if (!$value$plusargs("ghost_width=%d", width)) width = 0;
  if (!$value$plusargs("ghost_period=%d", period)) period = -1;
  test_name = $sformatf("tg_ghost_gr3_%sb%0d_w%0d%s", interleave_mode ? "il_" : "", bin_count,
                        width, (period > 0) ? $sformatf("_p%0d", period) : "");
  ghost_cfg(bin_count, width, 16, 4);
  cfg.dump_coarse = 1'b0;
  cfg.dump_fine   = 1'b0;
  if (period > 0) cfg.shot_period = period;
  ghost_row = cfg.copy();
  ghost_set(ghost_row, 1'b1, 8, 1, 64, 1024);
  ghost_set(cfg, 1'b0, 8, 1, 64, 1024);
  ghost_scene(0.0002);
  distances = '{1, 2, 8};
  ghost_group_scene(distances, 4, 1.0, 0.012, bin_count - 16);
  u_watchdog.limit = 2 * (2 * 16 * longint'(cfg.shot_period) + 40_000) + 60_000;
  ghost_apply_reset();
  num_rows = 2;
  start_run(2);
  while (u_laser.shots.size() < 1) @(posedge clk);
  program_set(ghost_row);
  commit();
  wait_packets(2);
  check_rows();
  ghost_finish(0.8);
  check(model.rows.size() == 2 && !model.rows[0].cfg.ghost_en && model.rows[1].cfg.ghost_en,
        "the rows did not run without rejection and then with it");
  for (int r = 0; r < 2 && r < model.rows.size(); r++) begin
    longint last_coarse;
    longint budget;
    last_coarse = model.rows[r].last_fire[0];
    budget = longint'(cfg.retire_time) + (NUM_PIXELS / 8) * (bin_count / 2)
           + (NUM_PIXELS / 8 - 1) * 3 + 114 + (r == 1 ? 32 : 0);
    taken[r] = -1;
    check(r < zoom_done_cycles.size() && last_coarse >= 0, $sformatf(
          "row %0d: no zoom decision or no coarse fire to measure from", r));
    if (r >= zoom_done_cycles.size() || last_coarse < 0) continue;
    taken[r] = zoom_done_cycles[r] - last_coarse;
    $display("%s row %0d: zoom decision %0d cycles after the last coarse fire, budget %0d",
             test_name, r, taken[r], budget);
    if (r == 1)
      measure($sformatf("%s_zoom_latency", test_name), real'(taken[r]) * CLK_PERIOD_NS / 1000.0,
              "us", 12.0, 1'b1);
    check(real'(taken[r]) * CLK_PERIOD_NS / 1000.0 <= 12.0, $sformatf(
          "row %0d: zoom latency %0.2f us", r, real'(taken[r]) * CLK_PERIOD_NS / 1000.0));
    check(taken[r] <= budget + 16, $sformatf(
          "row %0d: zoom decision %0d cycles after the last coarse fire, over the budget of %0d",
          r, taken[r], budget));
  end
  if (taken[0] >= 0 && taken[1] >= 0) begin
    $display("%s: the ghost row's decision came %0d cycles after that of the row without", test_name,
             taken[1] - taken[0]);
    check(taken[1] - taken[0] <= 32, $sformatf("the ghost stage added %0d cycles",
                                               taken[1] - taken[0]));
  end
endtask

// GR-4: 128 coarse bins at 1 MHz, eight candidates in every pixel, a source
// in every group and its blooms only at D = 8, in the groups on both sides
task automatic ghost_gr4();
  int distances[$];
  test_name = "tg_ghost_gr4";
  ghost_cfg(128, 0, 16, 4);
  ghost_set(cfg, 1'b1, 8, 1, 64, 1024);
  cfg.shot_period = 450;
  ghost_scene(0.0002);
  distances = '{8};
  ghost_group_scene(distances, 7, 0.8, 0.012, 100);
  for (int p = 0; p < NUM_PIXELS; p++)
    for (int k = 0; k < 3; k++) u_sensor.scene.add_target(p, ghost_at(114 + 5 * k), 0.3);
  ghost_apply_reset();
  ghost_run(1, 0.7);
  for (int p = 0; p < NUM_PIXELS && model.rows.size() > 0; p++)
    check(ghost_note_count(model.rows[0].number, p, 1'b0) == 8, $sformatf(
          "pixel %0d has %0d candidates, eight expected", p,
          ghost_note_count(model.rows[0].number, p, 1'b0)));
endtask

// GR-5: echoes in every slot, the first p mod (N + 1) targets of pixel p
// above T, and on pixels 8k + 1 a bloom of pixel 8k
task automatic ghost_gr5();
  test_name = "tg_ghost_gr5";
  ghost_cfg(128, 0, 64, 2);
  ghost_set(cfg, 1'b1, 2, 1, 64, 256);
  ghost_scene(0.0002);
  for (int p = 0; p < NUM_PIXELS; p++)
    for (int k = 0; k <= NUM_ECHOES; k++)
      u_sensor.scene.add_target(p, ghost_at(10 + 20 * k + 4 * (p % 3)),
                                (k < p % (NUM_ECHOES + 1)) ? 8.0 : 2.0);
  for (int p = 0; p < NUM_PIXELS; p += 8)
    if (p % (NUM_ECHOES + 1) > 0) u_sensor.scene.add_bloom(p + 1, p, ghost_at(10 + 4 * (p % 3)), 0.4);
  ghost_apply_reset();
  ghost_run(1, 1.5);
  begin
    bit slot_retro[4];
    bit slot_full;
    bit counted;
    foreach (slot_retro[n]) slot_retro[n] = 1'b0;
    slot_full = 1'b0;
    counted   = 1'b0;
    for (int p = 0; p < NUM_PIXELS && u_sink.packets > 0; p++) begin
      logic [127:0] third;
      third = record_beat(0, p, 2);
      if (record_beat(0, p, 0) [120:118] == NUM_ECHOES) slot_full = 1'b1;
      for (int n = 0; n < NUM_ECHOES; n++) if (third[68+n]) slot_retro[n] = 1'b1;
      if (third[67:64] != 0) counted = 1'b1;
    end
    check(slot_full, "no record with an echo in every slot");
    for (int n = 0; n < NUM_ECHOES; n++)
      check(slot_retro[n], $sformatf("no record with the retroreflector bit of slot %0d", n));
    check(counted, "no record with a ghost count");
  end
endtask

// ===========================================================================
// Settings at their edges
// ===========================================================================
// blooms at every distance 1 to 9 on both sides of pixel 10, rows at D = 1
// and D = 8
task automatic ghost_span();
  mlh_row_cfg second;
  test_name = "tg_ghost_span";
  ghost_cfg(128, 0, 16, 4);
  ghost_set(cfg, 1'b1, 1, 1, 64, 1024);
  second = cfg.copy();
  ghost_set(second, 1'b1, 8, 1, 64, 1024);
  ghost_scene(0.0002);
  for (int base = 0; base < NUM_PIXELS; base += 64) begin
    u_sensor.scene.add_target(base + 10, ghost_at(40), 400.0);
    for (int d = 1; d <= 9; d++) begin
      u_sensor.scene.add_bloom(base + 10 - d, base + 10, ghost_at(40), 8.0);
      u_sensor.scene.add_bloom(base + 10 + d, base + 10, ghost_at(40), 8.0);
    end
  end
  ghost_apply_reset();
  num_rows = 2;
  start_run(2);
  while (u_laser.shots.size() < 3) @(posedge clk);
  program_set(second);
  commit();
  wait_packets(2);
  check_rows();
  ghost_finish(4.0);
  check(model.rows.size() == 2 && model.rows[0].cfg.ghost_span == 1
        && model.rows[1].cfg.ghost_span == 8, "the rows did not run at D of 1 and 8");
endtask

// blooms at bin offsets 0 to 7 on one side of pixel 12 and 1 to 8 on the
// other, rows at B = 0 and B = 7
task automatic ghost_tol();
  mlh_row_cfg second;
  test_name = "tg_ghost_tol";
  ghost_cfg(128, 0, 16, 4);
  ghost_set(cfg, 1'b1, 8, 0, 64, 1024);
  second = cfg.copy();
  ghost_set(second, 1'b1, 8, 7, 64, 1024);
  ghost_scene(0.0002);
  u_sensor.scene.add_target(12, ghost_at(40), 400.0);
  for (int d = 1; d <= 8; d++) begin
    u_sensor.scene.add_bloom(12 + d, 12, ghost_at(40 + d - 1), 8.0);
    u_sensor.scene.add_bloom(12 - d, 12, ghost_at(40 - d), 8.0);
  end
  ghost_apply_reset();
  num_rows = 2;
  start_run(2);
  while (u_laser.shots.size() < 3) @(posedge clk);
  program_set(second);
  commit();
  wait_packets(2);
  check_rows();
  ghost_finish(4.0);
  check(model.rows.size() == 2 && model.rows[0].cfg.ghost_tol == 0
        && model.rows[1].cfg.ghost_tol == 7, "the rows did not run at B of 0 and 7");
endtask

// A source at the cap (lambda 2,838) on pixel 10 and a burst of 4 events a
// shot in its bin on pixel 11, which gives h = 64 of 256 exactly, prob
// 16,384 and lambda 73. The burst is a ghost from q = 7 (256 x 73 <= 7 x
// 2,838) and kept at q = 6. A 0.5-photon bloom on pixel 9 is a ghost only
// at q = 255, and at q = 0 nothing is.
task automatic ghost_ratio();
  int         ratios[4] = '{0, 6, 7, 255};
  mlh_row_cfg sets  [4];
  test_name = "tg_ghost_ratio";
  ghost_cfg(128, 0, 16, 4);
  for (int r = 0; r < 4; r++) begin
    sets[r] = cfg.copy();
    ghost_set(sets[r], 1'b1, 2, 1, ratios[r], 1024);
  end
  cfg = sets[0];
  ghost_scene(0.0002);
  u_sensor.scene.ambient[11]   = 0.0;
  u_sensor.scene.add_target(10, ghost_at(40), 400.0);
  u_sensor.scene.add_bloom(9, 10, ghost_at(40), 8.0);
  u_sensor.scene.burst_pixel  = 11;
  u_sensor.scene.burst_start  = 40 * cfg.coarse_step() + 4;
  u_sensor.scene.burst_events = 4;
  u_sensor.scene.burst_every  = 1;
  ghost_apply_reset();
  num_rows = 4;
  start_run(4);
  for (int r = 1; r < 4; r++) begin
    il_wait_fires(r - 1, 3);
    program_set(sets[r]);
    commit();
  end
  wait_packets(4);
  check_rows();
  for (int r = 0; r < 4 && r < model.rows.size(); r++) begin
    check(model.rows[r].cfg.ghost_ratio == ratios[r], $sformatf("row %0d ran q %0d, %0d intended",
                                                              r, model.rows[r].cfg.ghost_ratio,
                                                              ratios[r]));
    ghost_expect(r, 10, 40, EXPECT_RETRO);
    ghost_expect(r, 11, 40, (ratios[r] >= 7) ? EXPECT_GHOST : EXPECT_KEPT);
    ghost_expect(r, 9, 40, (ratios[r] == 255) ? EXPECT_GHOST : EXPECT_KEPT);
  end
  ghost_check_all();
  foreach (model.ghost_notes[i]) begin
    ghost_note_t g;
    g = model.ghost_notes[i];
    if (g.bin != 40) continue;
    if (g.pixel == 10)
      check(g.cap && g.prob == 65535 && g.lambda == 2838, $sformatf(
            "row %0d source: cap %0d, prob %0d, lambda %0d", g.row, g.cap, g.prob, g.lambda));
    if (g.pixel == 11)
      check(!g.cap && g.prob == 16384 && g.lambda == 73, $sformatf(
            "row %0d burst: cap %0d, prob %0d, lambda %0d", g.row, g.cap, g.prob, g.lambda));
  end
endtask

// ===========================================================================
// Places in the row
// ===========================================================================
// sources on pixels 0, 7, 8 and the last, and two adjacent sources in one bin
task automatic ghost_ends();
  test_name = "tg_ghost_ends";
  ghost_cfg(128, 0, 16, 4);
  ghost_set(cfg, 1'b1, 2, 1, 64, 1024);
  ghost_scene(0.0002);
  u_sensor.scene.add_retro(0, ghost_at(30), 400.0, 2, 0.02);
  u_sensor.scene.add_retro(NUM_PIXELS - 1, ghost_at(50), 400.0, 2, 0.02);
  u_sensor.scene.add_retro(7, ghost_at(70), 400.0, 2, 0.02);
  u_sensor.scene.add_retro(8, ghost_at(90), 400.0, 2, 0.02);
  u_sensor.scene.add_retro(20, ghost_at(110), 400.0, 2, 0.02);
  u_sensor.scene.add_retro(21, ghost_at(110), 400.0, 2, 0.02);
  ghost_apply_reset();
  ghost_run(1, 4.0);
endtask

// Pixel 4 sees only blooms of pixels 3 and 5 in two bins, and pixel 2 only
// one of pixel 3, so every candidate of both is a ghost and they get no
// window. A k of 40 keeps ambient counts below the threshold. Without
// ambient light the threshold would be 0 and a bin of no counts a candidate.
task automatic ghost_all();
  test_name = "tg_ghost_all";
  ghost_cfg(128, 0, 16, 4);
  ghost_set(cfg, 1'b1, 2, 1, 64, 1024);
  cfg.k_thresh = 40 << 8;
  ghost_scene(0.001);
  u_sensor.scene.add_retro(3, ghost_at(30), 400.0, 1, 0.02);
  u_sensor.scene.add_retro(5, ghost_at(70), 400.0, 1, 0.02);
  u_sensor.scene.add_target(12, ghost_at(50), 8.0);
  ghost_apply_reset();
  ghost_run(1, 4.0);
  if (model.rows.size() == 0 || u_sink.packets == 0) return;
  for (int i = 2; i <= 4; i += 2) begin
    int ghosts;
    int all;
    ghosts = ghost_note_count(model.rows[0].number, i, 1'b1);
    all    = ghost_note_count(model.rows[0].number, i, 1'b0);
    check(all == ghosts && all >= ((i == 4) ? 2 : 1), $sformatf(
          "pixel %0d: %0d of %0d candidates are ghosts", i, ghosts, all));
    if (all != ghosts) ghost_print_notes(model.rows[0].number, i);
    check(record_beat(0, i, 0) [120:118] == 0, $sformatf("pixel %0d reports an echo", i));
    check(record_beat(0, i, 2) [67:64] == 4'(all), $sformatf("pixel %0d ghost count %0d", i,
                                                             record_beat(0, i, 2) [67:64]));
  end
endtask

// 1,024 shots and 16 SPADs: the source saturates at 4,095, the 5% bloom on
// pixel 13 saturates too and is kept at the cap behind a wider real target,
// the one on pixel 11 is its pixel's first candidate at the cap and so a
// retroreflector, and the 0.5% blooms two pixels away are ghosts. A bin
// saturated at 4,095 of 16,384 gives prob 16,380 and lambda 73 only, the
// lower bound, so the 0.5% blooms (lambda about 32) need q of 255.
task automatic ghost_cap();
  int distances[$];
  test_name = "tg_ghost_cap_s1024";
  ghost_cfg(128, 0, 1024, 4);
  ghost_set(cfg, 1'b1, 2, 1, 255, 1024);
  ghost_scene(0.0001);
  distances = '{1};
  u_sensor.scene.add_retro_at(12, ghost_at(40), 400.0, distances, 0.05);
  u_sensor.scene.add_bloom(10, 12, ghost_at(40), 2.0);
  u_sensor.scene.add_bloom(14, 12, ghost_at(40), 2.0);
  u_sensor.scene.add_target(13, ghost_at(70), 100.0);
  u_sensor.scene.add_target(13, ghost_at(71), 100.0);
  u_watchdog.limit = 2 * 1024 * longint'(cfg.shot_period) + 400_000;
  ghost_apply_reset();
  run_rows(1);
  ghost_expect(0, 12, 40, EXPECT_RETRO);
  ghost_expect(0, 11, 40, EXPECT_RETRO);
  ghost_expect(0, 13, 40, EXPECT_KEPT);
  ghost_expect(0, 10, 40, EXPECT_GHOST);
  ghost_expect(0, 14, 40, EXPECT_GHOST);
  ghost_check_all();
  foreach (model.ghost_notes[i]) begin
    ghost_note_t g;
    g = model.ghost_notes[i];
    if (g.bin != 40) continue;
    if (g.pixel == 12) check(g.cap && g.source, "the saturated source is not a source at the cap");
    if (g.pixel == 13)
      check(g.cap && !g.retro && !g.ghost && g.cand > 0, $sformatf(
            "the bloom at the cap on pixel 13: cap %0d, retro %0d, ghost %0d, candidate %0d",
            g.cap, g.retro, g.ghost, g.cand));
  end
endtask

// A zero-denominator pixel and a pixel that loses half its pixel-shots beside
// a source. Pixel 11 has every pixel-shot discarded, so it has no candidate.
task automatic ghost_denom();
  test_name = "tg_ghost_denom";
  ghost_cfg(128, 0, 16, 4);
  ghost_set(cfg, 1'b1, 2, 1, 64, 1024);
  ghost_scene(0.0002);
  u_sensor.scene.add_retro(10, ghost_at(40), 400.0, 2, 0.02);
  u_sensor.scene.add_target(11, ghost_at(90), 8.0);
  u_sensor.strip(11, 0, 1);
  u_sensor.strip(9, 1, 2);
  expect_clean             = 1'b0;
  u_monitor.check_contract = 1'b0;
  ghost_apply_reset();
  run_rows(1);
  ghost_expect_scene(0, 4.0);
  ghost_drop_pixel(11);
  ghost_check_all();
  u_sensor.strip_more_from.delete();
  u_sensor.strip_more_every.delete();
  if (model.rows.size() == 0) return;
  check(model.rows[0].denom[0][11] == 0 && ghost_note_count(model.rows[0].number, 11, 1'b0) == 0,
        $sformatf("pixel 11: denominator %0d and %0d candidates, none expected",
                  model.rows[0].denom[0][11], ghost_note_count(model.rows[0].number, 11, 1'b0)));
  check(model.rows[0].denom[0][9] > 0 && model.rows[0].denom[0][9] < cfg.coarse_shots, $sformatf(
        "pixel 9: denominator %0d", model.rows[0].denom[0][9]));
endtask

// ===========================================================================
// Rows together
// ===========================================================================
// ghost rejection and the coincidence filter in one row, with the totals beat
task automatic ghost_coinc();
  test_name = "tg_ghost_coinc";
  ghost_cfg(128, 0, 16, 4);
  ghost_set(cfg, 1'b1, 3, 1, 40, 256);
  coinc_set(cfg, 1'b1, 1, 16, 1'b1);
  ghost_scene(0.0002);
  for (int base = 0; base < NUM_PIXELS; base += 32) begin
    ghost_gr1_block(base);
    u_sensor.scene.add_span(base + 10, base + 17, ghost_at(110), 0.0, 4.0);
  end
  ghost_apply_reset();
  coinc_hold(COINC_HOLD_MAX);
  run_rows(1);
  coinc_check_admissions();
  // lone targets have no partner, so only spans and blooms are expected
  for (int base = 0; base < NUM_PIXELS; base += 32) begin
    u_sensor.scene.targets[base + 8].delete(u_sensor.scene.targets[base + 8].size() - 1);
    u_sensor.scene.targets[base + 25].delete(u_sensor.scene.targets[base + 25].size() - 1);
  end
  ghost_finish(4.0);
  check(model.stats[STAT_COINC_REJECTS] > 0, "no event of the filtered row was rejected");
endtask

// four interleaved rows: D 2, q 64 and T 512, then D 8, B 3, q 200 and T
// 256, no rejection, then the first set again, each with a scene of its own:
// a source at the cap, a weak one of 3 photons a SPAD with 5% blooms and a
// real target in another bin
task automatic ghost_il();
  mlh_row_cfg sets[4];
  test_name = "tg_ghost_il";
  ghost_cfg(128, 0, 16, 4);
  cfg.dump_coarse = 1'b0;
  for (int r = 0; r < 4; r++) sets[r] = cfg.copy();
  ghost_set(sets[0], 1'b1, 2, 1, 64, 512);
  ghost_set(sets[1], 1'b1, 8, 3, 200, 256);
  ghost_set(sets[2], 1'b0, 2, 1, 64, 1024);
  ghost_set(sets[3], 1'b1, 2, 1, 64, 512);
  cfg = sets[0];
  ghost_scene(0.0002);
  for (int r = 0; r < 4; r++) begin
    mlh_tb_scene s;
    s = u_sensor.scene.copy();
    s.clear_targets();
    s.add_retro(4 + 3 * r, ghost_at(30 + 20 * r), 400.0, (r == 1) ? 8 : 2, 0.02);
    s.add_retro(24 - r, ghost_at(100 - 10 * r), 48.0, 2, 0.05);
    s.add_target(28, ghost_at(120), 8.0);
    u_sensor.row_scene[r] = s;
    ghost_scenes[r]       = s;
  end
  interleave_mode = 1'b1;
  ghost_apply_reset();
  u_watchdog.limit = u_watchdog.cycle + 600_000;
  num_rows = 4;
  start_run(4);
  for (int r = 1; r < 4; r++) begin
    il_wait_fires(r - 1, 3);
    program_set(sets[r]);
    commit();
  end
  wait_packets(4);
  u_sensor.row_scene.delete();
  check_rows();
  ghost_finish(4.0);
  ghost_scenes.delete();
  for (int r = 0; r < 4 && r < model.rows.size(); r++)
    check(model.rows[r].cfg.ghost_en == sets[r].ghost_en
          && model.rows[r].cfg.ghost_span == sets[r].ghost_span
          && model.rows[r].cfg.ghost_ratio == sets[r].ghost_ratio, $sformatf(
          "row %0d ran ghost %0d D %0d q %0d, %0d %0d %0d intended", r, model.rows[r].cfg.ghost_en,
          model.rows[r].cfg.ghost_span, model.rows[r].cfg.ghost_ratio, sets[r].ghost_en,
          sets[r].ghost_span, sets[r].ghost_ratio));
  check(model.passes.size() == 8 && model.passes[1].row == 1 && model.passes[5].row == 3,
        "the ghost rows did not pair");
endtask

// Three rows with a source at the cap and a weak one of 3 photons a SPAD:
// row 0 without rejection takes a ghost set by a commit in mid-row for row 1; in row 1 ROW_GHOST is written without a commit, which row 1 must
// not see; after row 1's last fire that word is committed at the row boundary
task automatic ghost_commit();
  mlh_row_cfg second;
  mlh_row_cfg third;
  test_name = "tg_ghost_commit";
  ghost_cfg(128, 0, 16, 4);
  ghost_set(cfg, 1'b0, 2, 1, 64, 1024);
  second = cfg.copy();
  ghost_set(second, 1'b1, 2, 1, 64, 512);
  third = cfg.copy();
  ghost_set(third, 1'b1, 8, 7, 255, 512);
  ghost_scene(0.0002);
  u_sensor.scene.add_retro(10, ghost_at(40), 400.0, 8, 0.02);
  u_sensor.scene.add_retro(24, ghost_at(80), 48.0, 2, 0.05);
  ghost_apply_reset();
  num_rows = 3;
  start_run(3);
  il_wait_fires(0, 4);
  program_set(second);
  commit();
  il_wait_fires(1, 5);
  u_apb.write(REG_ROW_GHOST, third.word(REG_ROW_GHOST));
  u_apb.read_check(REG_ROW_GHOST, third.word(REG_ROW_GHOST));
  shadow_image = third.copy();
  il_wait_fires(1, cfg.coarse_shots + cfg.fine_shots);
  commit();
  wait_packets(3);
  check_rows();
  ghost_finish(4.0);
  check(model.rows.size() == 3 && !model.rows[0].cfg.ghost_en && model.rows[1].cfg.ghost_span == 2
        && model.rows[2].cfg.ghost_span == 8 && model.rows[2].cfg.ghost_ratio == 255,
        "the rows did not run without rejection, at D 2 and at D 8");
endtask

// reset while the zoom decision of a ghost row is under way, a read in the
// first cycle after it, then a ghost row at D 4 and B 2
task automatic ghost_reset();
  test_name = "tg_ghost_reset";
  ghost_cfg(128, 0, 16, 4);
  ghost_set(cfg, 1'b1, 3, 1, 40, 256);
  ghost_scene(0.0002);
  for (int base = 0; base < NUM_PIXELS; base += 32) ghost_gr1_block(base);
  ghost_apply_reset();
  start_run(1);
  il_wait_fires(0, cfg.coarse_shots);
  repeat (cfg.retire_time + (NUM_PIXELS / 8) * 32) @(posedge clk);
  check(zoom_done_cycles.size() == 0 && u_sink.packets == 0,
        "the zoom decision was over before the reset");
  first_access_after_reset();
  u_apb.read_check(REG_ROW_GHOST, 32'h4004_0210);
  il_clear_stream();
  u_laser.shots.delete();
  u_sensor.sent.delete();
  fire_cycles.delete();
  ghost_set(cfg, 1'b1, 4, 2, 40, 256);
  ghost_run(1, 4.0);
endtask

// Rule 14: ghost_span 0, 9 and 15 refused with rejection on, the edge 1
// taken; then in mid-row a refused set and a taken one without rejection and
// with ghost_span 0, which row 1 runs
task automatic ghost_rule14();
  int         spans[3] = '{0, 9, 15};
  mlh_row_cfg bad;
  mlh_row_cfg off;
  logic [31:0] rules;
  test_name = "tg_ghost_rule14";
  ghost_cfg(128, 0, 16, 4);
  ghost_set(cfg, 1'b1, 1, 7, 0, 4095);
  ghost_scene(0.0002);
  u_sensor.scene.add_retro(10, ghost_at(40), 400.0, 2, 0.02);
  ghost_apply_reset();
  bad = cfg.copy();
  foreach (spans[i]) begin
    bad.ghost_span = spans[i];
    program_set(bad);
    commit(1'b1);
    u_apb.read(REG_COMMIT_RULES, rules);
    check(rules == 32'h0000_4000, $sformatf("ghost_span %0d: COMMIT_RULES 0x%08h", spans[i], rules));
  end
  num_rows = 2;
  start_run(2);
  while (u_laser.shots.size() < 3) @(posedge clk);
  bad.ghost_span = 9;
  program_set(bad);
  commit(1'b1);
  off = cfg.copy();
  ghost_set(off, 1'b0, 0, 0, 0, 0);
  program_set(off);
  commit();
  wait_packets(2);
  check_rows();
  ghost_finish(4.0);
  check(model.rows.size() == 2 && model.rows[0].cfg.ghost_en && model.rows[0].cfg.ghost_span == 1
        && !model.rows[1].cfg.ghost_en, "the rows did not run at D 1 and without rejection");
endtask

// ===========================================================================
// Cover points from the model's decisions
// ===========================================================================
// A ghost is sampled at the smallest distance of a source that rejects it,
// and at the tolerance edge when a source at exactly B bins does.
function automatic void ghost_sample_cover();
`ifndef MLH_GLS
  foreach (model.rows[r]) begin
    mlh_row_cfg c;
    int         row;
    c   = model.rows[r].cfg;
    row = model.rows[r].number;
    if (!c.ghost_en) continue;
    u_cover.sample_ghost(GHOST_COVER_ROW, model.interleaved);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      int all;
      int ghosts;
      all    = 0;
      ghosts = 0;
      foreach (model.ghost_notes[i]) begin
        ghost_note_t g;
        int          nearest;
        bit          at_edge;
        bit          other_group;
        bit          near_source;
        g = model.ghost_notes[i];
        if (g.row != row || g.pixel != p) continue;
        all++;
        ghosts += g.ghost;
        if (g.source && g.cap) u_cover.sample_ghost(GHOST_COVER_CAPPED_SOURCE, 0);
        nearest     = 99;
        at_edge     = 1'b0;
        other_group = 1'b0;
        near_source = 1'b0;
        foreach (model.ghost_notes[k]) begin
          ghost_note_t s;
          int          d;
          int          apart;
          s = model.ghost_notes[k];
          if (s.row != row || !s.source) continue;
          d     = (s.pixel > p) ? s.pixel - p : p - s.pixel;
          apart = (s.bin > g.bin) ? s.bin - g.bin : g.bin - s.bin;
          if (d < 1 || d > c.ghost_span || apart > c.ghost_tol) continue;
          near_source = 1'b1;
          if (256 * g.lambda > c.ghost_ratio * s.lambda) continue;
          if (d < nearest) nearest = d;
          if (apart == c.ghost_tol) at_edge = 1'b1;
          if (s.pixel / 8 != p / 8) other_group = 1'b1;
        end
        if (g.ghost && nearest <= 8) u_cover.sample_ghost(GHOST_COVER_DISTANCE, nearest);
        if (g.ghost && at_edge) u_cover.sample_ghost(GHOST_COVER_TOL_EDGE, c.ghost_tol);
        if (g.ghost && other_group) u_cover.sample_ghost(GHOST_COVER_OTHER_GROUP, 0);
        if (g.cap && !g.retro && near_source)
          u_cover.sample_ghost(GHOST_COVER_CAPPED_KEPT, 0);
      end
      if (all > 0 && ghosts == all) u_cover.sample_ghost(GHOST_COVER_ALL_GHOSTS, 0);
    end
  end
`endif
endfunction

// ===========================================================================
// Test by name
// ===========================================================================
task automatic ghost_test();
  string name;
  if (!$value$plusargs("ghost=%s", name)) $fatal(1, "test ghost needs +ghost=NAME");
  case (name)
    "gr1":      ghost_gr1();
    "gr1_long": ghost_gr1_long();
    "gr2":      ghost_gr2();
    "gr3":      ghost_gr3();
    "gr4":      ghost_gr4();
    "gr5":      ghost_gr5();
    "span":     ghost_span();
    "tol":      ghost_tol();
    "ratio":    ghost_ratio();
    "ends":     ghost_ends();
    "all":      ghost_all();
    "cap":      ghost_cap();
    "denom":    ghost_denom();
    "coinc":    ghost_coinc();
    "il":       ghost_il();
    "commit":   ghost_commit();
    "reset":    ghost_reset();
    "rule14":   ghost_rule14();
    default:    $fatal(1, "unknown ghost test '%s'", name);
  endcase
endtask
