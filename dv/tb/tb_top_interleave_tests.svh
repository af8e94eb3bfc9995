// =============================================================================
// tb_top_interleave_tests.svh : interleaved runs at the top level
// =============================================================================

// ===========================================================================
// Fires of each row and pass starts at the router
// ===========================================================================
// Sampled from the fire process of tb_top, since a process of its own would
// move the random seeds of the test thread. The pass starts are for the
// model, which cannot see them at the pins.
int il_row_fires[int];

function automatic void il_sample();
  if (rst_n !== 1'b1) begin
    il_row_fires.delete();
    pass_start_pins.delete();
    return;
  end
  if (fire) begin
    if (!il_row_fires.exists(int'(fire_row))) il_row_fires[int'(fire_row)] = 0;
    il_row_fires[int'(fire_row)]++;
  end
`ifndef MLH_GLS
  if (dut.u_router.i_pass_start)
    pass_start_pins.push_back('{
        u_pins.cycle,
        int'(dut.u_router.i_pass_start_info.row),
        int'(dut.u_router.i_pass_start_info.ctx.pass),
        int'(dut.u_router.i_pass_start_info.ctx.half)
    });
`endif
endfunction

// until row has fired count shots, coarse ones first
task automatic il_wait_fires(int row, int count);
  while (!il_row_fires.exists(row) || il_row_fires[row] < count) @(posedge clk);
endtask

// ===========================================================================
// Helpers
// ===========================================================================
// short passes and no coarse dump, so rows pair
function automatic void il_cfg();
  quick_cfg(128, 0, 16);
  cfg.dump_coarse = 1'b0;
  cfg.dump_fine   = 1'b1;
endfunction

// stream records of an abandoned run
task automatic il_clear_stream();
  u_sink.beats.delete();
  u_sink.lasts.delete();
  u_sink.beat_cycle.delete();
  u_sink.packet_start.delete();
  u_sink.packets = 0;
endtask

// a scene of one row: one target a pixel at its own place, its own ToT gain
function automatic mlh_tb_scene il_row_scene(int first, int spread, int stride, real signal,
                                             real tot_gain);
  mlh_tb_scene s;
  s = u_sensor.scene.copy();
  s.clear_targets();
  for (int p = 0; p < NUM_PIXELS; p++)
    s.add_target(p, real'(first + (p * stride) % spread), signal);
  s.tot_gain = tot_gain;
  return s;
endfunction

// the links of row r in the model, to show that a fault reached both rows
function automatic int il_link_flags(int row);
  int n;
  n = 0;
  for (int pass = 0; pass < 2; pass++)
    for (int p = 0; p < NUM_PIXELS; p++) n += model.rows[row].link_err[pass][p];
  return n;
endfunction

function automatic int il_model_errs(int source, int code, int parity);
  int n;
  n = 0;
  foreach (model.errs[i])
    n += model.errs[i].source == source && model.errs[i].code == code
        && model.errs[i].parity == parity;
  return n;
endfunction

// ===========================================================================
// Tests
// ===========================================================================
task automatic il_ir1();
  // two rows with their own targets and ToT, a steep walk table
  int range;
  test_name = "top_il_ir1";
  il_cfg();
  foreach (cfg.walk[i]) cfg.walk[i] = 50 * i - 1600;
  default_scene(0.0004, 5.0);
  range = cfg.coarse_range();
  u_sensor.row_scene[0] = il_row_scene(range / 10, range / 3, 131, 5.0, 4.0);
  u_sensor.row_scene[1] = il_row_scene(range / 2, range / 3, 977, 5.0, 18.0);
  interleave_mode = 1'b1;
  apply_reset(8);
  run_rows(2);
  begin
    longint tot[2];
    longint hits[2];
    for (int r = 0; r < 2; r++) begin
      tot[r]  = 0;
      hits[r] = 0;
      for (int p = 0; p < NUM_PIXELS; p++)
        for (int w = 0; w < NUM_ECHOES; w++) begin
          tot[r] += model.rows[r].tot_sum[p][w];
          foreach (model.rows[r].fine[p][w][i]) hits[r] += model.rows[r].fine[p][w][i];
        end
    end
    $display("%s: mean ToT %0d in row 0 and %0d in row 1", test_name, tot[0] / (hits[0] + 1),
             tot[1] / (hits[1] + 1));
    check(tot[1] / (hits[1] + 1) > 2 * tot[0] / (hits[0] + 1),
          "the rows' ToT distributions are not apart");
    check(model.passes.size() == 4 && model.passes[1].row == 1, "the rows did not pair");
  end
  u_sensor.row_scene.delete();
endtask

task automatic il_ir2();
  // faults while tags of two passes are live
  test_name = "top_il_ir2";
  il_cfg();
  default_scene(0.0020, 3.0);
  expect_clean             = 1'b0;
  u_monitor.check_contract = 1'b0;
  interleave_mode          = 1'b1;
  apply_reset(8);
  num_rows = 2;
  start_run(2);

  // C(0) to C(1), parity error on a lower half and a port down
  il_wait_fires(1, 1);
  repeat (20) @(posedge clk);
  u_sensor.inject(0, INJ_SINGLE_LO);
  u_sensor.inject(NUM_PORTS - 1, INJ_DOWN, 40);

  // C(1) to F(0), a stray strobe between the passes' fires, where the
  // parity is that of F(0) once it has started, and one after F(0)'s first
  // reference
  il_wait_fires(1, cfg.coarse_shots);
  repeat (100) @(posedge clk);
  u_laser.stray_cycle.push_back(u_laser.cycle + 1);
  il_wait_fires(0, cfg.coarse_shots + 1);
  repeat (40) @(posedge clk);
  u_laser.stray_cycle.push_back(u_laser.cycle + 1);

  // F(0) to F(1), a second parity error
  il_wait_fires(1, cfg.coarse_shots + 1);
  repeat (20) @(posedge clk);
  u_sensor.inject(0, INJ_SINGLE_LO);

  wait_packets(2);
  check_rows();
  check(il_link_flags(0) > 0 && il_link_flags(1) > 0, "the link faults did not reach both rows");
  check(il_model_errs(SRC_RX, 1, 0) == 1 && il_model_errs(SRC_RX, 1, 1) == 1, $sformatf(
        "port-down events of parity 0 and 1: %0d and %0d, the fault missed the window",
        il_model_errs(SRC_RX, 1, 0), il_model_errs(SRC_RX, 1, 1)));
  check(il_model_errs(SRC_SEQ, 2, 0) >= 1, "no stray strobe landed in F(0)");
endtask

task automatic il_ir3();
  // row 1 of four dumps its coarse pass and runs alone
  test_name = "top_il_ir3";
  il_cfg();
  cfg_next             = cfg.copy();
  cfg_next.dump_coarse = 1'b1;
  default_scene(0.0004, 3.0);
  interleave_mode = 1'b1;
  apply_reset(8);
  u_watchdog.limit = u_watchdog.cycle + 600_000;
  num_rows = 4;
  start_run(4);
  il_wait_fires(0, 3);
  program_set(cfg_next);
  commit();
  il_wait_fires(1, 3);
  program_set(cfg);
  commit();
  wait_packets(4);
  check_rows();
  check(model.rows.size() == 4 && model.rows[1].cfg.dump_coarse && !model.rows[0].cfg.dump_coarse
        && !model.rows[2].cfg.dump_coarse, "row 1 alone does not dump its coarse pass");
endtask

task automatic il_odd();
  test_name = "top_il_odd";
  il_cfg();
  default_scene(0.0004, 3.0);
  interleave_mode = 1'b1;
  apply_reset(8);
  run_rows(3);
endtask

task automatic il_stop();
  // one run for each pass of the first pair, stopped in its fifth shot
  string name;
  name = "top_il_stop";
  for (int pass = 0; pass < 4; pass++) begin
    int rows;
    test_name = $sformatf("%s_%0d", name, pass);
    il_cfg();
    default_scene(0.0004, 3.0);
    interleave_mode = 1'b1;
    apply_reset(8);
    u_watchdog.limit = u_watchdog.cycle + 300_000;
    il_clear_stream();
    start_run(0);
    case (pass)
      0: il_wait_fires(0, 5);
      1: il_wait_fires(1, 5);
      2: il_wait_fires(0, cfg.coarse_shots + 5);
      default: il_wait_fires(1, cfg.coarse_shots + 5);
    endcase
    u_apb.write(REG_CTRL, 32'(1 << CTRL_RUN_STOP));
    rows     = (pass == 0) ? 1 : 2;
    num_rows = rows;
    wait_packets(rows);
    repeat (4000) @(posedge clk);
    check_rows();
    check(u_sink.packets == rows, $sformatf("stop in pass %0d: %0d rows sent, %0d expected", pass,
                                            u_sink.packets, rows));
  end
endtask

task automatic il_commit();
  // commits while rows 0 and 1 are open and while rows 2 and 3 are
  mlh_row_cfg  bad;
  mlh_row_cfg  last;
  logic [31:0] data;
  bit          error;
  test_name = "top_il_commit";
  il_cfg();
  default_scene(0.0004, 3.0);
  cfg_next            = cfg.copy();
  cfg_next.fine_width = 0;
  cfg_next.taps       = '{1, 3, 1, 0, 0, 0, 0, 0};
  for (int p = 0; p < NUM_PIXELS; p++) cfg_next.cal[p] = (p % 5) - 2;
  for (int i = 0; i < 64; i++) cfg_next.walk[i] = 6 * i - 100;
  bad             = cfg.copy();
  bad.coarse_bins = 600;
  last            = cfg_next.copy();
  last.k_thresh   = 900;
  interleave_mode = 1'b1;
  apply_reset(8);
  u_watchdog.limit = u_watchdog.cycle + 600_000;
  num_rows = 4;
  start_run(4);

  il_wait_fires(1, 3);
  program_set(bad);
  commit(1'b1);
  program_set(cfg_next);
  commit();
  // a second commit while one is pending is refused
  u_apb.transfer(1'b1, REG_CTRL, 32'(1 << CTRL_COMMIT), 4'hf, data, error);
  check(error, "commit request accepted while a commit is pending");

  il_wait_fires(3, 3);
  program_set(last);
  commit();
  wait_packets(4);
  u_apb.read(REG_COMMIT_ROW, data);
  check(data[15:0] == 16'd2, $sformatf("commit taken by row %0d, row 2 expected", data[15:0]));
  check_rows();
endtask

task automatic il_stall();
  // the output stalls through R(0), so row 2 waits for row 0 to close
  test_name = "top_il_stall";
  il_cfg();
  default_scene(0.0004, 3.0);
  u_sink.stall_percent = 10;
  interleave_mode      = 1'b1;
  apply_reset(8);
  u_watchdog.limit = u_watchdog.cycle + 600_000;
  num_rows = 4;
  start_run(4);
  il_wait_fires(1, cfg.coarse_shots + 1);
  u_sink.long_left = 40_000;
  wait_packets(4);
  check_rows();
endtask

task automatic il_dma();
  // Error responses on a fine burst of row 0 and of row 1. Row 0 issues 2
  // to per_row bursts after its error, so burst per_row + 1 is always row 1's.
  int per_row;
  test_name = "top_il_dma_error";
  il_cfg();
  default_scene(0.0004, 3.0);
  per_row = (NUM_PIXELS / 8) * cfg.num_windows * ((cfg.fine_bins / 2 + 7) / 8);
  u_axi.inject(1, 2'b10);
  u_axi.inject(per_row + 1, 2'b11);
  u_axi.aw_ready_percent = 60;
  u_axi.b_delay_max      = 30;
  interleave_mode        = 1'b1;
  apply_reset(8);
  run_rows(4);
  check(error_records(0, SRC_DMA, 2) == 1 && error_records(1, SRC_DMA, 3) == 1, $sformatf(
        "DMA records %0d in row 0 and %0d in row 1, one each expected",
        error_records(0, SRC_DMA, 2), error_records(1, SRC_DMA, 3)));
endtask

task automatic il_reset();
  // reset while F(0) fires, an access in the first cycle after it, a new run
  test_name = "top_il_reset";
  il_cfg();
  default_scene(0.0004, 3.0);
  interleave_mode = 1'b1;
  apply_reset(8);
  start_run(4);
  il_wait_fires(0, cfg.coarse_shots + 3);
  first_access_after_reset();
  il_clear_stream();
  u_laser.shots.delete();
  u_sensor.sent.delete();
  fire_cycles.delete();
  run_rows(2);
endtask

task automatic interleave_test();
  string which;
  if (!$value$plusargs("il=%s", which)) $fatal(1, "test il needs +il=NAME");
  case (which)
    "ir1":    il_ir1();
    "ir2":    il_ir2();
    "ir3":    il_ir3();
    "odd":    il_odd();
    "stop":   il_stop();
    "commit": il_commit();
    "stall":  il_stall();
    "dma":    il_dma();
    "reset":  il_reset();
    default:  $fatal(1, "unknown interleaved test '%s'", which);
  endcase
endtask
