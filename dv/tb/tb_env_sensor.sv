// =============================================================================
// tb_env_sensor.sv : sensor, laser and link monitor without the block
// =============================================================================

module tb_env_sensor;

  timeunit 1ns; timeprecision 1ps;

  import mlh_tb_pkg::*;

  localparam int NUM_PIXELS = 32;
  localparam int NUM_PORTS = 2;
  localparam int PERIOD = 400;
  localparam int SHOTS = 200;
  localparam int PIXEL = 5;
  localparam int GATE = 8192;
  localparam real AMBIENT = 0.0005;
  localparam real SIGNAL = 0.5;
  localparam real TARGET = 3000.0;
  localparam real SIGMA = 4.0;

  logic                                   clk = 1'b0;
  logic                                   rst_n;
  logic                                   fire;
  logic  [TB_DITHER_W-1:0]                dither;
  logic                                   ref_valid;
  logic  [ TB_STAMP_W-1:0]                ref_time;
  logic                                   shot_valid;
  shot_t                                  shot;
  logic  [  NUM_PORTS-1:0]                ev_valid;
  logic  [  NUM_PORTS-1:0]                ev_seg;
  logic  [  NUM_PORTS-1:0][TB_HALF_W-1:0] ev_data;
  logic  [  NUM_PORTS-1:0]                ev_parity;
  int                                     errors = 0;

  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;

  mlh_tb_laser u_laser (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_fire       (fire),
      .i_fire_dither(dither),
      .i_fire_row   (16'd0),
      .o_ref_valid  (ref_valid),
      .o_ref_time   (ref_time),
      .o_shot_valid (shot_valid),
      .o_shot       (shot)
  );

  mlh_tb_sensor #(
      .NUM_PIXELS(NUM_PIXELS),
      .NUM_PORTS (NUM_PORTS)
  ) u_sensor (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_shot_valid(shot_valid),
      .i_shot      (shot),
      .o_ev_valid  (ev_valid),
      .o_ev_seg    (ev_seg),
      .o_ev_data   (ev_data),
      .o_ev_parity (ev_parity)
  );

  mlh_tb_link_monitor #(
      .NUM_PIXELS(NUM_PIXELS),
      .NUM_PORTS (NUM_PORTS)
  ) u_monitor (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_ev_valid (ev_valid),
      .i_ev_seg   (ev_seg),
      .i_ev_data  (ev_data),
      .i_ev_parity(ev_parity),
      .i_fire     (fire),
      .i_ref_valid(ref_valid)
  );

  mlh_tb_watchdog u_watchdog (.i_clk(clk));

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Laser trigger
  // ---------------------------------------------------------------------------
  task automatic fire_shots(int count);
    repeat (count) begin
      fire   <= 1'b1;
      dither <= TB_DITHER_W'($urandom_range(0, 255));
      @(posedge clk);
      fire   <= 1'b0;
      dither <= '0;
      repeat (PERIOD - 1) @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Loopback of the sent events
  // ---------------------------------------------------------------------------
  task automatic compare_loopback(int from_sent, int from_received);
    event_t expected[NUM_PORTS][$];
    event_t seen[NUM_PORTS][$];
    for (int i = from_sent; i < u_sensor.sent.size(); i++)
      if (!u_sensor.sent[i].lost) expected[u_sensor.sent[i].port].push_back(u_sensor.sent[i]);
    for (int i = from_received; i < u_monitor.received.size(); i++)
      seen[u_monitor.received[i].port].push_back(u_monitor.received[i]);
    for (int port = 0; port < NUM_PORTS; port++) begin
      check(
          expected[port].size() == seen[port].size(), $sformatf(
          "port %0d: %0d events sent, %0d received", port, expected[port].size(), seen[port].size()
          ));
      for (int i = 0; i < seen[port].size(); i++) begin
        if (i >= expected[port].size()) break;
        if (seen[port][i].pixel != expected[port][i].pixel
            || seen[port][i].stamp != expected[port][i].stamp
            || seen[port][i].tot != expected[port][i].tot
            || seen[port][i].tag != expected[port][i].tag
            || seen[port][i].first != expected[port][i].first) begin
          check(0, $sformatf(
                "port %0d event %0d: sent pixel %0d stamp %0d, received pixel %0d stamp %0d",
                port,
                i,
                expected[port][i].pixel,
                expected[port][i].stamp,
                seen[port][i].pixel,
                seen[port][i].stamp
                ));
          break;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Histogram of one pixel against the scene
  // ---------------------------------------------------------------------------
  task automatic check_rates();
    int  in_peak;
    int  outside;
    real peak_span;
    real outside_span;
    real expect_out;
    real expect_peak;
    in_peak = 0;
    outside = 0;
    foreach (u_sensor.sent[i]) begin
      event_t e;
      real    c;
      e = u_sensor.sent[i];
      if (e.pixel != PIXEL) continue;
      c = real'(e.stamp) - real'(u_laser.shots[e.shot].dither + u_laser.shots[e.shot].ref_delay);
      if (c >= TARGET - 5.0 * SIGMA && c < TARGET + 5.0 * SIGMA) in_peak++;
      else if (e.stamp >= 512 && e.stamp < GATE - 512) outside++;
    end
    peak_span    = 10.0 * SIGMA;
    outside_span = real'(GATE - 1024) - peak_span;
    expect_out   = AMBIENT * outside_span * SHOTS;
    expect_peak  = SIGNAL * SHOTS + AMBIENT * peak_span * SHOTS;
    $display("pixel %0d: %0d events in the peak (expected %0.1f), %0d outside (expected %0.1f)",
             PIXEL, in_peak, expect_peak, outside, expect_out);
    check((real'(outside) - expect_out) ** 2 < 25.0 * expect_out,
          "ambient count of the pixel is off the scene rate");
    check((real'(in_peak) - expect_peak) ** 2 < 25.0 * expect_peak,
          "signal count of the pixel is off the scene rate");
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    int sent_mark;
    int received_mark;
    int parity_before;
    int slips_before;

    rst_n                      = 1'b0;
    fire                       = 1'b0;
    dither                     = '0;
    u_watchdog.limit           = 200_000;
    u_sensor.scene.gate_steps  = GATE;
    u_sensor.scene.spads       = 64;
    u_sensor.scene.dead_steps  = 16;
    u_sensor.scene.pulse_sigma = SIGMA;
    for (int p = 0; p < NUM_PIXELS; p++) u_sensor.scene.ambient[p] = AMBIENT;
    u_sensor.scene.add_target(PIXEL, TARGET, SIGNAL);
    u_sensor.scene.add_target(20, 1000.0, 3.0);
    u_sensor.scene.burst_pixel = 9;
    u_sensor.scene.burst_start = 6000;
    u_sensor.scene.burst_every = 10;
    u_monitor.retire_cycles    = 600;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // clean traffic
    fire_shots(SHOTS);
    repeat (PERIOD) @(posedge clk);
    compare_loopback(0, 0);
    check(u_monitor.contract_errors == 0, "sensor broke its contract");
    check(u_monitor.parity_errors[0] + u_monitor.parity_errors[1] == 0,
          "parity error without a fault");
    check(u_monitor.slips[0] + u_monitor.slips[1] == 0, "segment slip without a fault");
    check(u_sensor.sent.size() > SHOTS * NUM_PIXELS, "too few events");
    check_rates();

    // one fault of each class on port 0
    sent_mark                = u_sensor.sent.size();
    received_mark            = u_monitor.received.size();
    parity_before            = u_monitor.parity_errors[0];
    slips_before             = u_monitor.slips[0];
    u_monitor.check_contract = 1'b0;
    u_sensor.inject(0, INJ_SINGLE_HI);
    u_sensor.inject(0, INJ_SINGLE_LO);
    u_sensor.inject(0, INJ_MULTI);
    u_sensor.inject(0, INJ_SLIP);
    u_sensor.inject(0, INJ_SLIP);
    u_sensor.inject(0, INJ_DOWN, 50);
    u_sensor.inject(0, INJ_SINGLE_HI);
    fire_shots(10);
    repeat (PERIOD) @(posedge clk);
    compare_loopback(sent_mark, received_mark);
    check(u_monitor.parity_errors[0] - parity_before == 4 + 50, $sformatf(
          "%0d parity errors on port 0, 54 injected", u_monitor.parity_errors[0] - parity_before));
    check(u_monitor.slips[0] - slips_before == 2, $sformatf(
          "%0d slips on port 0, 2 injected", u_monitor.slips[0] - slips_before));
    check(u_monitor.parity_errors[1] == 0, "fault leaked to port 1");

    // PRBS pattern
    u_sensor.prbs_mode = 1'b1;
    repeat (200) @(posedge clk);
    u_sensor.prbs_mode = 1'b0;

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
