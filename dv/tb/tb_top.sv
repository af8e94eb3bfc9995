// =============================================================================
// tb_top.sv : top-level testbench of the block
// =============================================================================

module tb_top;

  timeunit 1ns; timeprecision 1ps;

  import mlh_tb_pkg::*;
  import mlh_model_pkg::*;
  import mlh_lane_model_pkg::*;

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
  logic  [                15:0]                fire_row;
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
      .o_fire_row   (fire_row),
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
      .i_fire_row   (fire_row),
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

`ifndef MLH_GLS
  // cover points read block internals, which a netlist does not keep
  mlh_tb_cover #(
      .NUM_PORTS(NUM_PORTS)
  ) u_cover (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_ev_valid  (ev_valid),
      .i_ev_seg    (ev_seg),
      .i_ev_data   (ev_data),
      .i_ev_parity (ev_parity),
      .i_port_stats(dut.port_stats),
      .i_tvalid    (tvalid),
      .i_tready    (tready),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_pready    (pready),
      .i_pslverr   (pslverr),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_row_start (dut.row_start),
      .i_row_parity(dut.row_parity),
      .i_row_cfg   (dut.row_cfg),
      .i_seq_state (dut.u_shot_seq.state_r),
      .i_seq_fine  (dut.u_shot_seq.ctx_r.pass),
      .i_meas_valid(dut.meas_valid),
      .i_meas_ready(dut.meas_ready),
      .i_meas      (dut.meas),
      .i_fire      (fire),
      .i_fire_row  (fire_row),
      .i_prdata    (prdata),
      .i_tdata     (tdata),
      .i_tlast     (tlast),
      .i_awvalid   (awvalid),
      .i_awready   (awready),
      .i_awid      (awid),
      .i_retire_cycles(u_monitor.retire_cycles)
  );
`endif

  mlh_tb_pin_log #(
      .NUM_PORTS(NUM_PORTS)
  ) u_pins (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ev_valid   (ev_valid),
      .i_ev_seg     (ev_seg),
      .i_ev_data    (ev_data),
      .i_ev_parity  (ev_parity),
      .i_ref_valid  (ref_valid),
      .i_ref_time   (ref_time),
      .i_fire       (fire),
      .i_fire_dither(fire_dither),
      .i_fire_row   (fire_row),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_prdata     (prdata),
      .i_pready     (pready),
      .i_pslverr    (pslverr)
  );

  mlh_tb_fire_monitor u_fire (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_fire    (fire),
      .i_fire_row(fire_row),
      .i_psel    (psel),
      .i_penable (penable),
      .i_pwrite  (pwrite),
      .i_paddr   (paddr),
      .i_pwdata  (pwdata),
      .i_pready  (pready),
      .i_pslverr (pslverr)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================
  mlh_row_cfg    cfg;
  mlh_row_cfg    cfg_next;
  mlh_scoreboard board;
  mlh_model      model;
  int            errors = 0;
  int            num_rows = 1;
  int            commit_row = -1;
  int            commit_at_shot = -1;
  bit            expect_clean = 1'b1;
  bit            check_dumps = 1'b1;
  string         test_name = "top";
  string         test_selected;
  longint        fire_cycles         [$];
  int            fire_dithers        [$];
  bit            interleave_mode = $test$plusargs("interleave");

  initial begin
    cfg   = new(NUM_PIXELS, NUM_ECHOES);
    board = new(NUM_PIXELS, NUM_ECHOES);
    model = new(NUM_PIXELS, NUM_PORTS, NUM_ECHOES);
  end

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // ===========================================================================
  // Fire monitor
  // ===========================================================================
  // outputs are only defined after the first edge in reset, as the stream
  // sink and the AXI slave also take them
  bit reset_edge_seen = 1'b0;

  // An interleaved run fires the next row's coarse pass during the zoom
  // decision, so the measurement takes the decision at the sequencer's
  // zoom-done input, which pulses once for every coarse readout in row order.
  // It is recorded here and not in a process of its own, which would move the
  // random seeds of the test thread.
  longint zoom_done_cycles[$];

  always @(posedge clk) begin
    if (fire) begin
      fire_cycles.push_back(u_watchdog.cycle);
      if (rst_n !== 1'b1 && reset_edge_seen)
        check(0, $sformatf("o_fire high in reset, cycle %0d", u_watchdog.cycle));
    end
    reset_edge_seen = (rst_n !== 1'b1);
`ifndef MLH_GLS
    if (rst_n !== 1'b1) zoom_done_cycles.delete();
    else if (dut.u_shot_seq.i_zoom_done) zoom_done_cycles.push_back(u_watchdog.cycle);
`endif
    il_sample();
  end


  // ===========================================================================
  // Register access
  // ===========================================================================
  // shadow set as written so far, so that only changed table entries are sent
  mlh_row_cfg shadow_image;

  task automatic program_set(mlh_row_cfg c);
    if (shadow_image == null) shadow_image = new(NUM_PIXELS, NUM_ECHOES);
    foreach (ROW_REGS[i]) u_apb.write(ROW_REGS[i], c.word(ROW_REGS[i]));
    // written only when it changes, so that unfiltered runs keep their timing
    if (c.word(REG_ROW_COINC) != shadow_image.word(REG_ROW_COINC))
      u_apb.write(REG_ROW_COINC, c.word(REG_ROW_COINC));
    if (c.word(REG_ROW_GHOST) != shadow_image.word(REG_ROW_GHOST))
      u_apb.write(REG_ROW_GHOST, c.word(REG_ROW_GHOST));
    for (int p = 0; p < NUM_PIXELS; p++)
      if (c.cal[p] != shadow_image.cal[p]) u_apb.write(REG_CAL + 12'(4 * p), 32'(c.cal[p]));
    for (int i = 0; i < 64; i++)
      if (c.walk[i] != shadow_image.walk[i]) u_apb.write(REG_WALK + 12'(4 * i), 32'(c.walk[i]));
    shadow_image = c.copy();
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
    shadow_image = null;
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
    u_apb.write(REG_CTRL, 32'(1 << CTRL_RUN_START) | 32'(interleave_mode << CTRL_INTERLEAVE));
  endtask

  task automatic wait_packets(int count);
    while (u_sink.packets < count) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // ===========================================================================
  // Model and scoreboard
  // ===========================================================================
  // Expected values come from the transaction model, which works from the
  // pin records of u_pins. The statistics, interrupt and status registers are
  // read first, so that the model replays those reads with the rest.
  int stat_seen[NUM_STAT_SLOTS];

  task automatic read_results(output logic [31:0] irq_status, output logic [31:0] status,
                              output logic [31:0] commit_row_seen,
                              output logic [31:0] commit_rules_seen);
    for (int s = 0; s < NUM_STAT_SLOTS; s++) read_stat(s, stat_seen[s]);
    u_apb.read(REG_IRQ_STATUS, irq_status);
    u_apb.read(REG_STATUS, status);
    u_apb.read(REG_COMMIT_ROW, commit_row_seen);
    u_apb.read(REG_COMMIT_RULES, commit_rules_seen);
  endtask

  // LFSR value of every fire and the dither mask of its row
  function automatic void check_dither();
    mlh_dither_model d;
    longint          at;
    int              bad;
    d   = new();
    at  = u_pins.log.reset_end;
    bad = 0;
    foreach (model.shots[i]) begin
      int expected;
      while (at < model.shots[i].fire) begin
        d.step();
        at++;
      end
      expected = int'(d.lfsr[7:0]) & model.rows[model.shots[i].row].cfg.dither_mask;
      if (expected != model.shots[i].dither) begin
        bad++;
        if (bad <= 5)
          board.miss(model.shots[i].row, -1, $sformatf("dither of shot %0d", i), expected,
                     model.shots[i].dither);
      end
    end
  endfunction

  // Every observed dump burst against the predicted ones, in address order.
  // A burst of a row whose dump was stopped by an error response may be
  // missing or carry strobes low, as the DMA section allows.
  int dma_lost_rows = 0;

  function automatic void check_dma();
    int next;
    bit stopped[int];
    next = 0;
    foreach (u_axi.bursts[j]) begin
      int       k;
      mlh_burst bu;
      k = -1;
      for (int i = next; i < model.bursts.size(); i++) begin
        mlh_burst c;
        c = model.bursts[i];
        if (c.addr == u_axi.bursts[j].addr && c.beats == u_axi.bursts[j].beats
            && c.id == u_axi.bursts[j].id) begin
          k = i;
          break;
        end
        if (!stopped.exists(c.row)) break;
      end
      if (k < 0) begin
        board.miss(-1, -1, $sformatf(
                   "dump burst %0d at 0x%08h of %0d beats, ID %0d, not the next predicted",
                   j,
                   u_axi.bursts[j].addr,
                   u_axi.bursts[j].beats,
                   u_axi.bursts[j].id
                   ), (next < model.bursts.size()) ? model.bursts[next].addr : 0,
                   u_axi.bursts[j].addr);
        continue;
      end
      bu = model.bursts[k];
      for (int b = 0; b < bu.beats && u_axi.bursts[j].first_beat >= 0; b++) begin
        logic [127:0] data;
        logic [ 15:0] strb;
        data = u_axi.beat_data[u_axi.bursts[j].first_beat+b];
        strb = u_axi.beat_strb[u_axi.bursts[j].first_beat+b];
        board.compared++;
        if (strb == 16'hffff) begin
          for (int lane = 0; lane < 8; lane++)
          board.field(bu.row, 4 * (b % 2) + lane / 2, $sformatf(
                      "%s dump word %0d lane %0d",
                      bu.pass ? "fine" : "coarse",
                      (bu.addr[12:0] / 32) + b / 2,
                      lane
                      ), bu.data[b][16*lane+:16], data[16*lane+:16]);
        end else if (strb != 0 || !stopped.exists(bu.row)) begin
          board.miss(bu.row, -1, $sformatf("strobes of dump beat %0d at 0x%08h", b, bu.addr),
                     16'hffff, strb);
        end
      end
      if (u_axi.bursts[j].resp != 2'b00) begin
        model.stats[STAT_DMA_ERRORS]++;
        model.regs.irq_set[IRQ_DMA_ERROR].push_back(u_axi.bursts[j].b_cycle);
        if (!stopped.exists(bu.row)) begin
          mlh_err_rec e;
          stopped[bu.row] = 1'b1;
          e = new(
              u_axi.bursts[j].b_cycle + 1,
              SRC_DMA,
              int'(u_axi.bursts[j].resp),
              int'(u_axi.bursts[j].id[0]),
              int'(u_axi.bursts[j].id),
              32'(bu.row)
          );
          model.errs.push_back(e);
        end
      end
      next = k + 1;
    end
    for (int i = next; i < model.bursts.size(); i++)
    if (!stopped.exists(model.bursts[i].row))
      board.miss(model.bursts[i].row, -1, $sformatf(
                 "dump burst at 0x%08h never written", model.bursts[i].addr), 1, 0);
    dma_lost_rows = stopped.size();
  endfunction

  // a row of a later run may have the parity of the row before it
  function automatic int packet_parity(int packet);
    return (packet < model.rows.size()) ? model.rows[packet].parity : packet % 2;
  endfunction

  // error records of each packet, by parity and the cycle of its snapshot
  function automatic void check_packets(ref int lost_total);
    mlh_err_rec per_packet[] [$];
    int         lost      [];
    per_packet = new[u_sink.packets];
    lost       = new[u_sink.packets];
    lost_total = 0;
    model.errs.sort() with (item.cycle);
    foreach (model.errs[i]) begin
      mlh_err_rec e;
      e = model.errs[i];
      for (int r = 0; r < u_sink.packets; r++) begin
        longint snap;
        if (packet_parity(r) != e.parity) continue;
        snap = u_sink.beat_cycle[u_sink.packet_start[r]+pixel_beats(r)*NUM_PIXELS];
        if (snap <= e.cycle - MARGIN) continue;
        e.loose = (snap <= e.cycle + MARGIN);
        per_packet[r].push_back(e);
        break;
      end
    end
    for (int r = 0; r < u_sink.packets && r < model.rows.size(); r++) begin
      int definite;
      definite = 0;
      foreach (per_packet[r][i]) definite += !per_packet[r][i].loose;
      lost[r] = 0;
      if (definite > ERR_QUEUE_DEPTH) begin
        longint cut;
        // the first sixteen written are sent; where lane events of one group
        // straddle the cut, which of them are sent is open
        lost[r] = definite - ERR_QUEUE_DEPTH;
        cut     = per_packet[r][ERR_QUEUE_DEPTH-1].cycle;
        for (int i = per_packet[r].size() - 1; i >= 0; i--) begin
          if (per_packet[r][i].unordered && per_packet[r][i].cycle == cut)
            per_packet[r][i].optional = 1'b1;
          else if (i >= ERR_QUEUE_DEPTH) per_packet[r].delete(i);
        end
        board.field(r, -1, "error records sent from a full queue", ERR_QUEUE_DEPTH, packet_beats(r
                    ) - 2 - pixel_beats(r) * NUM_PIXELS);
      end
      lost_total += lost[r];
      board.check_packet(model.rows[r], u_sink.beats, u_sink.lasts, u_sink.packet_start[r],
                         packet_beats(r), per_packet[r], lost[r]);
      for (int n = r + 1; n < u_sink.packets; n++)
      if (packet_parity(n) == packet_parity(r)) begin
        foreach (per_packet[r][i]) per_packet[n].push_front(per_packet[r][i]);
        break;
      end
    end
  endfunction

  task automatic score();
    logic [31:0] irq_status;
    logic [31:0] status;
    logic [31:0] commit_row_seen;
    logic [31:0] commit_rules_seen;
    int          lost_total;
    logic [ 7:0] irq_expected;
    int          rows_expected;

    read_results(irq_status, status, commit_row_seen, commit_rules_seen);
    u_pins.log.closes.delete();
    for (int r = 0; r < u_sink.packets; r++)
      u_pins.log.closes.push_back(u_sink.beat_cycle[u_sink.packet_start[r]+packet_beats(r)-1]);
    model.run(u_pins.log);
    check_dither();
    check_dma();

    // packets
    rows_expected = model.expected_rows();
    foreach (model.schedule_misses[i]) begin
      board.mismatches++;
      $error("schedule: %s", model.schedule_misses[i]);
    end
    check(u_sink.packets == rows_expected && model.rows.size() == rows_expected, $sformatf(
          "%0d packets on the stream and %0d rows fired, %0d rows run",
          u_sink.packets,
          model.rows.size(),
          rows_expected
          ));
    check_packets(lost_total);
    model.stats[STAT_ROWS]        = u_sink.packets;
    model.stats[STAT_ERR_DROPPED] = lost_total;

    // statistics, every slot
    for (int s = 0; s < NUM_STAT_SLOTS; s++)
      board.field(-1, -1, $sformatf("statistic slot %0d", s), model.stats[s], stat_seen[s]);

    // interrupt status
    for (int r = 0; r < u_sink.packets; r++)
      model.regs.irq_set[IRQ_ROW_DONE].push_back(
          u_sink.beat_cycle[u_sink.packet_start[r]+packet_beats(r)-1]);
    if (u_sink.packets == rows_expected && (model.regs.row_count != 0 || model.stop_cycle >= 0))
      model.regs.irq_set[IRQ_RUN_DONE].push_back(u_sink.beat_cycle[u_sink.beats.size()-1]);
    if (lost_total > 0) model.regs.irq_set[IRQ_ERR_OVERFLOW].push_back(0);
    for (int b = 0; b < 8; b++) begin
      longint set_last;
      longint clear_last;
      set_last   = -1;
      clear_last = -1;
      foreach (model.regs.irq_set[b][i])
      if (model.regs.irq_set[b][i] > set_last) set_last = model.regs.irq_set[b][i];
      foreach (model.regs.irq_clear[b][i])
      if (model.regs.irq_clear[b][i] > clear_last) clear_last = model.regs.irq_clear[b][i];
      irq_expected[b] = set_last >= 0 && set_last >= clear_last;
      board.field(-1, -1, $sformatf("IRQ_STATUS bit %0d", b), irq_expected[b], irq_status[b]);
    end

    // status and commit registers
    board.field(-1, -1, "STATUS RUN_BUSY", 0, status[STATUS_RUN_BUSY]);
    board.field(-1, -1, "STATUS COMMIT_CHECKING", 0, status[STATUS_COMMIT_CHECKING]);
    board.field(-1, -1, "STATUS COMMIT_PENDING", model.regs.pending, status[STATUS_COMMIT_PENDING]);
    board.field(-1, -1, "STATUS COMMIT_REFUSED", model.regs.commit_refused,
                status[STATUS_COMMIT_REFUSED]);
    board.field(-1, -1, "STATUS RUN_INTERLEAVED", model.interleaved, status[STATUS_RUN_INTERLEAVED]);
    for (int p = 0; p < NUM_PORTS; p++)
      board.field(-1, -1, $sformatf("STATUS PORT_DOWN %0d", p), model.port_down_end[p],
                  status[8+p]);
    board.field(-1, -1, "STATUS ROW_NUMBER", (model.rows.size() > 0) ? model.rows[$].number : 0,
                status[31:16]);
    board.field(-1, -1, "COMMIT_ROW", model.regs.commit_row, commit_row_seen[15:0]);
    board.field(-1, -1, "COMMIT_RULES", model.regs.commit_rules, commit_rules_seen);

    // APB answers
    foreach (model.overrun_misses[i]) board.miss(-1, -1, model.overrun_misses[i], 0, 1);
    foreach (model.regs.slverr_notes[i]) begin
      board.mismatches++;
      $error("%s", model.regs.slverr_notes[i]);
    end

    foreach (model.notes[i]) $display("%s: model note: %s", test_name, model.notes[i]);
    if (model.coinc_entered.size() > 0)
      $display("%s: coincidence: %0d events compared, %0d partner pairs, %0d final, %0d rejects",
               test_name, model.coinc_entered.size(), model.coinc_pairs, model.coinc_events,
               model.stats[STAT_COINC_REJECTS]);
    begin
      longint link[6];
      foreach (link[i]) link[i] = 0;
      for (int p = 0; p < NUM_PORTS; p++) for (int k = 0; k < 6; k++) link[k] += model.stats[8*p+k];
      $display(
          "%s: single %0d multi %0d slip %0d down %0d prbs %0d/%0d, invalid shots %0d stray %0d late %0d orphans %0d discards %0d out of window %0d saturations %0d DMA errors %0d, error records %0d",
          test_name, link[0], link[1], link[2], link[3], link[4], link[5],
          model.stats[STAT_INVALID_SHOTS], model.stats[STAT_STRAY_STROBES],
          model.stats[STAT_LATE_EVENTS], model.stats[STAT_ORPHANS], model.stats[STAT_DISCARDS],
          model.stats[STAT_OUT_OF_WINDOW], model.stats[STAT_SATURATIONS],
          model.stats[STAT_DMA_ERRORS], model.errs.size());
    end
    foreach (model.rows[r])
      $display(
          "%s: row %0d coarse %0d x %0d, fine %0d x %0d in %0d windows, %0d+%0d shots, taps %0d, spads %0d/%0d, dead %0d/%0d, threshold %0d, parabola %0d, dumps %0d/%0d",
          test_name,
          r,
          model.rows[r].cfg.coarse_bins,
          model.rows[r].cfg.coarse_width,
          model.rows[r].cfg.fine_bins,
          model.rows[r].cfg.fine_width,
          model.rows[r].cfg.num_windows,
          model.rows[r].cfg.coarse_shots,
          model.rows[r].cfg.fine_shots,
          model.rows[r].cfg.num_taps,
          model.rows[r].cfg.coarse_spads_log2,
          model.rows[r].cfg.fine_spads_log2,
          model.rows[r].cfg.coarse_dead_span,
          model.rows[r].cfg.fine_dead_span,
          model.rows[r].cfg.queue_threshold,
          model.rows[r].cfg.interp_parabola,
          model.rows[r].cfg.dump_coarse,
          model.rows[r].cfg.dump_fine
      );
    $display(
        "%s: %s run, %0d shots, %0d rows, %0d packets, %0d beats, %0d dump bursts, %0d echoes, %0d fields compared, %0d mismatches",
        test_name, model.interleaved ? "interleaved" : "release", model.shots.size(),
        model.rows.size(), u_sink.packets, u_sink.beats.size(),
        u_axi.bursts.size(), model.stats[STAT_ECHOES], board.compared, board.mismatches);
    check(board.mismatches == 0, $sformatf("%0d mismatches against the model", board.mismatches));
  endtask

  // events still on the ports would count after the statistics are read
  task automatic wait_sensor_idle();
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++)
      if (u_sensor.queue_of[p].size() > 0 || u_sensor.second_pending[p]) busy = 1'b1;
    end while (busy);
    repeat (20) @(posedge clk);
  endtask

  task automatic check_rows();
    wait_sensor_idle();
    score();
    foreach (model.rows[r]) begin
      longint link;
      longint down;
      link = 0;
      down = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        link += model.stats[8*p+STAT_P_SINGLE] + model.stats[8*p+STAT_P_SLIP];
        down += model.stats[8*p+STAT_P_DOWN];
      end
      row_cover.sample(model.rows[r].cfg, model.rows[r].valid[0], model.rows[r].valid[1], link > 0,
                       down > 0, model.stats[STAT_DMA_ERRORS] > 0,
                       model.stats[STAT_INVALID_SHOTS] > 0);
    end
    sample_records();
    ghost_sample_cover();
    check(u_monitor.contract_errors == 0 || !u_monitor.check_contract, "sensor contract broken");
    check(u_sink.protocol_errors == 0, "stream protocol errors");
    check(u_axi.protocol_errors == 0, "AXI protocol errors");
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
              row.cfg.coarse_width, row.cfg.fine_bins, row.cfg.fine_width, row.valid[0],
              row.valid[1], row.cfg.coarse_spads_log2, row.cfg.fine_spads_log2,
              row.cfg.coarse_dead_span, row.cfg.fine_dead_span, row.cfg.num_taps,
              row.cfg.interp_parabola, NUM_PIXELS);
    $fdisplay(fd, "coinc %0d %0d %0d", row.cfg.coinc_en, row.cfg.coinc_min, row.cfg.coinc_window);
    for (int p = 0; p < NUM_PIXELS; p++)
    $fdisplay(fd, "totals %0d %0d %0d %0d %0d", p, row.reject[0][p], row.reject[1][p],
              row.oow[0][p], row.oow[1][p]);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      string line;
      line = $sformatf("coarse %0d", p);
      for (int b = 0; b < row.cfg.coarse_bins; b++)
      line = {line, $sformatf(" %0d", row.hist[p][b])};
      $fdisplay(fd, "%s", line);
      for (int w = 0; w < row.cfg.windows(); w++) begin
        if (!row.zoom[p].win_valid[w]) continue;
        line = $sformatf("fine %0d %0d %0d", p, w, row.zoom[p].win_start[w]);
        for (int i = 0; i < row.cfg.fine_bins; i++)
        line = {line, $sformatf(" %0d", row.fine[p][w][i])};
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
      b0 = u_sink.beats[first+1+pixel_beats(packet)*p];
      b1 = u_sink.beats[first+2+pixel_beats(packet)*p];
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

  // ===========================================================================
  // Measurements
  // ===========================================================================
  function automatic void measure(string name, real value, string unit, real target, bit below);
    bit met;
    met = below ? (value <= target) : (value >= target);
    $display("MEASURE %s %0.3f %s target %0.3f %s", name, value, unit, target,
             met ? "met" : "missed");
    if ($test$plusargs("meas_judge")) check(met, $sformatf("%s missed its target", name));
  endfunction

  function automatic void measure_latency(int r);
    real zoom_us;
    real row_us;
    int  last;
    // zoom decision seen as the first fine fire, which follows the pass start
    // by one cycle, so the figure is at most two cycles long
    zoom_us = real'(model.rows[r].first_fire[1] - model.rows[r].last_fire[0]) * CLK_PERIOD_NS / 1000.0;
    last    = ((r + 1 < u_sink.packet_start.size()) ? u_sink.packet_start[r + 1] : u_sink.beats.size()) - 1;
    row_us = real'(u_sink.beat_cycle[last] - model.rows[r].last_fire[1]) * CLK_PERIOD_NS / 1000.0;
    measure($sformatf("%s_zoom_latency", test_name), zoom_us, "us", 12.0, 1'b1);
    measure($sformatf("%s_row_latency", test_name), row_us, "us", 15.0, 1'b1);
  endfunction

  task automatic measure_accuracy(int r, bit only_measure);
    string name;
    int    code;
    name = write_accuracy_file(model.rows[r], r);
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
    cp_started: coverpoint echoes {bins started = {-1};}
    cp_echoes: coverpoint echoes {bins count[] = {[0 : 4]};}
    cp_edge: coverpoint at_edge iff (echoes >= 0);
    cp_clamped: coverpoint clamped iff (echoes >= 0);
    cp_no_denom: coverpoint flags[FLAG_NO_DENOM] iff (echoes >= 0);
    cp_fallback: coverpoint flags[FLAG_FALLBACK] iff (echoes >= 0);
    cp_saturated: coverpoint flags[FLAG_SATURATED] iff (echoes >= 0);
    cp_discarded: coverpoint flags[FLAG_DISCARDED] iff (echoes >= 0);
    cp_overrun: coverpoint flags[FLAG_OVERRUN] iff (echoes >= 0);
    cp_link_err: coverpoint flags[FLAG_LINK_ERR] iff (echoes >= 0);
    cp_truncated: coverpoint flags[FLAG_TRUNCATED] iff (echoes >= 0);
  endgroup

  record_cg record_cover = new();

  // sampled once into its started bin only, see mlh_tb_cover
  initial record_cover.sample(-1, 1'b0, 1'b0, '0);

  // row sets and conditions of every scored row
  covergroup row_cg with function sample (
      mlh_row_cfg c,
      int valid_coarse,
      int valid_fine,
      bit link_fault,
      bit port_down,
      bit dma_error,
      bit invalid_shot
  );
    cp_started: coverpoint valid_coarse {bins started = {-1};}
    cp_coarse_width: coverpoint (c.coarse_width) iff (valid_coarse >= 0) {bins code[] = {[0 : 3]};}
    cp_coarse_bins: coverpoint (c.coarse_bins) iff (valid_coarse >= 0) {
      bins low = {[128 : 191]}; bins mid = {[192 : 447]}; bins high = {[448 : 512]};
    }
    cp_fine_width: coverpoint (c.fine_width) iff (valid_coarse >= 0) {bins code[] = {[0 : 3]};}
    cp_fine_bins: coverpoint (c.fine_bins) iff (valid_coarse >= 0) {
      bins low = {[16 : 31]}; bins high = {[32 : 64]};
    }
    cp_windows: coverpoint (c.num_windows) iff (valid_coarse >= 0) {bins count[] = {[1 : 4]};}
    cp_taps: coverpoint (c.num_taps) iff (valid_coarse >= 0) {bins count[] = {[1 : 8]};}
    cp_spads: coverpoint (c.fine_spads_log2) iff (valid_coarse >= 0) {bins log2[] = {[0 : 4]};}
    cp_threshold: coverpoint (c.queue_threshold) iff (valid_coarse >= 0) {
      bins refuse = {0}; bins admit = {[48 : 63]};
    }
    cp_parabola: coverpoint (c.interp_parabola) iff (valid_coarse >= 0);
    cp_shots: coverpoint (valid_coarse) iff (valid_coarse >= 0) {
      bins few = {[1 : 31]}; bins many = {[32 : 1023]}; bins all = {1024};
    }
    cp_link_fault: coverpoint (link_fault) iff (valid_coarse >= 0);
    cp_port_down: coverpoint (port_down) iff (valid_coarse >= 0);
    cp_dma_error: coverpoint (dma_error) iff (valid_coarse >= 0);
    cp_invalid_shot: coverpoint (invalid_shot) iff (valid_coarse >= 0);
    x_widths: cross cp_coarse_width, cp_fine_width;
  endgroup

  row_cg row_cover = new();

  // sampled once into its started bin only, see mlh_tb_cover
  initial begin
    mlh_row_cfg blank;
    blank = new(NUM_PIXELS, NUM_ECHOES);
    row_cover.sample(blank, -1, 0, 1'b0, 1'b0, 1'b0, 1'b0);
  end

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
  // beats of one pixel record, three when the header announces the totals beat
  function automatic int pixel_beats(int packet);
    if (packet >= u_sink.packet_start.size()) return 2;
    return u_sink.beats[u_sink.packet_start[packet]][40] ? 3 : 2;
  endfunction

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
    for (int i = first + 1 + pixel_beats(packet) * NUM_PIXELS; i < first + packet_beats(packet) - 1;
         i++)
    if (u_sink.beats[i][127:124] == BEAT_ERROR && u_sink.beats[i][123:120] == 4'(source)
          && (code < 0 || u_sink.beats[i][119:112] == 8'(code)))
      n++;
    return n;
  endfunction

  function automatic logic [7:0] pixel_flags(int packet, int pixel);
    return u_sink.beats[u_sink.packet_start[packet]+2+pixel_beats(packet)*pixel][111:104];
  endfunction

  function automatic logic [127:0] record_beat(int packet, int pixel, int beat);
    return u_sink.beats[u_sink.packet_start[packet]+1+pixel_beats(packet)*pixel+beat];
  endfunction

  // ===========================================================================
  // Fine-pass seeds of the lanes
  // ===========================================================================
`ifndef MLH_GLS
  // corrected bins of every fine item, taken at the pile-up outputs of a test
  // that asks for them
  typedef struct {
    int                  bank;
    mlh_pkg::cbin_item_t item;
  } lane_probe_t;

  lane_probe_t lane_probes        [$];
  bit          probe_lanes = 1'b0;

  for (genvar bank = 0; bank < 8; bank++) begin : g_lane_probe
    always @(posedge clk) begin
      if (rst_n && probe_lanes && dut.g_lane[bank].u_pileup.o_valid
          && dut.g_lane[bank].u_pileup.i_ready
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

  // reciprocal of a live count of 23 bits in 1/256 count, the top 16 bits
  // after normalizing
  function automatic void spec_recip_live(input longint x, output longint q, output int l);
    int mantissa_shift;
    if (x == 0) x = 1;
    l = 0;
    while ((x << l) < (64'd1 << 22)) l++;
    spec_recip((x << l) >> 7, q, mantissa_shift);
  endfunction

  // coarse events of a pixel before step t, linear inside a coarse bin, in
  // 1/256 count
  function automatic longint coarse_before(mlh_row row, int pixel, int t);
    int     cs;
    int     k;
    int     r;
    longint total;
    cs    = 4 + row.cfg.coarse_width;
    k     = t >> cs;
    r     = t - (k << cs);
    total = 0;
    for (int j = 0; j < k; j++) total += row.hist[pixel][j];
    total = total << 8;
    if (r > 0) total += (longint'(row.hist[pixel][k]) * r) << (8 - cs);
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
    d     = row.valid[1];
    c     = row.valid[0];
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
        live = (spads << 8) - (dead << 8) - sigma;
        if (live < 256) live = 256;
        spec_recip_live(live, ql, ll);
        expected = (longint'(hist[i]) * spads * ql) >> (28 - ll);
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

  // one row in which threshold 0 refuses every pixel-shot
  task automatic run_refused_row();
    quick_cfg(128, 0, 16);
    cfg.queue_threshold = 0;
    cfg.shot_period     = cfg.retire_time;
    default_scene(0.0004, 10.0);
    expect_clean = 1'b0;
    check_dumps  = 1'b0;
    apply_reset(8);
    run_rows(1);
  endtask

  task automatic first_access_after_reset();
    // setup phase in the last reset cycle, access phase from the first cycle after
    logic [31:0] id;
    shadow_image = null;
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


  // ===========================================================================
  // Random rows
  // ===========================================================================
  mlh_tb_rng rand_rng;
  int        draw_seed = 0;

  function automatic int pick(int lo, int hi);
    return rand_rng.range(lo, hi);
  endfunction

  // a legal row set drawn over the whole range; short shot counts
  function automatic mlh_row_cfg draw_cfg();
    mlh_row_cfg c;
    int         room;
    c              = new(NUM_PIXELS, NUM_ECHOES);
    c.coarse_width = pick(0, 3);
    c.dither_mask  = (pick(0, 3) == 0) ? 255 : pick(0, 255);
    c.ref_limit    = pick(64, 1024);
    foreach (c.cal[p]) c.cal[p] = (pick(0, 4) == 0) ? pick(-300, 300) : pick(-20, 20);
    room = (32768 - c.dither_mask - c.ref_limit - c.cal_max()) >> (4 + c.coarse_width);
    if (room > 512) room = 512;
    c.coarse_bins = pick(128, room);
    do begin
      c.fine_width = pick(0, 3);
      c.fine_bins  = pick(16, 64);
    end while ((c.fine_bins << c.fine_width) < (16 << c.coarse_width));
    c.num_windows  = pick(1, NUM_ECHOES);
    c.coarse_shots = pick(16, 20);
    c.fine_shots   = pick(16, 20);
    c.num_taps     = pick(1, 8);
    foreach (c.taps[k]) c.taps[k] = (k < c.num_taps) ? pick(0, 12) : 0;
    c.taps[(c.num_taps-1)/2] = pick(4, 15);
    c.k_thresh               = pick(256, 2048);
    c.interp_parabola        = pick(0, 1);
    foreach (c.walk[i]) c.walk[i] = pick(-1500, 1500);
    c.coarse_spads_log2 = pick(0, 4);
    c.fine_spads_log2   = pick(0, 4);
    c.coarse_dead_span  = (pick(0, 2) == 0) ? 0 : pick(1, 128);
    c.fine_dead_span    = (pick(0, 2) == 0) ? 0 : pick(1, 64);
    c.ambient_min_bins  = pick(0, 160);
    c.queue_threshold   = (pick(0, 9) == 0) ? 0 : pick(48, 63);
    c.dump_coarse       = pick(0, 2) == 0;
    c.dump_fine         = pick(0, 1);
    c.ref_timeout       = pick(24, 100);
    c.retire_time       = c.retire_minimum(LINK_LATENCY) + pick(0, 200);
    c.shot_period       = c.retire_time / 8 + 1;
    if (c.shot_period < 450) c.shot_period = 450;
    c.shot_period += pick(0, 100);
    draw_coinc(c);
    draw_ghost(c);
    return c;
  endfunction

  // The filter settings come from a generator of their own, so a seed draws
  // every other setting as it would without them. A filtered row takes
  // finite dead spans.
  mlh_tb_rng coinc_rng;

  function automatic void draw_coinc(mlh_row_cfg c);
    if (coinc_rng == null) return;
    c.coinc_en     = coinc_rng.range(0, 1);
    c.coinc_min    = coinc_rng.range(1, 2);
    c.coinc_window = (coinc_rng.range(0, 3) == 0) ? 255 * coinc_rng.range(0, 1)
                                                    : coinc_rng.range(1, 254);
    c.totals_beat  = coinc_rng.range(0, 2) == 0;
    if (c.coinc_en && c.coarse_dead_span == 0) c.coarse_dead_span = coinc_rng.range(1, 128);
    if (c.coinc_en && c.fine_dead_span == 0) c.fine_dead_span = coinc_rng.range(1, 64);
  endfunction

  // Hold from the smallest that covers the wider window at the testbench
  // clock up to the build's largest. It is written only for a run with a
  // filtered row, so an unfiltered draw keeps its APB traffic.
  task automatic draw_coinc_hold(mlh_row_cfg a, mlh_row_cfg b);
    int window;
    int low;
    if (coinc_rng == null || !(a.coinc_en || b.coinc_en)) return;
    window = (a.coinc_window > b.coinc_window) ? a.coinc_window : b.coinc_window;
    low    = 464 + int'($ceil(real'(window) / STEPS_PER_CYCLE));
    u_apb.write(REG_GLB_COINC, 32'(coinc_rng.range(low, 480)));
  endtask

  // a return across a random span of pixels of a filtered draw, so that
  // neighbors find partners beside the chance ones of the ambient
  function automatic void draw_coinc_wall(mlh_row_cfg a, mlh_row_cfg b);
    int range;
    int first;
    int last;
    if (coinc_rng == null || !(a.coinc_en || b.coinc_en)) return;
    range = (a.coarse_range() < b.coarse_range()) ? a.coarse_range() : b.coarse_range();
    first = coinc_rng.range(0, NUM_PIXELS - 2);
    last  = coinc_rng.range(first + 1, NUM_PIXELS - 1);
    begin
      int at;
      real signal;
      at     = coinc_rng.range(0, range - 1);
      signal = real'(coinc_rng.range(5, 30)) / 10.0;
      for (int p = first; p <= last; p++)
        u_sensor.scene.add_target(p, real'(at + coinc_rng.range(-4, 4)), signal);
    end
  endfunction

  // Ghost settings and retroreflectors come from a generator of their own as
  // well, drawn only for seeds listed with +rand_ghost.
  mlh_tb_rng ghost_rng;

  function automatic void draw_ghost(mlh_row_cfg c);
    if (ghost_rng == null) return;
    c.ghost_en     = ghost_rng.range(0, 2) != 0;
    c.ghost_span   = ghost_rng.range(1, 8);
    c.ghost_tol    = ghost_rng.range(0, 7);
    c.ghost_ratio  = (ghost_rng.range(0, 7) == 0) ? 255 * ghost_rng.range(0, 1)
                                                   : ghost_rng.range(1, 254);
    c.ghost_thresh = (ghost_rng.range(0, 7) == 0) ? 4095 * ghost_rng.range(0, 1)
                                                   : ghost_rng.range(64, 2048);
  endfunction

  // one to four retroreflectors with blooms at their own time, on draws
  // where either set rejects ghosts
  function automatic void draw_ghost_scene(mlh_row_cfg a, mlh_row_cfg b);
    int range;
    if (ghost_rng == null || !(a.ghost_en || b.ghost_en)) return;
    range = (a.coarse_range() < b.coarse_range()) ? a.coarse_range() : b.coarse_range();
    repeat (ghost_rng.range(1, 4)) begin
      int  pixel;
      int  spread;
      real signal;
      real fraction;
      pixel    = ghost_rng.range(0, NUM_PIXELS - 1);
      spread   = (ghost_rng.range(0, 3) == 0) ? ghost_rng.range(5, 8) : ghost_rng.range(1, 4);
      signal   = real'(ghost_rng.range(20, 400));
      fraction = real'(ghost_rng.range(5, 50)) / 1000.0;
      u_sensor.scene.add_retro(pixel, real'(ghost_rng.range(0, range - 1)), signal, spread,
                               fraction);
    end
  endfunction

  function automatic int gate_of(mlh_row_cfg c);
    return c.coarse_range() + c.dither_mask + c.ref_limit + c.cal_max();
  endfunction

  // targets, ambient, pulse shape and dead time of a random scene; the
  // ambient stays below six events a pixel-shot, inside the sensor contract
  function automatic void random_scene(mlh_row_cfg a, mlh_row_cfg b);
    int range;
    range = (a.coarse_range() < b.coarse_range()) ? a.coarse_range() : b.coarse_range();
    u_sensor.scene.clear_targets();
    for (int p = 0; p < NUM_PIXELS; p++) begin
      int n;
      u_sensor.scene.ambient[p] = real'(pick(0, 60)) / 10.0 / real'(gate_of(a));
      u_sensor.scene.cal[p]     = a.cal[p];
      n                         = pick(0, 3);
      for (int k = 0; k < n; k++)
      u_sensor.scene.add_target(p, real'(pick(0, range - 1)), real'(pick(3, 80)) / 10.0);
    end
    u_sensor.scene.spads        = 1 << pick(0, 4);
    u_sensor.scene.dead_steps   = pick(16, 240);
    u_sensor.scene.pulse_sigma  = real'(pick(5, 80)) / 10.0;
    u_sensor.scene.link_latency = LINK_LATENCY;
    u_sensor.scene.burst_pixel  = (pick(0, 2) == 0) ? pick(0, NUM_PIXELS - 1) : -1;
    u_sensor.scene.burst_start  = pick(0, range - 64);
    u_sensor.scene.burst_every  = pick(1, 4);
    begin
      int ga;
      int gb;
      ga = a.coarse_range() + a.dither_mask + a.ref_limit + a.cal_max();
      gb = b.coarse_range() + b.dither_mask + b.ref_limit + b.cal_max();
      u_sensor.scene.gate_steps = (ga < gb) ? ga : gb;
    end
    u_laser.ref_limit       = (a.ref_limit < b.ref_limit) ? a.ref_limit : b.ref_limit;
    u_monitor.retire_cycles = (a.retire_time < b.retire_time) ? a.retire_time : b.retire_time;
  endfunction

  // link faults of every class at random times on random ports
  task automatic random_faults(int count, bit with_down);
    for (int i = 0; i < count; i++) begin
      int port;
      int kind;
      repeat (pick(200, 3000)) @(posedge clk);
      port = pick(0, NUM_PORTS - 1);
      kind = (with_down && i == 1) ? 4 : pick(0, 3);
      case (kind)
        0: u_sensor.inject(port, INJ_SINGLE_HI);
        1: u_sensor.inject(port, INJ_SINGLE_LO);
        2: u_sensor.inject(port, INJ_MULTI);
        3: u_sensor.inject(port, INJ_SLIP);
        default: u_sensor.inject(port, INJ_DOWN, pick(100, 400));
      endcase
    end
  endtask


  // refused transfers and a refused commit, each answer against the model
  task automatic random_apb_probes();
    logic [31:0] data;
    bit error;
    mlh_row_cfg bad;
    logic [11:0] addr[5] = '{REG_ID, 12'h030, 12'h042, REG_STATS + 12'h010, 12'h900};
    logic [11:0] glb_regs[7] = '{
        REG_ID,
        REG_BUILD,
        REG_CTRL,
        REG_IRQ_ENABLE,
        REG_GLB_LINK,
        REG_GLB_ROWS,
        REG_GLB_DMA_BASE
    };
    foreach (addr[i]) begin
      u_apb.transfer(1'b1, addr[i], 32'(pick(0, 65535)), 4'hf, data, error);
      u_apb.transfer(1'b0, addr[i], '0, '0, data, error);
    end
    // a commit still pending from the run refuses every shadow write
    u_apb.read(REG_STATUS, data);
    if (data[STATUS_COMMIT_PENDING] || data[STATUS_COMMIT_CHECKING]) begin
      u_apb.transfer(1'b1, REG_ROW_PEAK, 32'h0400_0003, 4'hf, data, error);
      return;
    end
    // read back every row register and a few table and global words
    foreach (ROW_REGS[i]) u_apb.transfer(1'b0, ROW_REGS[i], '0, '0, data, error);
    for (int i = 0; i < 4; i++) begin
      u_apb.transfer(1'b0, REG_WALK + 12'(4 * pick(0, 63)), '0, '0, data, error);
      u_apb.transfer(1'b0, REG_CAL + 12'(4 * pick(0, NUM_PIXELS - 1)), '0, '0, data, error);
    end
    foreach (glb_regs[i]) u_apb.transfer(1'b0, glb_regs[i], '0, '0, data, error);
    bad = cfg.copy();
    case (pick(
        0, 4
    ))
      4: begin
        // the largest calibration offset is not the last pixel's
        bad.coarse_width = 3;
        bad.coarse_bins  = 246;
        bad.fine_bins    = 64;
        bad.fine_width   = 1;
        bad.dither_mask  = 255;
        bad.ref_limit    = 1024;
        foreach (bad.cal[p]) bad.cal[p] = 0;
        bad.cal[pick(0, NUM_PIXELS-2)] = 2047;
      end
      0: bad.coarse_bins = 600;
      1: bad.num_taps = 0;
      2: bad.coarse_dead_span = 129;
      default: bad.fine_bins = 8;
    endcase
    // a filtered draw also reads the hold back and may break the filter rule
    if (coinc_rng != null && cfg.coinc_en) begin
      u_apb.transfer(1'b0, REG_GLB_COINC, '0, '0, data, error);
      if (coinc_rng.range(0, 1)) bad.coinc_min = 3 * coinc_rng.range(0, 1);
    end
    // a ghost draw may also break rule 14 in the refused commit
    if (ghost_rng != null && ghost_rng.range(0, 1)) begin
      bad.ghost_en   = 1'b1;
      bad.ghost_span = ghost_rng.range(0, 1) ? 0 : ghost_rng.range(9, 15);
    end
    program_set(bad);
    u_apb.write(REG_CTRL, 32'(1 << CTRL_COMMIT));
    // a shadow write while the commit is checked is refused
    u_apb.transfer(1'b1, REG_ROW_PEAK, 32'h0400_0003, 4'hf, data, error);
    repeat (NUM_PIXELS + 10) @(posedge clk);
  endtask

  // rows of one run with a commit landing mid-row
  task automatic random_run(int count, bit faults);
    mlh_row_cfg next;
    int         watch;
    cfg  = draw_cfg();
    next = draw_cfg();
    random_scene(cfg, next);
    draw_coinc_wall(cfg, next);
    draw_ghost_scene(cfg, next);
    if (ghost_rng != null)
      $display("%s: ghost %0d, D %0d, B %0d, q %0d, T %0d; then %0d, %0d, %0d, %0d, %0d", test_name,
               cfg.ghost_en, cfg.ghost_span, cfg.ghost_tol, cfg.ghost_ratio, cfg.ghost_thresh,
               next.ghost_en, next.ghost_span, next.ghost_tol, next.ghost_ratio,
               next.ghost_thresh);
    if (coinc_rng != null)
      $display("%s: filter %0d, min %0d, window %0d, totals beat %0d; then %0d, %0d, %0d, %0d",
               test_name, cfg.coinc_en, cfg.coinc_min, cfg.coinc_window, cfg.totals_beat,
               next.coinc_en, next.coinc_min, next.coinc_window, next.totals_beat);
    watch = 0;
    watch += (cfg.coarse_shots + cfg.fine_shots) * cfg.shot_period + 60_000;
    watch += (count - 1) * ((next.coarse_shots + next.fine_shots) * next.shot_period + 60_000);
    u_watchdog.limit = u_watchdog.cycle + watch;
    draw_coinc_hold(cfg, next);
    start_run(count);
    fork
      if (faults) random_faults(pick(2, 6), draw_seed % 3 == 0);
      begin
        // the commit waits for a few shots of the first row, so it lands
        // in mid-row, away from the row start
        int shots_now;
        shots_now = u_laser.shots.size();
        while (u_laser.shots.size() < shots_now + pick(2, cfg.coarse_shots - 4)) @(posedge clk);
        program_set(next);
        commit();
      end
    join
    wait_packets(count);
  endtask

  `include "dv/tb/tb_top_cover_tests.svh"
  `include "dv/tb/tb_top_overrun_tests.svh"
  `include "dv/tb/tb_top_fix_tests.svh"
  `include "dv/tb/tb_top_admit_tests.svh"
  `include "dv/tb/tb_top_interleave_tests.svh"
  `include "dv/tb/tb_top_coinc_cf_tests.svh"
  `include "dv/tb/tb_top_coinc_pace_tests.svh"
  `include "dv/tb/tb_top_coinc_physics.svh"
  `include "dv/tb/tb_top_ghost_physics.svh"
  `include "dv/tb/tb_top_coinc_tests.svh"
  `include "dv/tb/tb_top_ghost_tests.svh"
  `include "dv/tb/tb_top_retire_tests.svh"

  // ===========================================================================
  // Tests by name
  // ===========================================================================
  task automatic test_row();
    test_name = "top_row";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    apply_reset(8);
    repeat (4) @(posedge clk);
    run_rows(1);
    measure_latency(0);
  endtask

  task automatic test_rows_overlap();
    test_name = "top_rows_overlap";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    apply_reset(8);
    run_rows(3);
  endtask

  task automatic test_stall();
    test_name = "top_stall";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    u_sink.stall_percent   = 25;
    u_axi.aw_ready_percent = 70;
    u_axi.w_ready_percent  = 70;
    apply_reset(8);
    run_rows(2);
  endtask

  task automatic test_hits();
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
  endtask

  task automatic test_dither_edges();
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
  endtask

  task automatic test_edge_bins();
    test_name = "top_edge_bins";
    quick_cfg(128, 0, 16);
    default_scene(0.0002, 0.0);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      u_sensor.scene.targets[p].delete();
      u_sensor.scene.add_target(p, (p % 2) ? 8.0 : real'(cfg.coarse_range() - 8), 6.0);
    end
    apply_reset(8);
    run_rows(1);
  endtask

  task automatic test_saturate();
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
  endtask

  task automatic test_shadow();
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
  endtask

  task automatic test_all_overflow();
    // threshold 0 refuses every pixel-shot, so every record is empty
    test_name = "top_all_overflow";
    run_refused_row();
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
  endtask

  task automatic test_reset_mid();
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
  endtask

  task automatic test_apb_first();
    test_name = "top_apb_first";
    first_access_after_reset();
    u_apb.read_check(REG_BUILD, {8'd0, 8'd96, 1'b0, 3'(NUM_ECHOES), 4'(NUM_PORTS), 8'(NUM_PIXELS)});
    u_apb.read_check(REG_ROW_TIMING, 32'h04000708);
    // statistics, interrupts and status of a block that has not run
    check_rows();
  endtask

  task automatic test_dr01();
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
  endtask

  task automatic test_dr02();
    // out-of-window traffic in C(r+1) while R(r) is read out
    test_name = "top_dr02_halves";
    quick_cfg(128, 0, 16);
    default_scene(0.0015, 3.0);
    apply_reset(8);
    run_rows(3);
  endtask

  task automatic test_dr03();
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
  endtask

  task automatic test_dr05();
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
  endtask

  task automatic test_dr06();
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
  endtask

  task automatic test_dr07();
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
    check_rows();
  endtask

  task automatic test_dr08();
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
    check_rows();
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
    begin
      logic [31:0] status;
      u_apb.read(REG_IRQ_STATUS, status);
      check(status[6], "DMA_ERROR interrupt status not set");
    end
    check(u_axi.protocol_errors == 0, "AXI protocol errors");
  endtask

  task automatic test_dr08_next_row();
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
            "held burst %0d has ID %0d, row 0 fine expected", last_fine, u_axi.bursts[last_fine].id
            ));
      found = -1;
      foreach (u_axi.bursts[i]) if (found < 0 && u_axi.bursts[i].id == 4'b0100) found = i;
      check(found >= 0 && u_axi.bursts[last_fine].b_cycle > u_axi.bursts[found].aw_cycle,
            "the error response did not return after row 2 started its dump");
      check_rows();
      check(error_records(0, 8, -1) == 0 && error_records(1, 8, -1) == 0,
            "DMA error record in row 0 or row 1");
      check(error_records(2, 8, 2) == 1, $sformatf(
            "%0d SLVERR records in row 2, one expected", error_records(2, 8, 2)));
      first = u_sink.packet_start[2];
      for (int i = first + 1 + 2 * NUM_PIXELS; i < first + packet_beats(2) - 1; i++)
      if (u_sink.beats[i][123:120] == 4'd8)
        check(u_sink.beats[i][95:64] == 32'd0 && u_sink.beats[i][103:96] == 8'h02, $sformatf(
              "DMA record names row %0d ID %0d, row 0 ID 2 expected",
              u_sink.beats[i][95:64],
              u_sink.beats[i][103:96]
              ));
      read_stat(STAT_DMA_ERRORS, dma_errors);
      check(dma_errors == 1, $sformatf("DMA_ERRORS %0d", dma_errors));
    end
    check(u_axi.protocol_errors == 0, "AXI protocol errors");
  endtask

  task automatic test_strays();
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
      int           strays;
      int           dropped;
      logic [127:0] trailer;
      logic [ 31:0] status;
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
  endtask

  task automatic test_dr09();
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
    check_rows();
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
  endtask

  task automatic test_dr12();
    test_name = "top_dr12_spads16";
    quick_cfg(128, 0, 16);
    cfg.coarse_spads_log2 = 4;
    cfg.fine_spads_log2   = 4;
    cfg.shot_period       = cfg.retire_time;
    default_scene(0.0030, 1.5);
    apply_reset(8);
    run_rows(1);
    measure_accuracy(0, 1'b0);
  endtask

  task automatic test_dr13();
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
  endtask

  task automatic test_dr14();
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
  endtask

  task automatic test_dr02_discards();
    // every pixel-shot of row 1 refused while row 0 is read out, both rows
    // against the model, then row 2 back to the default threshold
    test_name = "top_dr02_discards";
    quick_cfg(128, 0, 16);
    default_scene(0.0015, 3.0);
    expect_clean = 1'b0;
    apply_reset(8);
    start_run(3);
    begin
      mlh_row_cfg refuse_all;
      mlh_row_cfg admit_all;
      refuse_all = cfg.copy();
      admit_all = cfg.copy();
      refuse_all.queue_threshold = 0;
      while (u_laser.shots.size() < 4) @(posedge clk);
      program_set(refuse_all);
      commit();
      while (u_laser.shots.size() < 32 + 4) @(posedge clk);
      program_set(admit_all);
      commit();
    end
    wait_packets(3);
    check_rows();
    for (int p = 0; p < NUM_PIXELS; p++) begin
      check(pixel_flags(1, p) [FLAG_DISCARDED] && pixel_flags(1, p) [FLAG_NO_DENOM], $sformatf(
            "row 1 pixel %0d flags 0x%02h with every pixel-shot refused", p, pixel_flags(1, p)));
      check(!pixel_flags(0, p) [FLAG_DISCARDED] && !pixel_flags(2, p) [FLAG_DISCARDED], $sformatf(
            "pixel %0d of row 0 or 2 flagged discarded", p));
    end
  endtask

  task automatic test_dr04();
    // three quarters of one pixel's fine pixel-shots discarded as orphans,
    // so its fine denominator is a quarter of the coarse one
    test_name = "top_dr04_fine_discards";
    quick_cfg(128, 0, 16);
    cfg.coarse_dead_span = 8;
    cfg.fine_dead_span   = 0;
    default_scene(0.0004, 0.0);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      u_sensor.scene.add_target(p, 700.0 + 13.0 * (p % 16), 5.0);
      u_sensor.scene.add_target(p, 760.0 + 13.0 * (p % 16), 3.0);
    end
    u_sensor.scene.spads      = 2;
    u_sensor.scene.dead_steps = 200;
    u_sensor.strip_pixel      = 9;
    u_sensor.strip_from       = 16 + 4;
    u_sensor.strip_every      = 1;
    expect_clean              = 1'b0;
    u_monitor.check_contract  = 1'b0;
    apply_reset(8);
    run_rows(1);
    check(model.rows[0].denom[1][9] == 4 && model.rows[0].denom[0][9] == 16, $sformatf(
          "pixel 9 denominators %0d and %0d, 16 and 4 intended",
          model.rows[0].denom[0][9],
          model.rows[0].denom[1][9]
          ));
    check(pixel_flags(0, 9) [FLAG_DISCARDED], "pixel 9 not flagged discarded");
  endtask

  task automatic test_dr15();
    // the same return time on every pixel, so every bank takes one word
    test_name = "top_dr15_flat";
    quick_cfg(128, 0, 16);
    default_scene(0.0002, 0.0);
    for (int p = 0; p < NUM_PIXELS; p++) u_sensor.scene.add_target(p, 900.0, 8.0);
    u_sensor.scene.pulse_sigma = 2.0;
    cfg.shot_period = cfg.retire_time;
    apply_reset(8);
    run_rows(1);
  endtask

  task automatic test_dr16_seed();
    // a strong return just before a fine window, with the dead time of one
    // SPAD reaching into the window
    test_name = "top_dr16_seed";
    quick_cfg(128, 0, 16);
    cfg.num_windows      = (NUM_ECHOES > 1) ? 2 : 1;
    cfg.coarse_dead_span = 12;
    cfg.fine_dead_span   = 40;
    default_scene(0.0003, 0.0);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      u_sensor.scene.add_target(p, 800.0 + 7.0 * p, 6.0);
      u_sensor.scene.add_target(p, 870.0 + 7.0 * p, 2.0);
    end
    u_sensor.scene.spads      = 1;
    u_sensor.scene.dead_steps = 128;
    apply_reset(8);
    run_rows(1);
  endtask

  task automatic test_err_overflow();
    // twenty invalid shots in one row, more error records than a queue holds
    test_name = "top_err_overflow";
    quick_cfg(128, 0, 16);
    default_scene(0.0004, 3.0);
    for (int i = 1; i <= 20; i++) u_laser.drop_strobe.push_back(i);
    expect_clean = 1'b0;
    u_monitor.check_contract = 1'b0;
    apply_reset(8);
    run_rows(1);
    check(stat_seen[STAT_ERR_DROPPED] == 4, $sformatf(
          "%0d error records lost, 4 intended", stat_seen[STAT_ERR_DROPPED]));
  endtask

  task automatic test_dr14_plateau();
    // A 64-step burst every shot with one SPAD and whole-window dead spans:
    // the coarse seed alone exceeds the fine live count, so every fine bin
    // of the window clamps, the filtered values are equal and the parabola
    // denominator is zero. The centroid must take over.
    test_name = "top_dr14_plateau";
    quick_cfg(128, 0, 16);
    cfg.interp_parabola   = 1'b1;
    cfg.num_taps          = 1;
    cfg.taps              = '{1, 0, 0, 0, 0, 0, 0, 0};
    cfg.fine_bins         = 16;
    cfg.fine_width        = 1;
    cfg.coarse_dead_span  = 0;
    cfg.fine_dead_span    = 0;
    cfg.coarse_spads_log2 = 0;
    cfg.fine_spads_log2   = 0;
    cfg.shot_period       = cfg.retire_time;
    default_scene(0.0002, 3.0);
    u_sensor.scene.ambient[4] = 0.0;
    u_sensor.scene.targets[4].delete();
    u_sensor.scene.burst_pixel = 4;
    u_sensor.scene.burst_start = 640;
    u_sensor.scene.burst_every = 1;
    apply_reset(8);
    run_rows(1);
    begin
      mlh_lane_echo e;
      e = model.rows[0].record[4].window[0];
      check(e.found && e.y_prev == e.y_peak && e.y_next == e.y_peak, $sformatf(
            "pixel 4 window 0 is no plateau: found %0d, filtered %0d %0d %0d",
            e.found,
            e.y_prev,
            e.y_peak,
            e.y_next
            ));
    end
  endtask

  task automatic test_random();
    // a random legal row set, scene, faults and backpressure for each seed
    if (!$value$plusargs("rand_seed=%d", draw_seed)) $fatal(1, "test random needs +rand_seed=N");
    test_name = $sformatf("top_rand_%0d", draw_seed);
    rand_rng  = new(64'h7a3d_5eed_0000_0000 + draw_seed);
    // only seeds listed with +rand_coinc draw filter settings, so the seeds
    // of earlier releases keep their stimulus
    if ($test$plusargs("rand_coinc")) coinc_rng = new(64'hc01c_5eed_0000_0000 + draw_seed);
    if ($test$plusargs("rand_ghost")) ghost_rng = new(64'h6057_5eed_0000_0000 + draw_seed);
    // the mode comes from a generator of its own, so a seed draws every
    // other setting as it did before the mode existed
    if (!interleave_mode) begin
      mlh_tb_rng mode_rng;
      mode_rng        = new(64'h1ea7_3d00_0000_0000 + draw_seed);
      interleave_mode = mode_rng.range(0, 1);
    end
    u_sensor.reseed(64'h5eed_5a11_0000_0000 + draw_seed);
    expect_clean = 1'b0;
    u_monitor.check_contract = 1'b0;
    u_sink.stall_percent = pick(0, 50);
    if (pick(0, 3) == 0) begin
      u_sink.long_every  = pick(500, 4000);
      u_sink.long_length = pick(20, 300);
    end
    u_axi.aw_ready_percent = pick(30, 100);
    u_axi.w_ready_percent  = pick(30, 100);
    u_axi.b_delay_max      = pick(0, 40);
    if (pick(0, 2) == 0) u_axi.inject(pick(0, 60), pick(0, 1) ? 2'b10 : 2'b11);
    repeat (pick(0, 3)) u_laser.drop_strobe.push_back(pick(0, 50));
    if (pick(0, 3) == 0) begin
      u_laser.late_shot.push_back(pick(0, 50));
      u_laser.late_cycles = 160;
    end
    apply_reset(8);
`ifndef MLH_GLS
    // walls of the filter draws and retroreflectors can fill a bank queue past
    // its threshold
    if (coinc_rng != null || ghost_rng != null) begin
      model.admissions       = u_admit_monitor.log;
      u_admit_monitor.enable = 1'b1;
    end
`endif

    // reset in mid-traffic, then an access in the first cycle after it
    if (draw_seed % 4 == 3) begin
      cfg = draw_cfg();
      random_scene(cfg, cfg);
      draw_coinc_hold(cfg, cfg);
      start_run(1);
      while (u_laser.shots.size() < pick(3, 12)) @(posedge clk);
      first_access_after_reset();
      u_sink.beats.delete();
      u_sink.lasts.delete();
      u_sink.beat_cycle.delete();
      u_sink.packet_start.delete();
      u_sink.packets = 0;
      u_laser.shots.delete();
      u_sensor.sent.delete();
      fire_cycles.delete();
    end

    // a PRBS run, pattern words instead of events, single and multi-bit words
    if (draw_seed % 5 == 2) begin
      u_apb.write(REG_GLB_LINK, 32'h0020_0801);
      u_sensor.enable = 1'b0;
      repeat (4) @(posedge clk);
      u_sensor.prbs_mode = 1'b1;
      fork
        random_run(pick(1, 2), 1'b0);
        begin
          repeat (pick(50, 500)) @(posedge clk);
          u_sensor.inject(pick(0, NUM_PORTS - 1), INJ_SINGLE_HI);
          repeat (pick(50, 500)) @(posedge clk);
          u_sensor.inject(pick(0, NUM_PORTS - 1), INJ_MULTI);
        end
      join
    end else begin
      random_run(2, 1'b1);
    end
    random_apb_probes();
    check_rows();
    if (coinc_rng != null || ghost_rng != null) coinc_check_admissions();
    if (ghost_rng != null) begin
      foreach (model.rows[r]) ghost_check_row_notes(r);
      ghost_check_stream();
    end
  endtask

`ifndef MLH_GLS
  task automatic test_dr16();
    // a strong return 6 ns before a weaker one, inside the dead span of the
    // weaker one's fine window
    test_name   = "top_dr16_seed_leave";
    probe_lanes = 1'b1;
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
    check_fine_correction(model.rows[0]);
  endtask
`else
  task automatic test_dr16();
    $fatal(1, "test dr16 reads block internals, which a netlist does not keep");
  endtask
`endif

  task automatic test_lane_err();
    // every pixel-shot refused, so every pixel has D = 0 in both passes
    test_name = "top_lane_zero_denom";
    run_refused_row();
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
  endtask

  task automatic test_empty_window();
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
  endtask

  // a measurement setting from the plusargs, required where it has no default
  function automatic int meas_setting(string name, int fallback = -1);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    if (fallback < 0) $fatal(1, "test meas needs +%s=N", name);
    return fallback;
  endfunction

  task automatic test_meas();
    // throughput, zoom and row latency and accuracy over one or more rows
    begin
      int    rows_run;
      int    targets;
      int    period;
      int    range;
      real   zoom_worst;
      real   row_worst;
      int    photon_seed;
      string measure_name;
      int    bin_count;
      int    bin_width;
      int    shot_count;
      int    fine_bin_width;
      photon_seed    = 0;
      bin_count      = meas_setting("meas_bins");
      bin_width      = meas_setting("meas_width");
      shot_count     = meas_setting("meas_shots");
      fine_bin_width = meas_setting("meas_fine_width");
      rows_run       = meas_setting("meas_rows", 1);
      targets        = meas_setting("meas_targets", 1);
      period         = meas_setting("meas_period", 1125);
      test_name      = $sformatf("top_meas_b%0d_w%0d", bin_count, bin_width);
      if (fine_bin_width != bin_width) test_name = $sformatf("%s_f%0d", test_name, fine_bin_width);
      if (period != 1125) test_name = $sformatf("%s_p%0d", test_name, period);
      test_name = $sformatf("%s_s%0d", test_name, shot_count);
      if (interleave_mode) test_name = {"top_meas_il_", test_name.substr(9, test_name.len() - 1)};
      quick_cfg(bin_count, bin_width, shot_count);
      cfg.fine_bins = 64;
      cfg.fine_width = fine_bin_width;
      // pile-up correction for the 16 SPADs a pixel of the scene
      cfg.coarse_spads_log2 = 4;
      cfg.fine_spads_log2 = 4;
      if ($test$plusargs("meas_coinc")) begin
        // filtered row, dead spans that cover the scene's 64-step dead time
        test_name            = {"top_meas_cf_", test_name.substr(9, test_name.len() - 1)};
        cfg.coinc_en         = 1'b1;
        cfg.coinc_min        = meas_setting("meas_coinc_min", 1);
        cfg.coinc_window     = 16;
        cfg.totals_beat      = 1'b1;
        cfg.coarse_dead_span = (64 + (16 << bin_width) - 1) / (16 << bin_width);
        cfg.fine_dead_span   = 64 >> fine_bin_width;
      end
      if ($test$plusargs("meas_ghost")) begin
        // ghost row, dead spans that cover the scene's 64-step dead time; T
        // lies between the blooms and the resolved sources, and q rejects a
        // 2% bloom of a saturated source at 1,024 shots
        test_name            = {"top_meas_gr_", test_name.substr(9, test_name.len() - 1)};
        if ($test$plusargs("meas_ghost_spread")) test_name = {test_name, "_spread"};
        cfg.ghost_en         = 1'b1;
        cfg.ghost_thresh     = 256;
        cfg.ghost_ratio      = 64;
        cfg.ghost_span       = 2;
        cfg.ghost_tol        = 1;
        cfg.coarse_dead_span = (64 + (16 << bin_width) - 1) / (16 << bin_width);
        cfg.fine_dead_span   = 64 >> fine_bin_width;
      end
      if ($test$plusargs("meas_one_spad")) meas_one_spad_cfg();
      if ($test$plusargs("meas_coarse_dump")) begin
        test_name       = {"top_dr10_", test_name.substr(4, test_name.len() - 1)};
        cfg.dump_coarse = 1'b1;
      end else begin
        cfg.dump_coarse = 1'b0;
      end
      // a retire time above the rule minimum, such as that of a longer link
      cfg.retire_time = meas_setting("meas_retire", cfg.retire_time);

      // 8 tags in flight bound the shot rate at one shot an eighth retire time
      cfg.shot_period = period;
      if (cfg.retire_time > 8 * cfg.shot_period) cfg.shot_period = cfg.retire_time / 8 + 1;

      // six signal photons a shot split over the targets, two ambient a gate
      default_scene(0.0, 6.0);
      if ($test$plusargs("meas_reseed")) begin
        // photons drawn from the test seed, so seeds add independent echoes
        photon_seed = $urandom;
        u_sensor.reseed(longint'(photon_seed));
      end
      range = cfg.coarse_range();
      for (int p = 0; p < NUM_PIXELS && targets > 1; p++) begin
        u_sensor.scene.targets[p].delete();
        for (int k = 0; k < targets; k++) begin
          int slot;
          int offset;
          slot   = range / targets;
          offset = (p * 977) % (slot / 4) - slot / 8;
          // a filtered row needs extended targets, so groups of four adjacent
          // pixels share each target time
          if (cfg.coinc_en) offset = ((p / 4) * 977) % (slot / 4) - slot / 8;
          u_sensor.scene.add_target(p, real'(slot * k + slot / 2 + offset), 6.0 / real'(targets));
        end
      end
      if (cfg.ghost_en) begin
        // a retroreflector of 2 photons a SPAD every 16 pixels, centred in a
        // bin between the targets, with 2% blooms on two pixels each side;
        // every 17 pixels puts each in a bank of its own
        int step;
        step = $test$plusargs("meas_ghost_spread") ? 17 : 16;
        for (int p = 9; p < NUM_PIXELS; p += step) begin
          int  width;
          real at;
          width = 16 << bin_width;
          at    = real'(range / 4 * ((p / 16) % 2 == 0 ? 1 : 3));
          at    = ($floor(at / real'(width)) + 0.5) * real'(width);
          u_sensor.scene.add_retro(p, at, 2.0 * real'(u_sensor.scene.spads), 2, 0.02);
        end
      end
      for (int p = 0; p < NUM_PIXELS; p++)
      u_sensor.scene.ambient[p] = 2.0 / real'(u_sensor.scene.gate_steps);
      u_sensor.scene.burst_pixel = 17;
      u_sensor.scene.burst_start = range / 2;
      u_sensor.scene.burst_every = 4;
      if ($test$plusargs("meas_late")) begin
        // a burst at the end of the window on every shot, so the last shot's
        // events reach the ports at the end of the retire time
        test_name                  = {test_name, "_late"};
        u_sensor.scene.burst_start = range - u_sensor.scene.burst_events;
        u_sensor.scene.burst_every = 1;
      end
      u_sink.stall_percent = 25;
      if ($test$plusargs("meas_one_spad")) meas_one_spad_scene();

      // both passes of every row, their readout and the register setup
      u_watchdog.limit = longint'(rows_run) *
          (longint'(cfg.coarse_shots + cfg.fine_shots) * cfg.shot_period + 40_000) + 60_000;
      u_fire.shot_period      = cfg.shot_period;
      u_fire.coarse_shots     = cfg.coarse_shots;
      u_fire.check_boundaries = interleave_mode;
      apply_reset(8);
      run_rows(rows_run);

      zoom_worst = 0.0;
      row_worst  = 0.0;
      for (int r = 0; r < rows_run; r++) begin
        real zoom_us;
        real row_us;
        int  last;
        last = ((r + 1 < u_sink.packet_start.size()) ? u_sink.packet_start[r + 1] :
                u_sink.beats.size()) - 1;
        zoom_us = real'(model.rows[r].first_fire[1] - model.rows[r].last_fire[0]) * CLK_PERIOD_NS /
            1000.0;
        row_us = real'(u_sink.beat_cycle[last] - model.rows[r].last_fire[1]) * CLK_PERIOD_NS / 1000.0;
`ifndef MLH_GLS
        // interleaved: from the last coarse fire to the zoom-done pulse of
        // the row, and from the last fine fire to the trailer, by o_fire_row
        begin
          longint last_coarse;
          longint last_fine;
          last_coarse = u_fire.last_fire(r, 1'b0);
          last_fine   = u_fire.last_fire(r, 1'b1);
          $display("%s row %0d: last coarse fire %0d, zoom done %0d, first fine fire %0d, last fine fire %0d, trailer %0d",
                   test_name, r, last_coarse,
                   (r < zoom_done_cycles.size()) ? zoom_done_cycles[r] : -1,
                   model.rows[r].first_fire[1], last_fine, u_sink.beat_cycle[last]);
          if (interleave_mode) begin
            check(r < zoom_done_cycles.size() && last_coarse >= 0 && last_fine >= 0, $sformatf(
                  "row %0d: no zoom decision or no fire of the row to measure from", r));
            if (r < zoom_done_cycles.size())
              zoom_us = real'(zoom_done_cycles[r] - last_coarse) * CLK_PERIOD_NS / 1000.0;
            row_us = real'(u_sink.beat_cycle[last] - last_fine) * CLK_PERIOD_NS / 1000.0;
          end
        end
`endif
        if (zoom_us > zoom_worst) zoom_worst = zoom_us;
        if (row_us > row_worst) row_worst = row_us;
      end
      measure($sformatf("%s_zoom_latency", test_name), zoom_worst, "us", 12.0, 1'b1);
      measure($sformatf("%s_row_latency", test_name), row_worst, "us", 15.0, 1'b1);
      u_fire.report(test_name, 2 * rows_run - 1);

      // each row is compared on its own, the run summary adds the rows up
      measure_name = test_name;
      for (int r = 0; r < rows_run; r++) begin
        string name;
        int    code;
        // the file name carries the photon seed, so two seeds can run at once
        test_name = $sformatf("%s_%08h", measure_name, photon_seed);
        name = write_accuracy_file(model.rows[r], r);
        test_name = measure_name;
        code = $system(
            $sformatf(
                "python3 dv/model/accuracy.py --measure --name %s_accuracy_row%0d %s",
                test_name,
                r,
                name
            )
        );
        check(code == 0, $sformatf("floating-point model exit code %0d on %s", code, name));
      end
      if ($test$plusargs("meas_judge")) meas_judge_accuracy(measure_name, rows_run, photon_seed);
    end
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
      // slot 78, PASS_WAIT
      read_stat(78, value);
      u_fire.check_pass_wait(longint'(unsigned'(value)));
      if ($test$plusargs("meas_ghost")) begin
        // slot 80, GHOSTS, so that the blooms were there to reject
        read_stat(80, value);
        $display("%s: %0d ghosts rejected", test_name, value);
        check(value > 0, "ghost row measured with no ghost rejected");
      end
      $display("%s: %0d events sent in %0d shots", test_name, received, u_laser.shots.size());
    end
  endtask

  initial begin
    rst_n = 1'b0;
    u_watchdog.limit = 400_000;
    u_sensor.enable = 1'b1;
    repeat (1) @(posedge clk);
    wait (cfg != null);

    if (!$value$plusargs("test=%s", test_selected)) $fatal(1, "no test named, +test=NAME expected");
    case (test_selected)
      "row":           test_row();
      "rows_overlap":  test_rows_overlap();
      "stall":         test_stall();
      "hits":          test_hits();
      "dither_edges":  test_dither_edges();
      "edge_bins":     test_edge_bins();
      "saturate":      test_saturate();
      "shadow":        test_shadow();
      "all_overflow":  test_all_overflow();
      "reset_mid":     test_reset_mid();
      "apb_first":     test_apb_first();
      "dr01":          test_dr01();
      "dr02":          test_dr02();
      "dr03":          test_dr03();
      "dr05":          test_dr05();
      "dr06":          test_dr06();
      "dr07":          test_dr07();
      "dr08":          test_dr08();
      "dr08_next_row": test_dr08_next_row();
      "strays":        test_strays();
      "dr09":          test_dr09();
      "dr12":          test_dr12();
      "dr13":          test_dr13();
      "dr14":          test_dr14();
      "dr02_discards": test_dr02_discards();
      "dr04":          test_dr04();
      "dr15":          test_dr15();
      "dr16_seed":     test_dr16_seed();
      "err_overflow":  test_err_overflow();
      "dr14_plateau":  test_dr14_plateau();
      "random":        test_random();
      "dr16":          test_dr16();
      "lane_err":      test_lane_err();
      "empty_window":  test_empty_window();
      "meas":          test_meas();
      "cover_commit":  cover_commit_phases();
      "cover_slip":    cover_slip_upper();
      "cover_bursts":  cover_port_bursts();
      "cover_dma":     cover_dma_same_slot();
      "cover_rows":    cover_row_ends();
      "cover_relock":  cover_relock_parities();
      "overrun":       test_overrun();
      "fix":           fix_test();
      "admit":         admit_test();
      "il":            interleave_test();
      "coinc_cf":      coinc_cf_test();
      "coinc_phys":    coinc_physics_test();
      "ghost_phys":    ghost_physics_test();
      "coinc":         coinc_test();
      "ghost":         ghost_test();
      "retire_edge":   retire_last_live_test();
      default:         $fatal(1, "unknown test '%s'", test_selected);
    endcase

    errors += u_apb.failures + u_sink.protocol_errors + u_axi.protocol_errors + u_fire.errors;
    if (u_monitor.check_contract) errors += u_monitor.contract_errors;
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule

