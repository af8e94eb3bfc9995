// =============================================================================
// tb_top.sv : top-level testbench of the block
// =============================================================================

module tb_top;

  timeunit 1ns; timeprecision 1ps;

  import mlh_tb_pkg::*;
  import mlh_model_pkg::*;

`ifdef MLH_SMALL
  localparam int NUM_PIXELS = 32;
  localparam int NUM_PORTS = 2;
  localparam int NUM_ECHOES = 2;
`else
  localparam int NUM_PIXELS = 128;
  localparam int NUM_PORTS = 8;
  localparam int NUM_ECHOES = 4;
`endif
  localparam int LINK_LATENCY = 4;
  localparam logic [31:0] DMA_BASE = 32'h8000_0000;

  // ===========================================================================
  // Block and models
  // ===========================================================================
  logic                                       clk = 1'b0;
  logic                                       rst_n;
  logic  [      NUM_PORTS-1:0]                ev_valid;
  logic  [      NUM_PORTS-1:0]                ev_seg;
  logic  [      NUM_PORTS-1:0][TB_HALF_W-1:0] ev_data;
  logic  [      NUM_PORTS-1:0]                ev_parity;
  logic                                       ref_valid;
  logic  [     TB_STAMP_W-1:0]                ref_time;
  logic                                       fire;
  logic  [    TB_DITHER_W-1:0]                fire_dither;
  logic                                       psel;
  logic                                       penable;
  logic                                       pwrite;
  logic  [  TB_APB_ADDR_W-1:0]                paddr;
  logic  [  TB_APB_DATA_W-1:0]                pwdata;
  logic  [TB_APB_DATA_W/8-1:0]                pstrb;
  logic  [                2:0]                pprot;
  logic  [  TB_APB_DATA_W-1:0]                prdata;
  logic                                       pready;
  logic                                       pslverr;
  logic                                       tvalid;
  logic                                       tready;
  logic  [      TB_AXIS_W-1:0]                tdata;
  logic                                       tlast;
  logic  [    TB_AXI_ID_W-1:0]                awid;
  logic  [  TB_AXI_ADDR_W-1:0]                awaddr;
  logic  [                7:0]                awlen;
  logic  [                2:0]                awsize;
  logic  [                1:0]                awburst;
  logic  [                3:0]                awcache;
  logic  [                2:0]                awprot;
  logic                                       awvalid;
  logic                                       awready;
  logic  [  TB_AXI_DATA_W-1:0]                wdata;
  logic  [TB_AXI_DATA_W/8-1:0]                wstrb;
  logic                                       wlast;
  logic                                       wvalid;
  logic                                       wready;
  logic  [    TB_AXI_ID_W-1:0]                bid;
  logic  [                1:0]                bresp;
  logic                                       bvalid;
  logic                                       bready;
  logic                                       irq;
  logic                                       shot_valid;
  shot_t                                      shot;

  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;

  mlh_top #(
      .NUM_PIXELS(NUM_PIXELS),
      .NUM_PORTS (NUM_PORTS),
      .NUM_ECHOES(NUM_ECHOES)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ev_valid   (ev_valid),
      .i_ev_seg     (ev_seg),
      .i_ev_data    (ev_data),
      .i_ev_parity  (ev_parity),
      .i_ref_valid  (ref_valid),
      .i_ref_time   (ref_time),
      .o_fire       (fire),
      .o_fire_dither(fire_dither),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_tvalid     (tvalid),
      .i_tready     (tready),
      .o_tdata      (tdata),
      .o_tlast      (tlast),
      .o_awid       (awid),
      .o_awaddr     (awaddr),
      .o_awlen      (awlen),
      .o_awsize     (awsize),
      .o_awburst    (awburst),
      .o_awcache    (awcache),
      .o_awprot     (awprot),
      .o_awvalid    (awvalid),
      .i_awready    (awready),
      .o_wdata      (wdata),
      .o_wstrb      (wstrb),
      .o_wlast      (wlast),
      .o_wvalid     (wvalid),
      .i_wready     (wready),
      .i_bid        (bid),
      .i_bresp      (bresp),
      .i_bvalid     (bvalid),
      .o_bready     (bready),
      .o_irq        (irq)
  );

  mlh_tb_laser u_laser (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_fire       (fire),
      .i_fire_dither(fire_dither),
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

  mlh_tb_apb_master u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  mlh_tb_stream_sink u_sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(tvalid),
      .o_tready(tready),
      .i_tdata (tdata),
      .i_tlast (tlast)
  );

  mlh_tb_axi_slave u_axi (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awcache(awcache),
      .i_awprot (awprot),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .o_bvalid (bvalid),
      .i_bready (bready)
  );

  mlh_tb_watchdog u_watchdog (.i_clk(clk));

  // ===========================================================================
  // Test state
  // ===========================================================================
  mlh_row_cfg      cfg;
  mlh_row_cfg      cfg_next;
  mlh_scoreboard   board;
  mlh_dither_model dither_model;
  mlh_row          rows                [$];
  int              errors = 0;
  int              num_rows = 1;
  int              commit_row = -1;
  int              commit_at_shot = -1;
  bit              expect_clean = 1'b1;
  bit              check_dumps = 1'b1;
  string           test_name = "top";
  longint          fire_cycles         [$];
  int              fire_dithers        [$];

  initial begin
    cfg          = new(NUM_PIXELS, NUM_ECHOES);
    board        = new(NUM_PIXELS, NUM_ECHOES);
    dither_model = new();
  end

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // ===========================================================================
  // Fire monitor and dither source
  // ===========================================================================
  // the dither register is loaded while reset is low and steps at every
  // other edge, so the model follows every edge from time zero
  always @(posedge clk) begin
    if (fire) begin
      fire_cycles.push_back(u_watchdog.cycle);
      fire_dithers.push_back(int'(fire_dither));
      if (rst_n !== 1'b1) check(0, "o_fire high in reset");
      else if (cfg != null && (int'(fire_dither) != (int'(dither_model.lfsr[7:0]) & mask_of_fire(
              fire_cycles.size() - 1
          ))))
        check(0, $sformatf(
              "fire %0d dither 0x%02h, LFSR gives 0x%02h",
              fire_cycles.size() - 1,
              fire_dither,
              int'(dither_model.lfsr[7:0]) & mask_of_fire(
                  fire_cycles.size() - 1
              )
              ));
    end
    if (rst_n !== 1'b1) dither_model.reset();
    else dither_model.step();
  end

  // dither mask of the row a fire belongs to
  function automatic int mask_of_fire(int index);
    int first;
    first = 0;
    for (int r = 0; r < 64; r++) begin
      mlh_row_cfg c;
      c = (commit_row >= 0 && r >= commit_row) ? cfg_next : cfg;
      if (index < first + c.coarse_shots + c.fine_shots) return c.dither_mask;
      first += c.coarse_shots + c.fine_shots;
    end
    return cfg.dither_mask;
  endfunction

  // ===========================================================================
  // Register access
  // ===========================================================================
  task automatic program_set(mlh_row_cfg c);
    logic [11:0] row_regs[11] = '{
        REG_ROW_COARSE,
        REG_ROW_FINE,
        REG_ROW_TIMING,
        REG_ROW_REF,
        REG_ROW_SHOT,
        REG_ROW_PILEUP,
        REG_ROW_AMBIENT,
        REG_ROW_PEAK,
        REG_ROW_TAPS_LO,
        REG_ROW_TAPS_HI,
        REG_ROW_DUMP
    };
    foreach (row_regs[i]) u_apb.write(row_regs[i], c.word(row_regs[i]));
    for (int p = 0; p < NUM_PIXELS; p++)
      if (c.cal[p] != 0) u_apb.write(REG_CAL + 12'(4 * p), 32'(c.cal[p]));
    for (int i = 0; i < 64; i++)
      if (c.walk[i] != 0) u_apb.write(REG_WALK + 12'(4 * i), 32'(c.walk[i]));
  endtask

  task automatic commit(bit expect_refused = 1'b0);
    logic [31:0] status;
    u_apb.write(REG_CTRL, 32'(1 << CTRL_COMMIT));
    do u_apb.read(REG_STATUS, status); while (status[STATUS_COMMIT_CHECKING]);
    if (expect_refused)
      check(status[STATUS_COMMIT_REFUSED] && !status[STATUS_COMMIT_PENDING],
            "commit was not refused");
    else
      check(status[STATUS_COMMIT_PENDING] && !status[STATUS_COMMIT_REFUSED], $sformatf(
            "commit not pending, STATUS 0x%08h", status));
  endtask

  task automatic read_stat(int slot, output int value);
    logic [31:0] data;
    u_apb.read(REG_STATS + 12'(4 * slot), data);
    value = int'(data);
  endtask

  // ===========================================================================
  // Scene
  // ===========================================================================
  // one target a pixel, spread over the coarse range
  function automatic void default_scene(real ambient, real signal);
    int range;
    range = cfg.coarse_range();
    u_sensor.scene.clear_targets();
    for (int p = 0; p < NUM_PIXELS; p++) begin
      u_sensor.scene.ambient[p] = ambient;
      u_sensor.scene.cal[p]     = cfg.cal[p];
      u_sensor.scene.add_target(p, real'(range / 8 + ((p * 977) % (range * 3 / 4))), signal);
    end
    u_sensor.scene.spads        = 16;
    u_sensor.scene.dead_steps   = 64;
    u_sensor.scene.link_latency = LINK_LATENCY;
    u_sensor.scene.pulse_sigma  = 3.0;
    sensor_gate();
  endfunction

  function automatic void sensor_gate();
    u_sensor.scene.gate_steps = cfg.coarse_range() + cfg.dither_mask + cfg.ref_limit + cfg.cal_max();
    if (u_sensor.scene.gate_steps > TB_STAMP_RANGE) u_sensor.scene.gate_steps = TB_STAMP_RANGE;
    u_laser.ref_limit       = cfg.ref_limit;
    u_monitor.retire_cycles = cfg.retire_time;
  endfunction

  // short passes and a retire time that covers the gate
  function automatic void quick_cfg(int bin_count, int width, int shots);
    cfg.coarse_bins     = bin_count;
    cfg.coarse_width    = width;
    cfg.coarse_shots    = shots;
    cfg.fine_shots      = shots;
    cfg.fine_bins       = 32;
    cfg.fine_width      = (width >= 2) ? 3 : 1;
    cfg.num_windows     = NUM_ECHOES;
    cfg.ref_limit       = 128;
    cfg.ref_timeout     = 64;
    cfg.queue_threshold = 48;
    cfg.dump_coarse     = 1'b1;
    cfg.dump_fine       = 1'b1;
    cfg.retire_time     = cfg.retire_minimum(LINK_LATENCY);
    // 1 MHz, the highest shot rate of the requirements
    cfg.shot_period     = (cfg.retire_time / 2 > 450) ? cfg.retire_time / 2 : 450;
  endfunction

  // ===========================================================================
  // Reset and run
  // ===========================================================================
  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    u_laser.shots.delete();
    u_sensor.sent.delete();
    u_monitor.received.delete();
    fire_cycles.delete();
    fire_dithers.delete();
    rst_n <= 1'b1;
  endtask

  task automatic start_run(int count);
    u_apb.write(REG_GLB_DMA_BASE, DMA_BASE);
    u_apb.write(REG_GLB_ROWS, 32'(count));
    program_set(cfg);
    commit();
    u_apb.write(REG_CTRL, 32'(1 << CTRL_RUN_START));
  endtask

  task automatic wait_packets(int count);
    while (u_sink.packets < count) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // ===========================================================================
  // Model of the rows
  // ===========================================================================
  // strobe dropped, after the timeout or above the limit
  function automatic bit shot_invalid(int index);
    shot_t s;
    s = u_laser.shots[index];
    foreach (rows[r])
    if (rows[r].is_coarse(index) || rows[r].is_fine(index))
      return s.strobe_dropped || s.strobe_cycle + 1 > s.fire_cycle + rows[r].cfg.ref_timeout - 1
          || s.ref_delay > rows[r].cfg.ref_limit;
    return 1'b0;
  endfunction

  function automatic void build_rows();
    int first;
    rows.delete();
    first = 0;
    for (int r = 0; r < num_rows; r++) begin
      mlh_row     row;
      mlh_row_cfg c;
      c   = (commit_row >= 0 && r >= commit_row) ? cfg_next : cfg;
      row = new(r, c, NUM_PIXELS, first);
      rows.push_back(row);
      first += c.coarse_shots + c.fine_shots;
    end

    // valid shots, a strobe inside the timeout and below the limit
    foreach (u_laser.shots[i]) begin
      shot_t s;
      s = u_laser.shots[i];
      foreach (rows[r]) begin
        if ((rows[r].is_coarse(i) || rows[r].is_fine(i)) && shot_invalid(i)) begin
          if (rows[r].is_coarse(i)) rows[r].coarse_valid--;
          else rows[r].fine_valid--;
        end
        if (rows[r].is_coarse(i) && i == rows[r].first_shot + rows[r].cfg.coarse_shots - 1)
          rows[r].last_coarse_fire = s.fire_cycle;
        if (rows[r].is_fine(i) && i == rows[r].first_shot + rows[r].cfg.coarse_shots)
          rows[r].first_fine_fire = s.fire_cycle;
        if (rows[r].is_fine(i)) rows[r].last_fine_fire = s.fire_cycle;
      end
    end

    // events the block received
    foreach (u_sensor.sent[i]) begin
      event_t e;
      e = u_sensor.sent[i];
      if (e.lost || e.shot >= u_laser.shots.size() || shot_invalid(e.shot)) continue;
      foreach (rows[r])
      if (rows[r].is_coarse(e.shot) || rows[r].is_fine(e.shot))
        rows[r].bin_event(e, u_laser.shots[e.shot]);
    end
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  function automatic int dump_bin(longint addr);
    return int'({
      u_axi.mem.exists(addr + 1) ? u_axi.mem[addr+1] : 8'h00,
      u_axi.mem.exists(addr) ? u_axi.mem[addr] : 8'h00
    });
  endfunction

  function automatic longint bin_addr(int parity, bit fine, int pixel, int w, int i);
    longint base;
    int     bank;
    int     lpix;
    bank = pixel % 8;
    lpix = pixel / 8;
    base = longint'(DMA_BASE) + parity * 32'h40000 + (fine ? 32'h20000 : 0);
    return base + lpix * (fine ? 4096 : 8192) + w * 1024 + (i / 2) * 32 + (bank / 4) * 16
         + ((bank % 4) * 2 + (i % 2)) * 2;
  endfunction

  // the latest row of each parity owns the dump image of that parity
  function automatic bit owns_dump(int r);
    return r + 2 >= num_rows;
  endfunction

  function automatic void check_coarse_dump(mlh_row row);
    int bad;
    bad = 0;
    for (int p = 0; p < NUM_PIXELS; p++) begin
      for (int b = 0; b < row.cfg.coarse_bins; b++) begin
        int seen;
        seen = dump_bin(bin_addr(row.number % 2, 1'b0, p, 0, b));
        if (seen != row.coarse_hist[p][b]) begin
          bad++;
          if (bad <= 10)
            board.miss(row.number, p, $sformatf("coarse dump bin %0d", b), row.coarse_hist[p][b],
                       seen);
        end
      end
    end
    if (bad > 0) errors++;
  endfunction

  // Finds the start of every dumped fine window from the events of the pixel
  // and checks the whole window against bin mapping.
  function automatic void check_fine_dump(mlh_row row);
    int span;
    int fwid;
    span = row.cfg.fine_span();
    fwid = 1 << row.cfg.fine_width;
    for (int p = 0; p < NUM_PIXELS; p++) begin
      for (int w = 0; w < row.cfg.num_windows && w < NUM_ECHOES; w++) begin
        int dumped[64];
        int model[64];
        int first_bin;
        bit found;
        first_bin = -1;
        row.fine_found[p][w] = 1'b0;
        for (int i = 0; i < 64; i++) begin
          dumped[i] = (i < row.cfg.fine_bins) ? dump_bin(bin_addr(row.number % 2, 1'b1, p, w, i)) :
              0;
          if (dumped[i] != 0 && first_bin < 0) first_bin = i;
        end
        if (first_bin < 0) continue;
        // a start of the zoom placement rule is tried first, because a
        // window with few counts matches several starts
        found = 1'b0;
        for (int pass = 0; pass < 2 && !found; pass++)
        foreach (row.fine_events[p][k]) begin
          for (int o = 0; o < fwid && !found; o++) begin
            int s;
            int cw;
            s  = row.fine_events[p][k] - first_bin * fwid - o;
            cw = row.cfg.coarse_step();
            if (s < 0 || s + span > row.cfg.coarse_range()) continue;
            if (pass == 0 && ((s + span / 2 - cw / 2) % cw) != 0) continue;
            row.fine_hist(p, s, model);
            if (model == dumped) begin
              found = 1'b1;
              row.fine_start[p][w] = s;
              row.fine_found[p][w] = 1'b1;
            end
          end
          if (found) break;
        end
        if (!found) begin
          errors++;
          board.miss(row.number, p, $sformatf("fine dump window %0d, no start binning the events", w
                     ), 1, 0);
        end
      end
    end
  endfunction

  task automatic check_stats();
    int shots;
    int binned;
    int oow;
    int orphans;
    int discards;
    int late;
    int received;
    int overruns;
    read_stat(STAT_SHOTS, shots);
    read_stat(STAT_BINNED, binned);
    read_stat(STAT_OUT_OF_WINDOW, oow);
    read_stat(STAT_ORPHANS, orphans);
    read_stat(STAT_DISCARDS, discards);
    read_stat(STAT_LATE_EVENTS, late);
    check(shots == u_laser.shots.size(), $sformatf(
          "STATS SHOTS %0d, %0d fired", shots, u_laser.shots.size()));
    received = 0;
    foreach (u_sensor.sent[i]) received += !u_sensor.sent[i].lost;
    begin
      int invalid_events;
      int invalid_shots;
      read_stat(76, invalid_events);
      read_stat(STAT_INVALID_SHOTS, invalid_shots);
      overruns = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        int value;
        read_stat(8 * port + 6, value);
        overruns += value;
      end
      $display(
          "%s: statistics shots %0d binned %0d out of window %0d orphans %0d discards %0d late %0d invalid shots %0d invalid events %0d overruns %0d",
          test_name, shots, binned, oow, orphans, discards, late, invalid_shots, invalid_events,
          overruns);
    end
    if (expect_clean) begin
      check(binned + oow == received, $sformatf(
            "binned %0d + out of window %0d, %0d events received", binned, oow, received));
      check(orphans == 0 && discards == 0 && late == 0 && overruns == 0, $sformatf(
            "orphans %0d, discards %0d, late %0d, overruns %0d on clean traffic",
            orphans,
            discards,
            late,
            overruns
            ));
    end
  endtask

  // dump of histograms and echoes for the floating-point model
  function automatic string write_accuracy_file(mlh_row row, int packet);
    string name;
    int    fd;
    int    first;
    name = $sformatf("build/dv_dumps/%s_row%0d.txt", test_name, row.number);
    void'($system("mkdir -p build/dv_dumps"));
    fd = $fopen(name, "w");
    $fdisplay(fd, "ambient_min %0d", row.cfg.ambient_min_bins);
    $fdisplay(fd, "taps %0d %0d %0d %0d %0d %0d %0d %0d", row.cfg.taps[0], row.cfg.taps[1],
              row.cfg.taps[2], row.cfg.taps[3], row.cfg.taps[4], row.cfg.taps[5], row.cfg.taps[6],
              row.cfg.taps[7]);
    $fdisplay(fd, "cfg %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", row.cfg.coarse_bins,
              row.cfg.coarse_width, row.cfg.fine_bins, row.cfg.fine_width, row.coarse_valid,
              row.fine_valid, row.cfg.coarse_spads_log2, row.cfg.fine_spads_log2,
              row.cfg.coarse_dead_span, row.cfg.fine_dead_span, row.cfg.num_taps,
              row.cfg.interp_parabola, NUM_PIXELS);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      string line;
      line = $sformatf("coarse %0d", p);
      for (int b = 0; b < row.cfg.coarse_bins; b++)
      line = {line, $sformatf(" %0d", row.coarse_hist[p][b])};
      $fdisplay(fd, "%s", line);
      for (int w = 0; w < 4; w++) begin
        int h[64];
        if (!row.fine_found[p][w]) continue;
        row.fine_hist(p, row.fine_start[p][w], h);
        line = $sformatf("fine %0d %0d %0d", p, w, row.fine_start[p][w]);
        for (int i = 0; i < row.cfg.fine_bins; i++) line = {line, $sformatf(" %0d", h[i])};
        $fdisplay(fd, "%s", line);
      end
      foreach (u_sensor.scene.targets[p][k])
      $fdisplay(
          fd,
          "target %0d %f %f %f",
          p,
          u_sensor.scene.targets[p][k].time_steps,
          u_sensor.scene.targets[p][k].signal,
          u_sensor.scene.ambient[p]
      );
    end
    first = u_sink.packet_start[packet];
    for (int p = 0; p < NUM_PIXELS; p++) begin
      logic [127:0] b0;
      logic [127:0] b1;
      b0 = u_sink.beats[first+1+2*p];
      b1 = u_sink.beats[first+2+2*p];
      $fdisplay(fd, "pixel %0d %0d %0d", p, b1[127:112], b1[111:104]);
      for (int s = 0; s < int'(b0[120:118]) && s < 4; s++) begin
        echo_t e;
        e = echo_of((s < 2) ? b0[52*s+:52] : b1[52*(s-2)+:52]);
        $fdisplay(fd, "echo %0d %0d %0d %0d %0d %0d %0d %0d %0d", p, s, e.range_mm, e.intensity,
                  e.width, e.confidence, e.at_edge, e.clamped, e.saturated);
      end
    end
    $fclose(fd);
    return name;
  endfunction

  task automatic check_rows();
    build_rows();
    check(u_sink.packets == num_rows, $sformatf(
          "%0d packets on the stream, %0d rows run", u_sink.packets, num_rows));
    for (int r = 0; r < num_rows && r < u_sink.packets; r++) begin
      int first;
      int count;
      first = u_sink.packet_start[r];
      count = ((r + 1 < u_sink.packet_start.size()) ? u_sink.packet_start[r + 1] : u_sink.beats.size()) - first;
      board.check_packet(rows[r], u_sink.beats, u_sink.lasts, first, count);
      if (check_dumps && owns_dump(r) && rows[r].cfg.dump_coarse) check_coarse_dump(rows[r]);
      if (check_dumps && owns_dump(r) && rows[r].cfg.dump_fine) check_fine_dump(rows[r]);
    end
    begin
      int received;
      int windows;
      int echoes;
      received = 0;
      windows  = 0;
      echoes   = 0;
      foreach (u_sensor.sent[i]) received += !u_sensor.sent[i].lost;
      foreach (rows[r])
      foreach (rows[r].fine_found[p])
      foreach (rows[r].fine_found[p][w]) windows += rows[r].fine_found[p][w];
      for (int r = 0; r < u_sink.packets; r++)
      for (int p = 0; p < NUM_PIXELS; p++) echoes += record_beat(r, p, 0) [120:118];
      $display(
          "%s: %0d shots, %0d events received, %0d packets, %0d beats, %0d fine windows found, %0d echoes",
          test_name, u_laser.shots.size(), received, u_sink.packets, u_sink.beats.size(), windows,
          echoes);
    end
    sample_records();
    check(board.mismatches == 0, $sformatf("%0d record mismatches", board.mismatches));
    check(u_monitor.contract_errors == 0 || !u_monitor.check_contract, "sensor contract broken");
    check(u_sink.protocol_errors == 0, "stream protocol errors");
    check(u_axi.protocol_errors == 0, "AXI protocol errors");
    check_stats();
  endtask

  // ===========================================================================
  // Measurements
  // ===========================================================================
  function automatic void measure(string name, real value, string unit, real target, bit below);
    bit met;
    met = below ? (value <= target) : (value >= target);
    $display("MEASURE %s %0.3f %s target %0.3f %s", name, value, unit, target,
             met ? "met" : "missed");
  endfunction

  function automatic void measure_latency(int r);
    real zoom_us;
    real row_us;
    int  last;
    // zoom decision seen as the first fine fire, which follows the pass start
    // by one cycle, so the figure is at most two cycles long
    zoom_us = real'(rows[r].first_fine_fire - rows[r].last_coarse_fire) * CLK_PERIOD_NS / 1000.0;
    last    = ((r + 1 < u_sink.packet_start.size()) ? u_sink.packet_start[r + 1] : u_sink.beats.size()) - 1;
    row_us = real'(u_sink.beat_cycle[last] - rows[r].last_fine_fire) * CLK_PERIOD_NS / 1000.0;
    measure($sformatf("%s_zoom_latency", test_name), zoom_us, "us", 12.0, 1'b1);
    measure($sformatf("%s_row_latency", test_name), row_us, "us", 15.0, 1'b1);
  endfunction

  task automatic measure_accuracy(int r, bit only_measure);
    string name;
    int    code;
    name = write_accuracy_file(rows[r], r);
    code = $system(
        $sformatf(
            "python3 dv/model/accuracy.py %s--name %s_accuracy %s",
            only_measure ? "--measure " : "",
            test_name,
            name
        )
    );
    check(code == 0, $sformatf("floating-point model exit code %0d on %s", code, name));
  endtask

  // ===========================================================================
  // Cover points
  // ===========================================================================
  covergroup record_cg with function sample (
      int echoes, bit at_edge, bit clamped, logic [7:0] flags
  );
    cp_echoes: coverpoint echoes {bins count[] = {[0 : 4]};}
    cp_edge: coverpoint at_edge;
    cp_clamped: coverpoint clamped;
    cp_no_denom: coverpoint flags[FLAG_NO_DENOM];
    cp_fallback: coverpoint flags[FLAG_FALLBACK];
    cp_saturated: coverpoint flags[FLAG_SATURATED];
    cp_discarded: coverpoint flags[FLAG_DISCARDED];
    cp_overrun: coverpoint flags[FLAG_OVERRUN];
    cp_link_err: coverpoint flags[FLAG_LINK_ERR];
    cp_truncated: coverpoint flags[FLAG_TRUNCATED];
  endgroup

  record_cg record_cover = new();

  function automatic void sample_records();
    for (int r = 0; r < u_sink.packets; r++) begin
      for (int p = 0; p < NUM_PIXELS; p++) begin
        logic  [127:0] b0;
        echo_t         e;
        b0 = record_beat(r, p, 0);
        e  = echo_of(b0[51:0]);
        record_cover.sample(int'(b0[120:118]), e.at_edge, e.clamped, record_beat(r, p, 1
                            ) [111:104]);
      end
    end
  endfunction

  // ===========================================================================
  // Record helpers
  // ===========================================================================
  function automatic int packet_beats(int packet);
    return ((packet + 1 < u_sink.packet_start.size()) ? u_sink.packet_start[packet + 1]
            : u_sink.beats.size()) - u_sink.packet_start[packet];
  endfunction

  function automatic int error_records(int packet, int source, int code);
    int first;
    int n;
    n = 0;
    if (packet >= u_sink.packet_start.size()) return 0;
    first = u_sink.packet_start[packet];
    for (int i = first + 1 + 2 * NUM_PIXELS; i < first + packet_beats(packet) - 1; i++)
    if (u_sink.beats[i][127:124] == BEAT_ERROR && u_sink.beats[i][123:120] == 4'(source)
          && (code < 0 || u_sink.beats[i][119:112] == 8'(code)))
      n++;
    return n;
  endfunction

  function automatic logic [7:0] pixel_flags(int packet, int pixel);
    return u_sink.beats[u_sink.packet_start[packet]+2+2*pixel][111:104];
  endfunction

  function automatic logic [127:0] record_beat(int packet, int pixel, int beat);
    return u_sink.beats[u_sink.packet_start[packet]+1+2*pixel+beat];
  endfunction

  // ===========================================================================
  // Fine-pass seeds of the lanes
  // ===========================================================================
`ifdef MLH_TEST_DR16
  // corrected bins of every fine item, taken at the pile-up outputs
  typedef struct {
    int                  bank;
    mlh_pkg::cbin_item_t item;
  } lane_probe_t;

  lane_probe_t lane_probes[$];

  for (genvar bank = 0; bank < 8; bank++) begin : g_lane_probe
    always @(posedge clk) begin
      if (rst_n && dut.g_lane[bank].u_pileup.o_valid && dut.g_lane[bank].u_pileup.i_ready
          && dut.g_lane[bank].u_pileup.o_item.ctx.pass == mlh_pkg::PASS_FINE)
        lane_probes.push_back('{bank, dut.g_lane[bank].u_pileup.o_item});
    end
  end

  // reciprocal as the pile-up section defines it
  function automatic void spec_recip(input longint x, output longint q, output int l);
    longint xn;
    if (x == 0) x = 1;
    l  = 0;
    xn = x;
    while (xn < 32768) begin
      xn = xn << 1;
      l++;
    end
    q = ((64'd1 << 37) + xn - 1) / xn;
  endfunction

  // coarse events of a pixel before step t, linear inside a coarse bin
  function automatic longint coarse_before(mlh_row row, int pixel, int t);
    int     cs;
    int     k;
    int     r;
    longint total;
    cs    = 4 + row.cfg.coarse_width;
    k     = t >> cs;
    r     = t - (k << cs);
    total = 0;
    for (int j = 0; j < k; j++) total += row.coarse_hist[pixel][j];
    if (r > 0) total += (longint'(row.coarse_hist[pixel][k]) * r) >> cs;
    return total;
  endfunction

  // Every fine bin against the corrected value of the pile-up section, from
  // the row model's histograms and the placed window starts.
  function automatic void check_fine_correction(mlh_row row);
    longint d;
    longint c;
    longint spads;
    longint q;
    int     l;
    longint rho;
    int     bad;
    int     total_bins;
    int     seeded;
    int     leaving;
    int     fw;
    int     x;
    d     = row.fine_valid;
    c     = row.coarse_valid;
    spads = d << row.cfg.fine_spads_log2;
    fw    = row.cfg.fine_width;
    x     = row.cfg.fine_dead_span << fw;
    spec_recip(c, q, l);
    rho        = (d * q) >> (21 - l);
    bad        = 0;
    total_bins = 0;
    seeded     = 0;
    leaving    = 0;
    foreach (lane_probes[k]) begin
      mlh_pkg::cbin_item_t item;
      mlh_pkg::zoom_pixel_t zoom;
      int pixel;
      int start;
      int hist[64];
      item  = lane_probes[k].item;
      pixel = 8 * item.lpix + lane_probes[k].bank;
      zoom  = dut.zoom_table[item.ctx.parity][lane_probes[k].bank][item.lpix];
      if (!zoom.windows[item.window].valid) continue;
      start = zoom.windows[item.window].start;
      row.fine_hist(pixel, start, hist);
      for (int b = 0; b < 2; b++) begin
        int     i;
        int     u;
        longint dead;
        longint e;
        longint sigma;
        longint live;
        longint ql;
        int     ll;
        longint expected;
        i = 2 * item.word + b;
        if (i >= row.cfg.fine_bins) continue;
        dead = 0;
        for (int j = 0; j < i; j++)
        if (row.cfg.fine_dead_span == 0 || j >= i - row.cfg.fine_dead_span) dead += hist[j];
        u = start + (i << fw) - x;
        if (u < 0) u = 0;
        if (u > start) u = start;
        e = coarse_before(row, pixel, start) - coarse_before(row, pixel, u);
        if (e > 0) seeded++;
        if (e != coarse_before(
                row, pixel, start
            ) - coarse_before(
                row, pixel, (start - x < 0) ? 0 : start - x
            ))
          leaving++;
        sigma = (e * rho + 32768) >> 16;
        if (sigma > (1 << 24) - 1) sigma = (1 << 24) - 1;
        live = spads - dead - sigma;
        if (live < 1) live = 1;
        spec_recip(live, ql, ll);
        expected = (longint'(hist[i]) * spads * ql) >> (29 - ll);
        if (expected > (1 << 28) - 1) expected = (1 << 28) - 1;
        total_bins++;
        if (expected != longint'(item.cbins[b])) begin
          bad++;
          if (bad <= 10)
            board.miss(row.number, pixel, $sformatf("window %0d corrected bin %0d", item.window, i),
                       expected, item.cbins[b]);
        end
      end
    end
    $display(
        "%s: %0d fine bins checked, %0d with a coarse seed, %0d with a seed that has left in part",
        test_name, total_bins, seeded, leaving);
    check(bad == 0, $sformatf("%0d corrected fine bins differ", bad));
    check(seeded > 0 && leaving > 0, "no fine bin has a coarse seed that leaves the dead span");
  endfunction
`endif

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic run_rows(int count);
    num_rows = count;
    start_run(count);
    wait_packets(count);
    check_rows();
  endtask

  task automatic first_access_after_reset();
    // setup phase in the last reset cycle, access phase from the first cycle after
    logic [31:0] id;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    fork
      begin
        repeat (2) @(posedge clk);
        rst_n <= 1'b1;
      end
      u_apb.read(REG_ID, id);
    join
    check(id == ID_VALUE, $sformatf("ID read in the first cycle after reset 0x%08h", id));
  endtask

  initial begin
    rst_n = 1'b0;
    u_watchdog.limit = 400_000;
    u_sensor.enable = 1'b1;
    repeat (1) @(posedge clk);
    wait (cfg != null);

`ifdef MLH_TEST_ROW
    test_name = "top_row";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    apply_reset(8);
    repeat (4) @(posedge clk);
    run_rows(1);
    measure_latency(0);
`elsif MLH_TEST_ROWS_OVERLAP
    test_name = "top_rows_overlap";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    apply_reset(8);
    run_rows(3);
`elsif MLH_TEST_STALL
    test_name = "top_stall";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    u_sink.stall_percent   = 25;
    u_axi.aw_ready_percent = 70;
    u_axi.w_ready_percent  = 70;
    apply_reset(8);
    run_rows(2);
`elsif MLH_TEST_HITS
    // burst of one event a step, so consecutive events share coarse bins
    test_name = "top_hits";
    quick_cfg(128, 0, 16);
    default_scene(0.0002, 1.0);
    u_sensor.scene.burst_pixel = 3;
    u_sensor.scene.burst_start = 700;
    u_sensor.scene.burst_every = 1;
    cfg.shot_period = cfg.retire_time;
    apply_reset(8);
    run_rows(1);
`elsif MLH_TEST_DITHER_EDGES
    // targets at the window ends, so dither moves events across them
    test_name = "top_dither_edges";
    quick_cfg(128, 0, 16);
    default_scene(0.0010, 0.0);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      u_sensor.scene.targets[p].delete();
      u_sensor.scene.add_target(p, (p % 2) ? 2.0 : real'(cfg.coarse_range() - 3), 4.0);
    end
    apply_reset(8);
    run_rows(1);
`elsif MLH_TEST_EDGE_BINS
    test_name = "top_edge_bins";
    quick_cfg(128, 0, 16);
    default_scene(0.0002, 0.0);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      u_sensor.scene.targets[p].delete();
      u_sensor.scene.add_target(p, (p % 2) ? 8.0 : real'(cfg.coarse_range() - 8), 6.0);
    end
    apply_reset(8);
    run_rows(1);
`elsif MLH_TEST_SATURATE
    // 64 events a shot in one 8 ns bin reach 4,095 within the pass
    test_name = "top_saturate";
    quick_cfg(128, 3, 72);
    default_scene(0.0001, 1.0);
    u_sensor.scene.burst_pixel = 5;
    u_sensor.scene.burst_start = 2048;
    u_sensor.scene.burst_every = 1;
    cfg.shot_period = cfg.retire_time;
    apply_reset(8);
    run_rows(1);
`elsif MLH_TEST_SHADOW
    // commit lands while the first row fires, the second row takes it
    test_name = "top_shadow";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    cfg_next            = cfg.copy();
    cfg_next.fine_width = 0;
    cfg_next.taps       = '{1, 3, 1, 0, 0, 0, 0, 0};
    for (int p = 0; p < NUM_PIXELS; p++) cfg_next.cal[p] = p % 5;
    for (int i = 0; i < 64; i++) cfg_next.walk[i] = 8 * i;
    apply_reset(8);
    num_rows = 2;
    start_run(2);
    while (u_laser.shots.size() < 8) @(posedge clk);
    program_set(cfg_next);
    commit();
    begin
      logic [31:0] row;
      wait_packets(2);
      u_apb.read(REG_COMMIT_ROW, row);
      commit_row = int'(row[15:0]);
      check(commit_row == 1, $sformatf("commit taken by row %0d, row 1 expected", commit_row));
    end
    check_rows();
`elsif MLH_TEST_ALL_OVERFLOW
    // threshold 0 refuses every pixel-shot, so every record is empty
    test_name = "top_all_overflow";
    quick_cfg(128, 0, 16);
    cfg.queue_threshold = 0;
    cfg.shot_period     = cfg.retire_time;
    default_scene(0.0004, 10.0);
    expect_clean = 1'b0;
    check_dumps  = 1'b0;
    apply_reset(8);
    run_rows(1);
    begin
      for (int p = 0; p < NUM_PIXELS; p++) begin
        logic [127:0] b0;
        logic [127:0] b1;
        b0 = u_sink.beats[1+2*p];
        b1 = u_sink.beats[2+2*p];
        check(b0[120:118] == 0, $sformatf("pixel %0d reports echoes with every shot discarded", p));
        check(b1[104+FLAG_NO_DENOM] && b1[104+FLAG_DISCARDED], $sformatf(
              "pixel %0d flags 0x%02h, no_denom and discarded expected", p, b1[111:104]));
      end
    end
`elsif MLH_TEST_RESET_MID
    test_name = "top_reset_mid";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    apply_reset(8);
    start_run(1);
    while (u_laser.shots.size() < 6) @(posedge clk);
    first_access_after_reset();
    u_sink.beats.delete();
    u_sink.lasts.delete();
    u_sink.beat_cycle.delete();
    u_sink.packet_start.delete();
    u_sink.packets = 0;
    u_laser.shots.delete();
    u_sensor.sent.delete();
    fire_cycles.delete();
    run_rows(1);
`elsif MLH_TEST_APB_FIRST
    test_name = "top_apb_first";
    first_access_after_reset();
    u_apb.read_check(REG_BUILD, {8'd0, 8'd96, 1'b0, 3'(NUM_ECHOES), 4'(NUM_PORTS), 8'(NUM_PIXELS)});
    u_apb.read_check(REG_ROW_TIMING, 32'h04000708);
`elsif MLH_TEST_DR01
    // longest legal coarse range, largest dither and reference delay, echoes
    // and a burst in the last coarse bin
    test_name = "top_dr01_retire";
    quick_cfg(128, 3, 16);
    cfg.coarse_bins = 246;
    cfg.ref_limit   = 1024;
    cfg.retire_time = cfg.retire_minimum(LINK_LATENCY);
    cfg.shot_period = cfg.retire_time / 4;
    default_scene(0.0002, 0.0);
    for (int p = 0; p < NUM_PIXELS; p++)
    u_sensor.scene.add_target(p, real'(cfg.coarse_range() - 40), 3.0);
    u_sensor.scene.burst_pixel = 2;
    u_sensor.scene.burst_start = cfg.coarse_range() - 70;
    u_sensor.scene.burst_every = 1;
    cfg.shot_period = cfg.retire_time;
    u_laser.force_ref = 1024;
    sensor_gate();
    apply_reset(8);
    run_rows(1);
    begin
      mlh_row_cfg bad;
      logic [31:0] rules;
      bad = cfg.copy();
      bad.coarse_bins = 512;
      program_set(bad);
      commit(1'b1);
      u_apb.read(REG_COMMIT_RULES, rules);
      check(rules == 32'(bad.rules(NUM_ECHOES)), $sformatf(
            "COMMIT_RULES 0x%03h, rules 0x%03h broken", rules, bad.rules(NUM_ECHOES)));
    end
`elsif MLH_TEST_DR02
    // out-of-window traffic in C(r+1) while R(r) is read out
    test_name = "top_dr02_halves";
    quick_cfg(128, 0, 16);
    default_scene(0.0015, 3.0);
    apply_reset(8);
    run_rows(3);
`elsif MLH_TEST_DR03
    // flat-topped return and eight strong returns with the widest template
    test_name = "top_dr03_suppression";
    quick_cfg(128, 0, 16);
    cfg.num_taps         = 8;
    cfg.taps             = '{1, 1, 1, 1, 1, 1, 1, 1};
    cfg.ambient_min_bins = 65;
    default_scene(0.0004, 0.0);
    for (int k = 0; k < 12; k++) u_sensor.scene.add_target(1, 600.0 + 4.0 * k, 1.0);
    for (int k = 0; k < 8; k++) u_sensor.scene.add_target(2, 100.0 + 250.0 * k, 6.0);
    apply_reset(8);
    run_rows(1);
    check(pixel_flags(0, 2) [FLAG_FALLBACK], "pixel with eight returns has no ambient fallback");
    check(record_beat(0, 1, 1) [127:112] < 16'h0100, "flat-topped return gives a large ambient");
`elsif MLH_TEST_DR05
    // invalid shot and stray strobe in C(r+1) while R(r) is sent
    test_name = "top_dr05_error_rows";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    u_laser.drop_strobe.push_back(32 + 3);
    expect_clean = 1'b0;
    u_monitor.check_contract = 1'b0;
    apply_reset(8);
    run_rows(2);
    check(error_records(0, 2, 1) == 0, "invalid shot of row 1 reported in row 0");
    check(error_records(1, 2, 1) == 1, $sformatf(
          "%0d invalid-shot records in row 1, 1 expected", error_records(1, 2, 1)));
`elsif MLH_TEST_DR06
    test_name = "top_dr06_shadow";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    cfg_next            = cfg.copy();
    cfg_next.fine_width = 0;
    cfg_next.taps       = '{1, 3, 1, 0, 0, 0, 0, 0};
    for (int p = 0; p < NUM_PIXELS; p++) cfg_next.cal[p] = (p % 5) - 2;
    for (int i = 0; i < 64; i++) cfg_next.walk[i] = 4 * i;
    apply_reset(8);
    num_rows = 3;
    start_run(3);
    while (u_laser.shots.size() < 24) @(posedge clk);
    program_set(cfg_next);
    commit();
    begin
      logic [31:0] row;
      wait_packets(3);
      u_apb.read(REG_COMMIT_ROW, row);
      commit_row = int'(row[15:0]);
      check(commit_row == 1, $sformatf("commit taken by row %0d, row 1 expected", commit_row));
    end
    check_rows();
`elsif MLH_TEST_DR07
    // port 1 down and relocked inside the coarse pass
    test_name = "top_dr07_port_down";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    expect_clean = 1'b0;
    u_monitor.check_contract = 1'b0;
    apply_reset(8);
    start_run(1);
    num_rows = 1;
    while (u_laser.shots.size() < 5) @(posedge clk);
    u_sensor.inject(1, INJ_DOWN, 300);
    wait_packets(1);
    begin
      int down;
      int down_shots;
      read_stat(8 * 1 + 3, down);
      read_stat(8 * 1 + 7, down_shots);
      check(down == 1, $sformatf("P_DOWN of port 1 is %0d", down));
      check(down_shots > 0, "no down shot counted on port 1");
      check(error_records(0, 1, 1) == 1 && error_records(0, 1, 2) == 1,
            "port down and relock records missing in the row");
      for (int p = 16; p < 32; p++)
      check(pixel_flags(0, p) [FLAG_LINK_ERR], $sformatf(
            "pixel %0d of the down port has no link flag", p));
      for (int p = 0; p < 16; p++)
      check(!pixel_flags(0, p) [FLAG_LINK_ERR], $sformatf(
            "pixel %0d of a live port has a link flag", p));
    end
    build_rows();
    board.check_packet(rows[0], u_sink.beats, u_sink.lasts, 0, packet_beats(0));
`elsif MLH_TEST_DR08
    // error responses on the first outstanding burst and in mid-dump
    test_name = "top_dr08_dma_error";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    u_axi.inject(0, 2'b10);
    u_axi.inject(40, 2'b11);
    u_axi.aw_ready_percent = 50;
    u_axi.b_delay_max      = 30;
    apply_reset(8);
    num_rows = 3;
    start_run(3);
    wait_packets(3);
    build_rows();
    for (int r = 0; r < 3; r++)
    board.check_packet(rows[r], u_sink.beats, u_sink.lasts, u_sink.packet_start[r], packet_beats(r
                       ));
    // each DMA record names the burst ID, whose bit 0 is the row parity
    check(error_records(0, 8, -1) >= 1, "no DMA error record in row 0");
    for (int r = 0; r < 3; r++) begin
      int first;
      first = u_sink.packet_start[r];
      for (int i = first + 1 + 2 * NUM_PIXELS; i < first + packet_beats(r) - 1; i++)
      if (u_sink.beats[i][123:120] == 4'd8)
        check(u_sink.beats[i][96] == r[0], $sformatf(
              "DMA record of ID %0d in row %0d", u_sink.beats[i][103:96], r));
    end
    check(error_records(2, 8, -1) == 0 || u_axi.bursts[40].id[0] == 1'b0,
          "DMA error record in row 2");
    check_coarse_dump(rows[2]);
    check_fine_dump(rows[2]);
    begin
      logic [31:0] status;
      u_apb.read(REG_IRQ_STATUS, status);
      check(status[6], "DMA_ERROR interrupt status not set");
    end
    check(u_axi.protocol_errors == 0, "AXI protocol errors");
`elsif MLH_TEST_DR08_NEXT_ROW
    // The error response of row 0's last fine burst is held until row 2, the
    // next row of parity 0, has three coarse bursts issued. Only row 0 stops,
    // so row 2's dump completes, and its record names row 0.
    test_name = "top_dr08_next_row";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    begin
      int row_bursts;
      int coarse_bursts;
      int fine_bursts;
      int last_fine;
      int dma_errors;
      int first;
      int found;
      // bursts of 16 beats, two beats a word, words of every local pixel
      coarse_bursts = (NUM_PIXELS / 8) * ((cfg.coarse_bins / 2) * 2 / 16);
      fine_bursts   = (NUM_PIXELS / 8) * cfg.num_windows * ((cfg.fine_bins / 2) * 2 / 16);
      row_bursts    = coarse_bursts + fine_bursts;
      last_fine     = row_bursts - 1;
      u_axi.inject(last_fine, 2'b10);
      u_axi.hold_index    = last_fine;
      u_axi.release_id    = 4'b0100;  // row 2 coarse: row bit 1 set, coarse, parity 0
      u_axi.release_count = 3;
      apply_reset(8);
      num_rows = 3;
      start_run(3);
      wait_packets(3);
      check(u_axi.bursts[last_fine].id == 4'b0010, $sformatf(
            "held burst %0d has ID %0d, row 0 fine expected", last_fine, u_axi.bursts[last_fine].id));
      found = -1;
      foreach (u_axi.bursts[i]) if (found < 0 && u_axi.bursts[i].id == 4'b0100) found = i;
      check(found >= 0 && u_axi.bursts[last_fine].b_cycle > u_axi.bursts[found].aw_cycle,
            "the error response did not return after row 2 started its dump");
      build_rows();
      for (int r = 0; r < 3; r++)
      board.check_packet(rows[r], u_sink.beats, u_sink.lasts, u_sink.packet_start[r],
                         packet_beats(r));
      check_coarse_dump(rows[2]);
      check_fine_dump(rows[2]);
      check(error_records(0, 8, -1) == 0 && error_records(1, 8, -1) == 0,
            "DMA error record in row 0 or row 1");
      check(error_records(2, 8, 2) == 1, $sformatf(
            "%0d SLVERR records in row 2, one expected", error_records(2, 8, 2)));
      first = u_sink.packet_start[2];
      for (int i = first + 1 + 2 * NUM_PIXELS; i < first + packet_beats(2) - 1; i++)
      if (u_sink.beats[i][123:120] == 4'd8)
        check(u_sink.beats[i][95:64] == 32'd0 && u_sink.beats[i][103:96] == 8'h02, $sformatf(
              "DMA record names row %0d ID %0d, row 0 ID 2 expected", u_sink.beats[i][95:64],
              u_sink.beats[i][103:96]));
      read_stat(STAT_DMA_ERRORS, dma_errors);
      check(dma_errors == 1, $sformatf("DMA_ERRORS %0d", dma_errors));
    end
    check(u_axi.protocol_errors == 0, "AXI protocol errors");
`elsif MLH_TEST_STRAYS
    // Twenty stray strobes back to back before the run wait for row 0's packet.
    // The queue of parity 0 holds 16, and every other one is counted lost.
    test_name = "top_err_strays";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    expect_clean = 1'b1;
    u_monitor.check_contract = 1'b0;
    apply_reset(8);
    repeat (20) @(posedge clk);
    for (int k = 0; k < 20; k++) u_laser.stray_cycle.push_back(u_laser.cycle + 4 + k);
    repeat (60) @(posedge clk);
    run_rows(1);
    begin
      int          strays;
      int          dropped;
      logic [127:0] trailer;
      logic [31:0] status;
      read_stat(STAT_STRAY_STROBES, strays);
      read_stat(74, dropped);  // ERR_DROPPED
      trailer = u_sink.beats[u_sink.packet_start[0]+packet_beats(0)-1];
      check(strays == 20, $sformatf("STRAY_STROBES %0d, 20 sent", strays));
      check(error_records(0, 2, 2) == 16, $sformatf(
            "%0d stray records in row 0, 16 expected", error_records(0, 2, 2)));
      check(int'(trailer[91:76]) == 4 && dropped == 4, $sformatf(
            "trailer lost count %0d and ERR_DROPPED %0d, 4 expected", trailer[91:76], dropped));
      check(error_records(0, 2, 2) + int'(trailer[91:76]) == strays,
            "stray strobes neither sent nor counted lost");
      u_apb.read(REG_IRQ_STATUS, status);
      check(status[5], "ERR_OVERFLOW interrupt status not set");
    end
`elsif MLH_TEST_DR09
    // one fault of each class on each half, counted once in its class
    test_name = "top_dr09_link_classes";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    expect_clean = 1'b0;
    u_monitor.check_contract = 1'b0;
    apply_reset(8);
    start_run(1);
    num_rows = 1;
    while (u_laser.shots.size() < 3) @(posedge clk);
    u_sensor.inject(0, INJ_SINGLE_HI);
    u_sensor.inject(0, INJ_SINGLE_LO);
    u_sensor.inject(0, INJ_SLIP);
    u_sensor.inject(0, INJ_MULTI);
    wait_packets(1);
    begin
      int single;
      int multi;
      int slip;
      read_stat(0, single);
      read_stat(1, multi);
      read_stat(2, slip);
      check(single == 3 && multi == 0 && slip == 1, $sformatf(
            "port 0 counts single %0d multi %0d slip %0d, 3 0 1 injected", single, multi, slip));
    end
    // PRBS mode, one single-bit and one multi-bit word
    u_apb.write(REG_GLB_LINK, 32'h0020_0801);
    u_sensor.prbs_mode = 1'b1;
    repeat (50) @(posedge clk);
    u_sensor.inject(0, INJ_SINGLE_HI);
    repeat (20) @(posedge clk);
    u_sensor.inject(0, INJ_MULTI);
    repeat (50) @(posedge clk);
    begin
      int single;
      int multi;
      read_stat(4, single);
      read_stat(5, multi);
      check(single == 1 && multi == 1, $sformatf(
            "PRBS counts single %0d multi %0d, 1 and 1 injected", single, multi));
    end
`elsif MLH_TEST_DR12
    test_name = "top_dr12_spads16";
    quick_cfg(128, 0, 16);
    cfg.coarse_spads_log2 = 4;
    cfg.fine_spads_log2   = 4;
    cfg.shot_period       = cfg.retire_time;
    default_scene(0.0030, 1.5);
    apply_reset(8);
    run_rows(1);
    measure_accuracy(0, 1'b0);
`elsif MLH_TEST_DR13
    // a 64-event burst every shot for 1,024 shots stays inside the field
    test_name = "top_dr13_intensity";
    quick_cfg(128, 0, 1024);
    cfg.coarse_spads_log2 = 4;
    cfg.fine_spads_log2 = 4;
    cfg.dump_coarse = 1'b0;
    cfg.dump_fine = 1'b0;
    default_scene(0.0, 0.0);
    u_sensor.scene.burst_pixel = 6;
    u_sensor.scene.burst_start = 1000;
    u_sensor.scene.burst_every = 1;
    cfg.shot_period = 200;
    u_watchdog.limit = 2_000_000;
    apply_reset(8);
    run_rows(1);
    begin
      logic  [127:0] b0;
      echo_t         e;
      b0 = record_beat(0, 6, 0);
      e  = echo_of(b0[51:0]);
      check(b0[120:118] >= 1, "burst pixel reports no echo");
      check(e.saturated == (e.intensity == 65535), $sformatf(
            "burst intensity %0d, saturated %0d", e.intensity, e.saturated));
      check(e.intensity >= 64 * 64, $sformatf(
            "burst intensity %0d below 64 counts a shot", e.intensity));
    end
`elsif MLH_TEST_DR14
    // echo in the first fine bin with the largest walk entry clamps at zero
    test_name = "top_dr14_clamp";
    quick_cfg(128, 0, 16);
    cfg.interp_parabola = 1'b1;
    for (int i = 0; i < 64; i++) cfg.walk[i] = 32767;
    default_scene(0.0002, 0.0);
    for (int p = 0; p < NUM_PIXELS; p++) u_sensor.scene.add_target(p, 1.0, 8.0);
    apply_reset(8);
    run_rows(1);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      echo_t e;
      e = echo_of(record_beat(0, p, 0) [51:0]);
      if (record_beat(0, p, 0) [120:118] > 0)
        check(e.clamped && e.range_mm == 0, $sformatf(
              "pixel %0d echo range %0d clamped %0d", p, e.range_mm, e.clamped));
    end
`elsif MLH_TEST_DR16
    // a strong return 6 ns before a weaker one, inside the dead span of the
    // weaker one's fine window
    test_name = "top_dr16_seed_leave";
    quick_cfg(128, 0, 64);
    cfg.coarse_spads_log2 = 4;
    cfg.fine_spads_log2   = 4;
    cfg.coarse_dead_span  = 8;
    cfg.fine_dead_span    = 64;
    cfg.shot_period       = cfg.retire_time;
    default_scene(0.0004, 0.0);
    u_sensor.scene.dead_steps = 128;
    for (int p = 0; p < NUM_PIXELS; p++) begin
      u_sensor.scene.targets[p].delete();
      u_sensor.scene.add_target(p, 500.0 + 37.0 * p, 12.0);
      u_sensor.scene.add_target(p, 600.0 + 37.0 * p, 3.0);
    end
    apply_reset(8);
    run_rows(1);
    check_fine_correction(rows[0]);
`elsif MLH_TEST_LANE_ERR
    // every pixel-shot refused, so every pixel has D = 0 in both passes
    test_name = "top_lane_zero_denom";
    quick_cfg(128, 0, 16);
    cfg.queue_threshold = 0;
    cfg.shot_period     = cfg.retire_time;
    default_scene(0.0004, 10.0);
    expect_clean = 1'b0;
    check_dumps  = 1'b0;
    apply_reset(8);
    run_rows(1);
    begin
      int first;
      int sent;
      int lost;
      int lane;
      bit seen[int];
      logic [127:0] trailer;
      first   = u_sink.packet_start[0];
      trailer = u_sink.beats[first+packet_beats(0)-1];
      sent    = int'(trailer[107:92]);
      lost    = int'(trailer[91:76]);
      lane    = error_records(0, 5, 1);
      check(lane == sent, $sformatf("%0d error records, %0d of the lanes", sent, lane));
      check(sent + lost == 2 * NUM_PIXELS, $sformatf(
            "%0d lane records sent and %0d lost, one a pixel and pass expected (%0d)",
            sent,
            lost,
            2 * NUM_PIXELS
            ));
      for (int i = first + 1 + 2 * NUM_PIXELS; i < first + packet_beats(0) - 1; i++) begin
        logic [127:0] beat;
        int key;
        beat = u_sink.beats[i];
        if (beat[123:120] != 4'd5) continue;
        key = int'(beat[111:105]) * 2 + int'(beat[64]);
        check(beat[104] && int'(beat[103:96]) == int'(beat[111:105]) % 8 && beat[95:65] == '0,
              $sformatf("lane record fields 0x%032h", beat));
        check(!seen.exists(key), $sformatf(
              "pixel %0d pass %0d reported twice", beat[111:105], beat[64]));
        seen[key] = 1'b1;
      end
    end
`elsif MLH_TEST_EMPTY_WINDOW
    // no ambient, targets on even pixels only: an odd pixel's window has no
    // counts and must not report an echo
    test_name = "top_empty_window";
    quick_cfg(128, 0, 16);
    default_scene(0.0, 0.0);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      u_sensor.scene.targets[p].delete();
      if (p % 2 == 0) u_sensor.scene.add_target(p, 300.0 + 41.0 * p, 4.0);
    end
    apply_reset(8);
    run_rows(1);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      int echoes;
      echoes = int'(record_beat(0, p, 0) [120:118]);
      if (p % 2 == 0) check(echoes >= 1, $sformatf("pixel %0d with a target reports no echo", p));
      else check(echoes == 0, $sformatf("pixel %0d without counts reports %0d echoes", p, echoes));
    end
    begin
      mlh_row_cfg bad;
      logic [31:0] rules;
      bad = cfg.copy();
      bad.min_signal = 0;
      program_set(bad);
      commit(1'b1);
      u_apb.read(REG_COMMIT_RULES, rules);
      check(rules == 32'(1 << 12), $sformatf("COMMIT_RULES 0x%04h, MIN_SIGNAL rule expected", rules
            ));
    end
`elsif MLH_TEST_MEAS
    // throughput, zoom and row latency and accuracy in one run
    test_name =
        $sformatf("top_meas_b%0d_w%0d_s%0d", `MLH_MEAS_BINS, `MLH_MEAS_WIDTH, `MLH_MEAS_SHOTS);
    quick_cfg(`MLH_MEAS_BINS, `MLH_MEAS_WIDTH, `MLH_MEAS_SHOTS);
    cfg.fine_bins  = 64;
    cfg.fine_width = `MLH_MEAS_FINE_WIDTH;
`ifdef MLH_MEAS_COARSE_DUMP
    test_name       = {"top_dr10_", test_name.substr(4, test_name.len() - 1)};
    cfg.dump_coarse = 1'b1;
`else
    cfg.dump_coarse = 1'b0;
`endif
    cfg.shot_period = 1125;
    if (cfg.retire_time > 8 * cfg.shot_period) cfg.shot_period = cfg.retire_time / 8 + 1;
    default_scene(0.0, 6.0);
    for (int p = 0; p < NUM_PIXELS; p++)
    u_sensor.scene.ambient[p] = 2.0 / real'(u_sensor.scene.gate_steps);
    u_sensor.scene.burst_pixel = 17;
    u_sensor.scene.burst_start = cfg.coarse_range() / 2;
    u_sensor.scene.burst_every = 4;
    u_sink.stall_percent = 25;
    // a 1,024-shot pass at this load needs millions of cycles, more than the
    // run time of one test allows, so such a run ends here without a figure
    u_watchdog.limit = 150_000;
    apply_reset(8);
    run_rows(1);
    measure_latency(0);
    measure_accuracy(0, 1'b1);
    begin
      int dropped;
      int value;
      int received;
      received = 0;
      foreach (u_sensor.sent[i]) received += !u_sensor.sent[i].lost;
      dropped = 0;
      read_stat(STAT_ORPHANS, value);
      dropped += value;
      read_stat(STAT_DISCARDS, value);
      dropped += value;
      read_stat(STAT_LATE_EVENTS, value);
      dropped += value;
      for (int port = 0; port < NUM_PORTS; port++) begin
        read_stat(8 * port + 6, value);
        dropped += value;
      end
      measure($sformatf("%s_events_dropped", test_name), real'(dropped), "events", 0.0, 1'b1);
      $display("%s: %0d events sent in %0d shots", test_name, received, u_laser.shots.size());
    end
`else
    $error("no test selected");
    errors++;
`endif

    errors += u_apb.failures + u_sink.protocol_errors + u_axi.protocol_errors;
    if (u_monitor.check_contract) errors += u_monitor.contract_errors;
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
