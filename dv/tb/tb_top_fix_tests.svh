// =============================================================================
// tb_top_fix_tests.svh : stream stalls, commits across runs, short resets
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================
// longest time without a stream beat before a wait is taken as a hang; a row
// of these tests leaves its packet well within it
localparam longint FX_IDLE_LIMIT = 30_000;

bit fx_stall_done = 1'b0;

// Until count packets have ended. A wait with no beat for FX_IDLE_LIMIT
// cycles, or past the cycle limit, ends early and is reported.
task automatic fx_wait_packets(int count, longint limit = 0);
  logic   [31:0] status;
  longint        last;
  int            beats;
  last  = u_pins.cycle;
  beats = u_sink.beats.size();
  while (u_sink.packets < count) begin
    @(posedge clk);
    if (u_sink.beats.size() != beats) begin
      beats = u_sink.beats.size();
      last  = u_pins.cycle;
    end
    if (u_pins.cycle - last > FX_IDLE_LIMIT || (limit > 0 && u_pins.cycle > limit)) begin
      int first;
      first = (u_sink.packet_start.size() > u_sink.packets) ? u_sink.packet_start[$] : beats;
      u_apb.read(REG_STATUS, status);
      check(0, $sformatf(
            "%0d of %0d packets by cycle %0d, packet %0d holds %0d beats, last beat in cycle %0d, STATUS 0x%08h",
            u_sink.packets,
            count,
            u_pins.cycle,
            u_sink.packets,
            beats - first,
            last,
            status
            ));
      break;
    end
  end
  repeat (20) @(posedge clk);
endtask

task automatic fx_wait_idle();
  logic [31:0] status;
  int          reads;
  reads = 0;
  do begin
    u_apb.read(REG_STATUS, status);
    reads++;
  end while (status[STATUS_RUN_BUSY] && reads < 2000);
  check(!status[STATUS_RUN_BUSY], $sformatf("run still busy, STATUS 0x%08h", status));
endtask

// mismatches of each packet, -1 for those of no row
function automatic void fx_row_misses();
  string line;
  line = "";
  foreach (board.row_misses[r]) line = {line, $sformatf(" row %0d: %0d", r, board.row_misses[r])};
  $display("%s: mismatches by row%s", test_name, (line == "") ? " none" : line);
endfunction

// twice the cycles of a row of a set, as the longest wait for its packet
function automatic longint fx_row_cycles(mlh_row_cfg set);
  return 2 * longint'(set.coarse_shots + set.fine_shots) * set.shot_period + 20_000;
endfunction

// stream records of the packets so far
task automatic fx_clear_stream();
  u_sink.beats.delete();
  u_sink.lasts.delete();
  u_sink.beat_cycle.delete();
  u_sink.packet_start.delete();
  u_sink.packets = 0;
endtask

// Reset held for exactly the given rising edges, with an ID read whose
// setup phase lies in the last reset cycle, so that its access phase takes
// the first cycle after reset.
task automatic fx_short_reset(int edges);
  logic [31:0] id;
  shadow_image = null;
  fork
    u_apb.read(REG_ID, id);
    begin
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (edges) @(posedge clk);
      rst_n <= 1'b1;
    end
  join
  check(id == ID_VALUE, $sformatf(
        "ID read in the first cycle after a reset of %0d edges 0x%08h", edges, id));
  u_laser.shots.delete();
  u_sensor.sent.delete();
  u_monitor.received.delete();
  fire_cycles.delete();
  fire_dithers.delete();
  fx_clear_stream();
endtask

