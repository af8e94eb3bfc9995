// =============================================================================
// tb_top_admit_tests.svh : admission tests at every queue threshold
// =============================================================================

`ifndef MLH_GLS
// ===========================================================================
// Admission monitor
// ===========================================================================
localparam int ADMIT_LEVEL_W = 7;

logic             [NUM_PORTS-1:0]                         admit_valid;
mlh_pkg::cevent_t [NUM_PORTS-1:0]                         admit_events;
logic             [NUM_PORTS-1:0][1:0][              5:0] admit_threshold;
logic             [NUM_PORTS-1:0][7:0][ADMIT_LEVEL_W-1:0] admit_level;

for (genvar port = 0; port < NUM_PORTS; port++) begin : g_admit_tap
  assign admit_valid[port]     = dut.u_router.g_admit[port].u_admit.i_valid;
  assign admit_events[port]    = dut.u_router.g_admit[port].u_admit.i_event;
  assign admit_threshold[port] = dut.u_router.g_admit[port].u_admit.i_threshold;
  assign admit_level[port]     = dut.u_router.g_admit[port].u_admit.i_queue_level;
end

mlh_tb_admit_monitor #(
    .NUM_PORTS(NUM_PORTS),
    .LEVEL_W  (ADMIT_LEVEL_W)
) u_admit_monitor (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_cycle       (u_pins.cycle),
    .i_valid       (admit_valid),
    .i_event       (admit_events),
    .i_threshold   (admit_threshold),
    .i_level       (admit_level),
    .i_inflight_dec(dut.u_router.o_inflight_dec),
    .i_bq_valid    (dut.u_router.o_bq_valid),
    .i_bq_ready    (dut.u_router.i_bq_ready)
);

// ===========================================================================
// Cover points
// ===========================================================================
covergroup admit_cg with function sample (int threshold, int level, bit refused);
  cp_started: coverpoint threshold {bins started = {-1};}
  cp_threshold: coverpoint threshold iff (threshold >= 0) {
    bins zero = {0}; bins low = {[1 : 15]}; bins mid = {[16 : 47]}; bins high = {[48 : 63]};
  }
  cp_level: coverpoint level iff (threshold >= 0) {
    bins empty = {0}; bins low = {[1 : 15]}; bins mid = {[16 : 47]}; bins high = {[48 : 96]};
  }
  cp_refused_mid: coverpoint refused iff (threshold >= 1 && threshold <= 47);
endgroup

admit_cg admit_cover = new();

// sampled once into its started bin only, see mlh_tb_cover
initial admit_cover.sample(-1, 0, 1'b0);

// ===========================================================================
// Discard counts of both halves at each fine pass start
// ===========================================================================
// The counts are taken two cycles before the first fine fire of a row, which
// lies before the clear of half 1 at that row's fine pass start.
bit          admit_probe_halves = 1'b0;
int          admit_half_seen   [$] [2] [NUM_PIXELS];
longint      admit_half_cycle  [$];
int          admit_history     [3] [2] [NUM_PIXELS];

always @(posedge clk) begin
  if (admit_probe_halves && rst_n) begin
    admit_history[2] = admit_history[1];
    admit_history[1] = admit_history[0];
    for (int half = 0; half < 2; half++)
    for (int p = 0; p < NUM_PIXELS; p++)
    admit_history[0][half][p] = int'(dut.u_router.o_discards[half][p]);
    if (fire) begin
      admit_half_seen.push_back(admit_history[2]);
      admit_half_cycle.push_back(u_pins.cycle);
    end
  end
end

// ===========================================================================
// Scene and settings
// ===========================================================================
// Strong returns on the pixels of one bank, two on every port, the second
// of each port later than the first so that it opens while the queue holds
// the first ones. Ports are offset by a few cycles from each other.
function automatic void admit_bank_returns(int bank, int start, int gap, int skew, real signal,
                                           real second_signal = -1.0);
  for (int p = bank; p < NUM_PIXELS; p += 8) begin
    int port;
    int second;
    port   = p / TB_PIX_PER_PORT;
    second = (p % TB_PIX_PER_PORT) >= 8;
    u_sensor.scene.add_target(p, real'(start + port * skew + second * gap),
                              (second && second_signal >= 0.0) ? second_signal : signal);
  end
  u_sensor.scene.spads       = 16;
  u_sensor.scene.dead_steps  = 24;
  u_sensor.scene.pulse_sigma = 12.0;
endfunction

function automatic void admit_quick(int threshold);
  quick_cfg(128, 0, 16);
  cfg.queue_threshold      = threshold;
  cfg.shot_period          = cfg.retire_time;
  expect_clean             = 1'b0;
  u_monitor.check_contract = 1'b0;
endfunction

// ===========================================================================
// Scoring
// ===========================================================================
int admit_refused_mid;
int admit_admitted_mid;
int admit_refused_high;

// decisions against the rule and their cover, after check_rows
function automatic void admit_score(bit need_mix);
  int shown;
  int refused;
  int decided;
  int max_level;
  shown              = 0;
  refused            = 0;
  decided            = 0;
  max_level          = 0;
  admit_refused_mid  = 0;
  admit_admitted_mid = 0;
  admit_refused_high = 0;
  foreach (model.admit_faults[i]) begin
    board.mismatches++;
    if (shown++ < 20) $error("admission: %s", model.admit_faults[i]);
  end
  foreach (model.admit_decided[i]) begin
    admit_rec_t a;
    int         threshold;
    a         = u_admit_monitor.log.recs[model.admit_decided[i]];
    threshold = a.threshold;
    decided++;
    refused += a.dropped;
    if (threshold >= 1 && threshold <= 47) begin
      admit_refused_mid += a.dropped;
      admit_admitted_mid += !a.dropped;
    end
    if (threshold >= 48) admit_refused_high += a.dropped;
    admit_cover.sample(threshold, a.level, a.dropped);
  end
  foreach (u_admit_monitor.log.max_level[b])
  if (u_admit_monitor.log.max_level[b] > max_level) max_level = u_admit_monitor.log.max_level[b];
  $display("%s: %0d pixel-shots decided, %0d refused, %0d refused and %0d admitted at thresholds 1 to 47, highest queue level %0d",
           test_name, decided, refused, admit_refused_mid, admit_admitted_mid, max_level);
  check(model.admit_faults.size() == 0, $sformatf("%0d admission faults", model.admit_faults.size()));
  check(decided > 0, "no admission decision seen");
  if (need_mix)
    check(admit_refused_mid > 0 && admit_admitted_mid > 0,
          "no mix of refused and admitted pixel-shots at a threshold between 1 and 47");
endfunction

// discard counts of R(r) and C(r+1) at the fine pass start of row r+1
function automatic void admit_check_halves();
  int compared;
  compared = 0;
  for (int r = 1; r < model.rows.size(); r++) begin
    int k;
    k = -1;
    foreach (admit_half_cycle[i]) if (admit_half_cycle[i] == model.rows[r].first_fire[1]) k = i;
    if (k < 0) begin
      check(0, $sformatf("no discard counts taken at the fine pass of row %0d", r));
      continue;
    end
    for (int p = 0; p < NUM_PIXELS; p++) begin
      board.field(r - 1, p, "fine discards after the next coarse pass",
                  model.rows[r-1].discards[1][p], admit_half_seen[k][1][p]);
      board.field(r, p, "coarse discards at the fine pass start", model.rows[r].discards[0][p],
                  admit_half_seen[k][0][p]);
      board.field(r - 1, p, "fine denominator", model.rows[r-1].denom[1][p],
                  (model.rows[r-1].valid[1] - admit_half_seen[k][1][p]) & 2047);
      board.field(r, p, "coarse denominator", model.rows[r].denom[0][p],
                  (model.rows[r].valid[0] - admit_half_seen[k][0][p]) & 2047);
      compared++;
    end
  end
  check(compared > 0, "no discard counts compared");
  check(board.mismatches == 0, $sformatf("%0d mismatches in the discard counts", board.mismatches));
endfunction

// refusals of row r+1's coarse pass after the last fine retire of row r
function automatic int admit_refusals_in_readout(int r);
  int n;
  n = 0;
  foreach (model.admit_decided[i]) begin
    admit_rec_t a;
    a = u_admit_monitor.log.recs[model.admit_decided[i]];
    if (a.dropped && a.cycle > model.rows[r].last_fire[1] + model.rows[r].cfg.retire_time
        && a.cycle < model.rows[r+1].first_fire[1])
      n++;
  end
  return n;
endfunction

// ===========================================================================
// Tests
// ===========================================================================
task automatic admit_start();
  model.admissions       = u_admit_monitor.log;
  u_admit_monitor.enable = 1'b1;
  u_sink.stall_percent   = 25;
endtask

// two rows, returns on the pixels of bank 3, stream stalled
task automatic admit_burst();
  test_name = `ifdef MLH_SMALL "top_admit_burst_small" `else "top_admit_burst_large" `endif;
  admit_quick(`ifdef MLH_SMALL 2 `else 20 `endif);
  default_scene(0.0004, 1.0);
  admit_bank_returns(3, cfg.coarse_range() / 4, 400, 20, 6.0);
  admit_start();
  apply_reset(8);
  run_rows(2);
  admit_score(1'b1);
endtask

// threshold of row 0, then a commit in mid-row gives rows 1 and 2 another
task automatic admit_shadow();
  mlh_row_cfg next;
  int thresholds[3];
  test_name = `ifdef MLH_SMALL "top_admit_shadow_small" `else "top_admit_shadow_large" `endif;
  admit_quick(`ifdef MLH_SMALL 1 `else 40 `endif);
  next = cfg.copy();
  next.queue_threshold = `ifdef MLH_SMALL 4 `else 8 `endif;
  default_scene(0.0004, 1.0);
  admit_bank_returns(5, cfg.coarse_range() / 3, 300, 30, 5.0);
  admit_start();
  apply_reset(8);
  num_rows = 3;
  start_run(3);
  while (u_laser.shots.size() < 8) @(posedge clk);
  program_set(next);
  commit();
  wait_packets(3);
  check_rows();
  admit_score(1'b1);
  foreach (thresholds[r]) thresholds[r] = (r < model.rows.size()) ? model.rows[r].cfg.queue_threshold : -1;
  check(thresholds[0] == cfg.queue_threshold && thresholds[1] == next.queue_threshold
        && thresholds[2] == next.queue_threshold, $sformatf(
        "row thresholds %0d %0d %0d, the commit was meant for row 1", thresholds[0],
        thresholds[1], thresholds[2]));
endtask

// refusals in C(r+1) while R(r) is read out, three rows
task automatic admit_dr02();
  test_name = `ifdef MLH_SMALL "top_admit_dr02_small" `else "top_admit_dr02_large" `endif;
  admit_quick(`ifdef MLH_SMALL 2 `else 12 `endif);
  default_scene(0.0015, 2.0);
  admit_bank_returns(0, cfg.coarse_range() / 5, 350, 10, 6.0);
  admit_start();
  admit_probe_halves = 1'b1;
  apply_reset(8);
  run_rows(3);
  admit_score(1'b1);
  admit_check_halves();
  for (int r = 0; r + 1 < model.rows.size(); r++)
    check(admit_refusals_in_readout(r) > 0, $sformatf(
          "no refusal in the coarse pass of row %0d during the readout of row %0d", r + 1, r));
endtask

// A threshold of 48 reached by the first returns of every port at once.
// The later returns are weak, so that those admitted below the threshold
// still leave the queue short of full.
task automatic admit_high();
  test_name = "top_admit_high_large";
  admit_quick(48);
  default_scene(0.0004, 1.0);
  admit_bank_returns(6, cfg.coarse_range() / 4, 500, 2, 11.0, 2.0);
  admit_start();
  apply_reset(8);
  run_rows(1);
  admit_score(1'b0);
  check(admit_refused_high > 0, "no pixel-shot refused at threshold 48");
endtask

// random legal row sets with thresholds over the whole range, bank bursts
task automatic admit_random();
  mlh_row_cfg next;
  int         watch;
  int         bank;
  if (!$value$plusargs("rand_seed=%d", draw_seed)) $fatal(1, "test admit_random needs +rand_seed=N");
  test_name = $sformatf("top_admit_rand_%0d", draw_seed);
  rand_rng  = new(64'h7a3d_ad31_0000_0000 + draw_seed);
  u_sensor.reseed(64'h5eed_ad31_0000_0000 + draw_seed);
  expect_clean = 1'b0;
  u_monitor.check_contract = 1'b0;
  cfg  = draw_cfg();
  next = draw_cfg();
  cfg.queue_threshold  = admit_draw_threshold(0);
  next.queue_threshold = admit_draw_threshold(1);
  cfg.dump_coarse      = 1'b1;
  next.dump_fine       = 1'b1;
  random_scene(cfg, next);
  bank = pick(0, 7);
  admit_bank_returns(bank, pick(0, u_sensor.scene.gate_steps / 2), pick(100, 800), pick(0, 40),
                     (cfg.queue_threshold >= 40 || next.queue_threshold >= 40) ? 3.0 : 6.0);
  u_sensor.scene.burst_pixel = (pick(0, 1) == 0) ? bank + 8 * pick(0, NUM_PIXELS / 8 - 1) : -1;
  u_axi.aw_ready_percent = pick(50, 100);
  u_axi.w_ready_percent  = pick(50, 100);
  admit_start();
  u_sink.stall_percent = pick(10, 50);
  apply_reset(8);
  watch = 2 * ((cfg.coarse_shots + cfg.fine_shots) * cfg.shot_period
               + (next.coarse_shots + next.fine_shots) * next.shot_period) + 120_000;
  u_watchdog.limit = u_watchdog.cycle + watch;
  num_rows = 2;
  start_run(2);
  begin
    int shots_now;
    shots_now = u_laser.shots.size();
    while (u_laser.shots.size() < shots_now + pick(2, cfg.coarse_shots - 4)) @(posedge clk);
    program_set(next);
    commit();
  end
  wait_packets(2);
  check_rows();
  admit_score(1'b0);
endtask

// Each seed and row takes its threshold from one band in turn, so that the
// seeds of a build between them cover 0, low, middle, high and any value.
// The small build's low band is 1 to 4, because its bank queues rarely hold
// more than a few events.
function automatic int admit_draw_threshold(int row);
  case ((2 * draw_seed + row) % 5)
    0:       return 0;
    1:       return pick(1, `ifdef MLH_SMALL 4 `else 15 `endif);
    2:       return pick(`ifdef MLH_SMALL 5 `else 16 `endif, 47);
    3:       return pick(48, 63);
    default: return pick(0, 63);
  endcase
endfunction

task automatic admit_test();
  string name;
  if (!$value$plusargs("admit=%s", name)) $fatal(1, "test admit needs +admit=NAME");
  case (name)
    "burst":  admit_burst();
    "shadow": admit_shadow();
    "dr02":   admit_dr02();
    "random": admit_random();
    "high":   admit_high();
    default:  $fatal(1, "unknown admission test '%s'", name);
  endcase
endtask
`else
task automatic admit_test();
  $fatal(1, "the admission tests read the router, which a netlist does not keep");
endtask
`endif
