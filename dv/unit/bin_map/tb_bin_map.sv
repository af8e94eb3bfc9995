// =============================================================================
// tb_bin_map.sv : bin mapping against an address and window model
// =============================================================================

module tb_bin_map;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;
  import mlh_accum_pkg::*;

`ifndef PIXB
  `define PIXB 16
`endif
  localparam int SC_EDGES = 1;  // window ends, both calibration signs and parities
  localparam int SC_RANDOM = 2;  // random times and configurations, backpressure

  localparam int BANK = 5;
  localparam int PPB = `PIXB;
  localparam int NUM_PIXELS = PPB * NUM_BANKS;
  localparam int WATCHDOG = 200000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  row_cfg_t    [1:0]                            row_cfg;
  logic        [1:0][NUM_PIXELS-1:0][CAL_W-1:0] cal;
  zoom_pixel_t [1:0][       PPB-1:0]            zoom;
  logic                                         pass_start;
  pass_info_t                                   pass_start_info;
  logic                                         in_valid;
  bevent_t                                      in_event;
  logic                                         in_ready;
  logic                                         out_valid;
  hupdate_t                                     out_update;
  logic                                         out_ready;
  logic                                         oow;
  logic        [1:0][       PPB-1:0][OOW_W-1:0] oow_total;
  logic                                         dec;
  logic                                         dec_half;

  mlh_bin_map #(
      .BANK        (BANK),
      .NUM_PIXELS  (NUM_PIXELS),
      .PIX_PER_BANK(PPB)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_row_cfg        (row_cfg),
      .i_cal            (cal),
      .i_zoom           (zoom),
      .i_pass_start     (pass_start),
      .i_pass_start_info(pass_start_info),
      .i_valid          (in_valid),
      .i_event          (in_event),
      .o_ready          (in_ready),
      .o_valid          (out_valid),
      .o_update         (out_update),
      .i_ready          (out_ready),
      .o_oow            (oow),
      .o_oow_total      (oow_total),
      .o_inflight_dec   (dec),
      .o_inflight_half  (dec_half)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  int       errors = 0;
  int       scenario;
  longint   cycle = 0;
  int       sent = 0;
  int       binned = 0;
  int       refused = 0;
  int       oow_seen = 0;
  int       dec_seen     [2];
  int       refused_half [2];
  // out-of-window timing: acceptance cycle and stalled cycles seen by then
  longint   oow_due      [$];
  longint   stalls = 0;
  int       oow_model    [2]      [PPB];
  hupdate_t exp_q        [$];
  bit       exp_binned   [$];
  int       edge_hits    [string];

  function automatic int cal_of(int parity, int pixel);
    return $signed(cal[parity][pixel]);
  endfunction

  // returns 1 and the update when the event is binned
  function automatic bit predict(bevent_t ev, output hupdate_t u);
    row_cfg_t cfg = row_cfg[ev.ctx.parity];
    int       lpix = ev.pixel / NUM_BANKS;
    int       t = int'(ev.ctime) - cal_of(ev.ctx.parity, ev.pixel);
    int       cbins = (cfg.coarse_bins > 512) ? 512 : int'(cfg.coarse_bins);
    int       fbins = (cfg.fine_bins > 64) ? 64 : int'(cfg.fine_bins);
    int       bin;
    u      = '0;
    u.lpix = LPIX_W'(lpix);
    u.tot  = ev.tot;
    u.ctx  = ev.ctx;
    if (ev.ctx.pass == PASS_COARSE) begin
      int limit = cbins << (4 + cfg.coarse_width);
      if (t < 0 || t >= limit) return 1'b0;
      bin         = t >> (4 + cfg.coarse_width);
      u.addr      = WORD_ADDR_W'(lpix * 256 + bin / 2);
      u.addr[1:0] = u.addr[1:0] ^ 2'(lpix & 3);
      u.bin_odd   = bin[0];
      return 1'b1;
    end
    for (int win = 0; win < MAX_WINDOWS; win++) begin
      zoom_window_t zw = zoom[ev.ctx.parity][lpix].windows[win];
      int           start = int'(zw.start);
      int           span = fbins << cfg.fine_width;
      if (zw.valid && win < cfg.num_windows && t >= start && t < start + span) begin
        bin         = (t - start) >> cfg.fine_width;
        u.window    = WIN_W'(win);
        u.addr      = WORD_ADDR_W'(lpix * 128 + win * 32 + bin / 2);
        u.addr[1:0] = u.addr[1:0] ^ 2'(lpix & 3);
        u.bin_odd   = bin[0];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Driver and monitors
  // ---------------------------------------------------------------------------
  bevent_t ev_q            [$];
  int      gap_pct = 0;
  int      ready_pct = 100;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        hupdate_t u;
        automatic bit hit = predict(in_event, u);
        sent++;
        if (hit) exp_q.push_back(u);
        else begin
          refused++;
          refused_half[in_event.ctx.half]++;
          oow_due.push_back(cycle + 4 - stalls);
          if (oow_model[in_event.ctx.half][in_event.pixel/NUM_BANKS] < 65535) begin
            oow_model[in_event.ctx.half][in_event.pixel/NUM_BANKS]++;
          end
        end
      end
      if (!in_valid || in_ready) begin
        if (ev_q.size() > 0 && $urandom_range(99) >= gap_pct) begin
          in_valid <= 1'b1;
          in_event <= ev_q.pop_front();
        end else begin
          in_valid <= 1'b0;
        end
      end
      out_ready <= ($urandom_range(99) < ready_pct);

      if (out_valid && out_ready) begin
        binned++;
        if (exp_q.size() == 0) begin
          $error("update with none expected");
          errors++;
        end else begin
          automatic hupdate_t want = exp_q.pop_front();
          if (out_update !== want) begin
            $error("update %p, expected %p", out_update, want);
            errors++;
          end
        end
      end
      if (oow) begin
        // the pulse follows four advancing cycles, each stalled cycle adds one
        oow_seen++;
        if (oow_due.size() == 0) begin
          $error("out-of-window pulse with none expected");
          errors++;
        end else begin
          automatic longint due = oow_due.pop_front() + stalls;
          if (cycle != due) begin
            $error("out-of-window pulse in cycle %0d, expected %0d", cycle, due);
            errors++;
          end
        end
      end
      if (dec) dec_seen[dec_half]++;
      if (out_valid && !out_ready) stalls++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic bevent_t make_event(int lpix, int t, bit parity, pass_e pass, bit half);
    bevent_t ev = '0;
    ev.pixel      = PIXEL_W'(lpix * NUM_BANKS + BANK);
    ev.ctime      = CTIME_W'(t + cal_of(parity, lpix * NUM_BANKS + BANK));
    ev.tot        = TOT_W'($urandom);
    ev.ctx.half   = half;
    ev.ctx.pass   = pass;
    ev.ctx.parity = parity;
    return ev;
  endfunction

  // non-overlapping windows
  task automatic random_zoom(input int parity);
    row_cfg_t cfg = row_cfg[parity];
    int       span = ((cfg.fine_bins > 64) ? 64 : int'(cfg.fine_bins)) << cfg.fine_width;
    for (int lpix = 0; lpix < PPB; lpix++) begin
      int start = $urandom_range(0, 2000);
      for (int win = 0; win < MAX_WINDOWS; win++) begin
        zoom[parity][lpix].windows[win].valid = ($urandom_range(5) != 0);
        zoom[parity][lpix].windows[win].start = STAMP_W'(start);
        // some windows touch their neighbour
        start += span + (($urandom_range(3) == 0) ? 0 : $urandom_range(1, 3000));
      end
    end
  endtask

  task automatic random_cal();
    for (int parity = 0; parity < 2; parity++) begin
      for (int pixel = 0; pixel < NUM_PIXELS; pixel++) begin
        cal[parity][pixel] = CAL_W'($urandom_range(0, 4095));
      end
    end
  endtask

  task automatic do_pass_start(input bit half);
    @(posedge clk);
    pass_start_info          <= '0;
    pass_start_info.ctx.half <= half;
    pass_start               <= 1'b1;
    @(posedge clk);
    pass_start <= 1'b0;
    for (int lpix = 0; lpix < PPB; lpix++) oow_model[half][lpix] = 0;
  endtask

  task automatic drain();
    while (ev_q.size() != 0 || in_valid || exp_q.size() != 0) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  task automatic check_totals(input string label);
    for (int half = 0; half < 2; half++) begin
      for (int lpix = 0; lpix < PPB; lpix++) begin
        if (int'(oow_total[half][lpix]) != oow_model[half][lpix]) begin
          $error("%s: out-of-window total half %0d lpix %0d is %0d, expected %0d", label, half,
                 lpix, oow_total[half][lpix], oow_model[half][lpix]);
          errors++;
        end
      end
    end
  endtask

  // times around both ends of the coarse window and of every fine window
  task automatic edge_events(input bit parity);
    row_cfg_t cfg = row_cfg[parity];
    int limit = ((cfg.coarse_bins > 512) ? 512 : int'(cfg.coarse_bins)) << (4 + cfg.coarse_width);
    int span = ((cfg.fine_bins > 64) ? 64 : int'(cfg.fine_bins)) << cfg.fine_width;
    for (int lpix = 0; lpix < PPB; lpix++) begin
      for (int delta = -3; delta <= 3; delta++) begin
        ev_q.push_back(make_event(lpix, delta, parity, PASS_COARSE, 0));
        ev_q.push_back(make_event(lpix, limit + delta, parity, PASS_COARSE, 0));
        for (int win = 0; win < MAX_WINDOWS; win++) begin
          int start = int'(zoom[parity][lpix].windows[win].start);
          ev_q.push_back(make_event(lpix, start + delta, parity, PASS_FINE, 1));
          ev_q.push_back(make_event(lpix, start + span + delta, parity, PASS_FINE, 1));
        end
      end
    end
  endtask

  task automatic random_events(input int count);
    for (int idx = 0; idx < count; idx++) begin
      bit       parity = $urandom_range(1);
      bit       fine = $urandom_range(1);
      row_cfg_t cfg = row_cfg[parity];
      int       lpix = $urandom_range(PPB - 1);
      int       t;
      if (fine) begin
        int win = $urandom_range(MAX_WINDOWS - 1);
        int span = ((cfg.fine_bins > 64) ? 64 : int'(cfg.fine_bins)) << cfg.fine_width;
        t = int'(zoom[parity][lpix].windows[win].start) + $urandom_range(0, span + 20) - 10;
      end else begin
        int limit = ((cfg.coarse_bins > 512) ? 512 : int'(cfg.coarse_bins)) << (4 + cfg.coarse_width);
        t = $urandom_range(0, limit + 600) - 300;
      end
      ev_q.push_back(make_event(lpix, t, parity, fine ? PASS_FINE : PASS_COARSE, fine));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("scenario=%d", scenario) || !(scenario inside {SC_EDGES, SC_RANDOM}))
      $fatal(1, "no scenario, +scenario=1 or 2 expected");
    rst_n           = 1'b0;
    pass_start      = 1'b0;
    pass_start_info = '0;
    row_cfg         = '0;
    zoom            = '0;
    cal             = '0;
    for (int half = 0; half < 2; half++) begin
      dec_seen[half] = 0;
      for (int lpix = 0; lpix < PPB; lpix++) oow_model[half][lpix] = 0;
    end

    // parity 0: 512 bins of 1 ns, fine 64 bins of 62.5 ps, four windows
    row_cfg[0].coarse_bins  = 10'(512);
    row_cfg[0].coarse_width = 2'd0;
    row_cfg[0].fine_bins    = 7'(64);
    row_cfg[0].fine_width   = 2'd0;
    row_cfg[0].num_windows  = 3'd4;
    // parity 1: 255 bins of 8 ns, fine 17 bins of 500 ps, three windows
    row_cfg[1].coarse_bins  = 10'(255);
    row_cfg[1].coarse_width = 2'd3;
    row_cfg[1].fine_bins    = 7'(17);
    row_cfg[1].fine_width   = 2'd3;
    row_cfg[1].num_windows  = 3'd3;

    random_cal();
    // both signs at the extremes
    cal[0][BANK]           = CAL_W'(-2048);
    cal[0][NUM_BANKS+BANK] = CAL_W'(2047);
    cal[1][BANK]           = CAL_W'(2047);
    cal[1][NUM_BANKS+BANK] = CAL_W'(-1);
    random_zoom(0);
    random_zoom(1);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (scenario == SC_EDGES) begin
      gap_pct   = 0;
      ready_pct = 100;
      edge_events(0);
      edge_events(1);
      drain();
      check_totals("edges at full rate");
      gap_pct   = 30;
      ready_pct = 40;
      edge_events(1);
      edge_events(0);
      drain();
      check_totals("edges with backpressure");
      // a pass start clears only its own half
      do_pass_start(1);
      repeat (2) @(posedge clk);
      check_totals("after fine pass start");
    end else begin
      gap_pct   = 20;
      ready_pct = 70;
      for (int round = 0; round < 4; round++) begin
        random_events(3000);
        drain();
        check_totals("random");
        row_cfg[round % 2].coarse_bins  = 10'($urandom_range(128, 600));
        row_cfg[round % 2].coarse_width = 2'($urandom);
        row_cfg[round % 2].fine_bins    = 7'($urandom_range(16, 70));
        row_cfg[round % 2].fine_width   = 2'($urandom);
        row_cfg[round % 2].num_windows  = 3'($urandom_range(0, 5));
        random_cal();
        random_zoom(round % 2);
        do_pass_start(round % 2);
      end
    end

    if (oow_seen != refused || dec_seen[0] != refused_half[0] || dec_seen[1] != refused_half[1])
    begin
      $error("%0d refused, %0d out-of-window pulses, %0d decrements", refused, oow_seen,
             dec_seen[0] + dec_seen[1]);
      errors++;
    end
    if (sent != binned + refused) begin
      $error("%0d events in, %0d binned and %0d refused", sent, binned, refused);
      errors++;
    end
    $display("%0d events, %0d binned, %0d out of window", sent, binned, refused);
    if (errors == 0 && binned > 0 && refused > 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: no finish in %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