// ===========================================================================
// Output stalls of random length
// ===========================================================================
// Ready runs of 1 to 400 cycles and stalls of 1 to 300, drawn from the test
// seed, on four rows of short shot periods with up to four targets a pixel.
task automatic fx_stall();
  int        windows;
  int        range;
  int        stall_seed;
  mlh_tb_rng stall_rng;
  int        minimum;
  windows = NUM_ECHOES - 1;
  if (windows < 1) windows = 1;
  void'($value$plusargs("fix_windows=%d", windows));
  test_name = interleave_mode ? "top_stall_hang_il" : "top_stall_hang";
  test_name = $sformatf("%s_w%0d", test_name, windows);
  quick_cfg(128, 0, 16);
  cfg.fine_bins         = 16;
  cfg.fine_width        = 1;
  cfg.num_windows       = windows;
  cfg.dither_mask       = 255;
  cfg.ref_timeout       = 40;
  cfg.ref_limit         = 100;
  cfg.coarse_dead_span  = 8;
  cfg.fine_dead_span    = 16;
  cfg.coarse_spads_log2 = 4;
  cfg.fine_spads_log2   = 4;
  cfg.retire_time       = 550;
  cfg.shot_period       = 120;
  cfg.dump_coarse       = 1'b0;
  cfg.dump_fine         = 1'b0;
  minimum               = cfg.retire_minimum(LINK_LATENCY);
  check(cfg.retire_time >= minimum, $sformatf("retire time below the sequencer minimum %0d", minimum
        ));

  // One to four targets a pixel on two ambient photons a gate, photons from
  // the seed. About 2.8 events a pixel-shot keep a port's 16 pixels within
  // the retire time at a shot every 120 cycles.
  default_scene(0.0, 0.0);
  u_sensor.reseed(longint'($urandom));
  stall_seed = $urandom;
  range      = cfg.coarse_range();
  for (int p = 0; p < NUM_PIXELS; p++) begin
    int targets;
    int slot;
    targets = 1 + (p * 5 + p / 4) % 4;
    slot    = range / targets;
    u_sensor.scene.targets[p].delete();
    for (int k = 0; k < targets; k++)
    u_sensor.scene.add_target(p, real'(slot * k + slot / 2 + (p * 977) % (slot / 4) - slot / 8),
                              0.3);
    u_sensor.scene.ambient[p] = 2.0 / real'(u_sensor.scene.gate_steps);
  end

  apply_reset(8);
  u_watchdog.limit = u_watchdog.cycle + 400_000;
  stall_rng        = new(longint'(stall_seed) + 1);
  fx_stall_done    = 1'b0;
  fork
    while (!fx_stall_done) begin
      int length;
      repeat (stall_rng.range(1, 400)) @(posedge clk);
      length           = stall_rng.range(1, 300);
      u_sink.long_left = length;
      repeat (length) @(posedge clk);
    end
  join_none
  num_rows = 4;
  start_run(4);
  fx_wait_packets(4);
  fx_stall_done    = 1'b1;
  u_sink.long_left = 0;
  $display("%s: stall seed 0x%08h, %0d windows, %0d%% of cycles stalled", test_name, stall_seed,
           windows, int'(100.0 * u_sink.stall_share()));
  check_rows();
  fx_row_misses();
endtask

// ===========================================================================
// Commits across runs
// ===========================================================================
// Set A runs two rows, set B is committed for a run of one row, and a third
// run of one row starts with no commit, so it must keep B.
task automatic fx_next_run();
  mlh_row_cfg set_b;
  logic [31:0] data;
  test_name = interleave_mode ? "top_commit_next_run_il" : "top_commit_next_run";
  quick_cfg(128, 0, 16);
  default_scene(0.0004, 3.0);
  set_b             = cfg.copy();
  set_b.coarse_bins = 144;
  set_b.dither_mask = 8'h3C;
  set_b.retire_time = set_b.retire_minimum(LINK_LATENCY) + 48;
  apply_reset(8);
  u_watchdog.limit = u_watchdog.cycle + 300_000;

  num_rows = 2;
  start_run(2);
  fx_wait_packets(2);
  fx_wait_idle();

  cfg = set_b;
  start_run(1);
  fx_wait_packets(3);
  u_apb.read(REG_IRQ_STATUS, data);
  check(data[IRQ_COMMIT_DONE], "COMMIT_DONE not set by the run of set B");
  u_apb.read(REG_COMMIT_ROW, data);
  check(data[15:0] == 0, $sformatf("COMMIT_ROW %0d after the run of set B, 0 expected", data[15:0]
        ));
  fx_wait_idle();

  // no commit, the row must keep set B
  u_apb.write(REG_CTRL, 32'(1 << CTRL_RUN_START) | 32'(interleave_mode << CTRL_INTERLEAVE));
  fx_wait_packets(4, u_pins.cycle + fx_row_cycles(cfg));
  num_rows = 4;
  check_rows();
  fx_row_misses();
  fx_check_row_set(3, set_b);
endtask

// A first run of one row takes a commit from reset, and a second run of one
// row with no commit must keep it.
task automatic fx_second_run();
  test_name = "top_commit_second_run";
  quick_cfg(128, 0, 16);
  cfg.coarse_bins = 144;
  cfg.dither_mask = 8'h3C;
  cfg.retire_time = cfg.retire_minimum(LINK_LATENCY) + 48;
  cfg.shot_period = 450;
  default_scene(0.0004, 3.0);
  apply_reset(8);
  u_watchdog.limit = u_watchdog.cycle + 300_000;

  num_rows = 1;
  start_run(1);
  fx_wait_packets(1);
  fx_wait_idle();

  // A row on the reset set would fire 128 shots of 1,800 cycles, so the wait
  // ends at twice the time of the committed set.
  u_apb.write(REG_CTRL, 32'(1 << CTRL_RUN_START) | 32'(interleave_mode << CTRL_INTERLEAVE));
  fx_wait_packets(2, u_pins.cycle + fx_row_cycles(cfg));
  num_rows = 2;
  check_rows();
  fx_row_misses();
  fx_check_row_set(1, cfg);
endtask

// header fields and dither of a packet against the set its row must run
function automatic void fx_check_row_set(int packet, mlh_row_cfg set);
  logic [127:0] header;
  int           masked;
  if (packet >= u_sink.packets) begin
    check(0, $sformatf("no packet %0d to check its set", packet));
    return;
  end
  header = u_sink.beats[u_sink.packet_start[packet]];
  check(header[84:75] == 10'(set.coarse_bins) && header[74:73] == 2'(set.coarse_width), $sformatf(
        "packet %0d header shows %0d coarse bins of code %0d, %0d of code %0d committed",
        packet,
        header[84:75],
        header[74:73],
        set.coarse_bins,
        set.coarse_width
        ));
  masked = 0;
  foreach (model.shots[i])
  if (model.shots[i].row == packet && (model.shots[i].dither & ~set.dither_mask) != 0) masked++;
  check(masked == 0, $sformatf(
        "%0d fires of packet %0d's row outside dither mask 0x%02h", masked, packet, set.dither_mask
        ));
  check(
      packet < model.rows.size() && model.rows[packet].cfg.coarse_bins == set.coarse_bins
        && model.rows[packet].cfg.dither_mask == set.dither_mask
        && model.rows[packet].cfg.retire_time == set.retire_time,
      $sformatf("the model runs row %0d of its run on another set", packet));
endfunction

// ===========================================================================
// Reset of one edge
// ===========================================================================
// After two rows, or in mid-row, reset for one rising edge, an ID read in the
// first cycle after it, then a commit and two rows on another set.
task automatic fx_reset_one(bit in_row);
  mlh_row_cfg next_set;
  logic [31:0] data;
  test_name = in_row ? "top_reset_one_mid" : "top_reset_one";
  if (interleave_mode) test_name = {test_name, "_il"};
  quick_cfg(128, 0, 16);
  default_scene(0.0004, 3.0);
  next_set            = cfg.copy();
  next_set.fine_width = 0;
  next_set.taps       = '{1, 3, 1, 0, 0, 0, 0, 0};
  for (int p = 0; p < NUM_PIXELS; p++) next_set.cal[p] = p % 5;
  for (int i = 0; i < 64; i++) next_set.walk[i] = 8 * i;
  apply_reset(8);
  u_watchdog.limit = u_watchdog.cycle + 300_000;

  num_rows = 2;
  start_run(2);
  if (in_row) begin
    wait_fires(cfg.coarse_shots + 6);
  end else begin
    fx_wait_packets(2);
    wait_sensor_idle();
    fx_wait_idle();
  end
  fx_short_reset(1);

  // registers and status at their reset values
  u_apb.read_check(REG_ROW_COARSE, 32'h0040_1100);
  u_apb.read_check(REG_ROW_TIMING, 32'h0400_0708);
  u_apb.read(REG_STATUS, data);
  check(data[4:0] == 0, $sformatf("STATUS 0x%08h after reset", data));

  cfg = next_set;
  run_rows(2);
endtask

// ===========================================================================
// Test selection
// ===========================================================================
task automatic fix_test();
  string which;
  if (!$value$plusargs("fix=%s", which)) $fatal(1, "test fix needs +fix=NAME");
  case (which)
    "stall":      fx_stall();
    "next_run":   fx_next_run();
    "second_run": fx_second_run();
    "reset_one":  fx_reset_one(1'b0);
    "reset_mid":  fx_reset_one(1'b1);
    default:      $fatal(1, "unknown test '%s'", which);
  endcase
endtask
