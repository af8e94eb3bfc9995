// =============================================================================
// tb_regs.sv : register block against a model written from the register map
// =============================================================================

module tb_regs;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

`ifdef SMALL
  localparam int NP = 32;
  localparam int NPORT = 2;
  localparam int NE = 2;
`else
  localparam int NP = 128;
  localparam int NPORT = 8;
  localparam int NE = 4;
`endif

  localparam int CHECK_CYCLES = NP + 4;
  localparam int WATCHDOG = 400000;

  // ---------------------------------------------------------------------------
  // Map, typed in from the register map tables
  // ---------------------------------------------------------------------------
  localparam logic [11:0] A_ID = 12'h000, A_BUILD = 12'h004, A_CTRL = 12'h008, A_STATUS = 12'h00C;
  localparam logic [11:0] A_RULES = 12'h010, A_CROW = 12'h014, A_ISTAT = 12'h018, A_IEN = 12'h01C;
  localparam logic [11:0] A_LINK = 12'h020, A_ROWS = 12'h024, A_DMA = 12'h028, A_COINC = 12'h02C;
  localparam logic [11:0] A_ROW = 12'h040, A_WALK = 12'h400, A_STATS = 12'h600, A_CAL = 12'h800;
  localparam int NROW = 13;

  localparam int R_COARSE = 0, R_FINE = 1, R_TIMING = 2, R_REF = 3, R_SHOT = 4, R_PILEUP = 5;
  localparam int R_AMBIENT = 6, R_PEAK = 7, R_TAPS_LO = 8, R_TAPS_HI = 9, R_DUMP = 10;
  localparam int R_COINC = 11, R_GHOST = 12;

  // build parameter of the hold and the clock-independent minimum
  localparam int HOLD_MAX = 480;
  localparam int HOLD_MIN = 464;

  localparam logic [31:0] ROW_MASK[NROW] = '{
      32'h07FF33FF,
      32'h07FF737F,
      32'hFFFFFFFF,
      32'h7FFFFFFF,
      32'h00003FFF,
      32'h03FF7F77,
      32'hFFFF03FF,
      32'hFFFF010F,
      32'hFFFFFFFF,
      32'hFFFFFFFF,
      32'h00000003,
      32'h0001FF31,
      32'hFFFFFF71
  };

  function automatic logic [31:0] row_reset(int idx);
    case (idx)
      R_COARSE:  return 32'h00401100;
      R_FINE:    return 32'h00400120 | (NE << 12);
      R_TIMING:  return 32'h04000708;
      R_REF:     return 32'h04000040;
      R_SHOT:    return 32'h000030FF;
      R_AMBIENT: return 32'h00010020;
      R_PEAK:    return 32'h04000003;
      R_TAPS_LO: return 32'h00010201;
      R_COINC:   return 32'h00001010;
      R_GHOST:   return 32'h40040210;
      default:   return 32'h0;
    endcase
  endfunction

  // rule bits
  localparam int B_CBINS = 0, B_FBINS = 1, B_CSHOTS = 2, B_FSHOTS = 3, B_WIN = 4, B_TAPS = 5;
  localparam int B_SPADS = 6, B_RANGE = 7, B_REFTO = 8, B_RETIRE = 9, B_SPAN = 10;
  localparam int B_DEAD = 11, B_MIN_SIGNAL = 12, B_COINC = 13, B_GHOST = 14;
  localparam int NRULES = 15;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                                       clk = 1'b0;
  logic                                                       rst_n;
  logic                                                       psel;
  logic                                                       penable;
  logic                                                       pwrite;
  logic         [         11:0]                               paddr;
  logic         [         31:0]                               pwdata;
  logic         [          3:0]                               pstrb;
  logic         [          2:0]                               pprot;
  logic         [         31:0]                               prdata;
  logic                                                       pready;
  logic                                                       pslverr;
  row_cfg_t     [          1:0]                               row_cfg;
  logic         [          1:0][          NP-1:0][ CAL_W-1:0] cal;
  logic         [          1:0][WALK_ENTRIES-1:0][WALK_W-1:0] walk;
  glb_cfg_t                                                   glb_cfg;
  logic                                                       run_start;
  logic                                                       run_stop;
  logic                                                       stats_clear;
  logic                                                       row_start;
  logic                                                       row_parity;
  logic         [         15:0]                               row_number;
  logic                                                       run_busy;
  logic                                                       run_interleave;
  logic                                                       run_interleaved;
  logic         [    NPORT-1:0]                               port_down;
  logic         [NUM_STATS-1:0][            31:0]             stats;
  logic         [  NUM_IRQ-1:0]                               irq_pulse;
  logic                                                       irq;

  // slots and interrupt bits of the testbench onto the block's named inputs
  port_stats_t  [    NPORT-1:0]                               port_stats;
  block_stats_t                                               block_stats;
  irq_events_t                                                irq_event;

  always_comb begin
    for (int p = 0; p < NPORT; p++) begin
      port_stats[p].single      = stats[8*p+STAT_P_SINGLE];
      port_stats[p].multi       = stats[8*p+STAT_P_MULTI];
      port_stats[p].slip        = stats[8*p+STAT_P_SLIP];
      port_stats[p].down        = stats[8*p+STAT_P_DOWN];
      port_stats[p].prbs_single = stats[8*p+STAT_P_PRBS_SINGLE];
      port_stats[p].prbs_multi  = stats[8*p+STAT_P_PRBS_MULTI];
      port_stats[p].overrun     = stats[8*p+STAT_P_OVERRUN];
      port_stats[p].down_shots  = stats[8*p+STAT_P_DOWN_SHOTS];
    end
    block_stats.shots          = stats[STAT_SHOTS];
    block_stats.invalid_shots  = stats[STAT_INVALID_SHOTS];
    block_stats.stray_strobes  = stats[STAT_STRAY_STROBES];
    block_stats.late_events    = stats[STAT_LATE_EVENTS];
    block_stats.orphans        = stats[STAT_ORPHANS];
    block_stats.discards       = stats[STAT_DISCARDS];
    block_stats.out_of_window  = stats[STAT_OUT_OF_WINDOW];
    block_stats.saturations    = stats[STAT_SATURATIONS];
    block_stats.binned         = stats[STAT_BINNED];
    block_stats.rows           = stats[STAT_ROWS];
    block_stats.err_dropped    = stats[STAT_ERR_DROPPED];
    block_stats.dma_errors     = stats[STAT_DMA_ERRORS];
    block_stats.invalid_events = stats[STAT_INVALID_EVENTS];
    block_stats.echoes         = stats[STAT_ECHOES];
    block_stats.pass_wait      = stats[STAT_PASS_WAIT];
    block_stats.coinc_rejects  = stats[STAT_COINC_REJECTS];
    block_stats.ghosts         = stats[STAT_GHOSTS];
    irq_event.row_done         = irq_pulse[IRQ_ROW_DONE];
    irq_event.run_done         = irq_pulse[IRQ_RUN_DONE];
    irq_event.err_overflow     = irq_pulse[IRQ_ERR_OVERFLOW];
    irq_event.dma_error        = irq_pulse[IRQ_DMA_ERROR];
    irq_event.overrun          = irq_pulse[IRQ_OVERRUN];
  end

  // a slot with a counter behind it in this build
  function automatic bit stat_driven(int slot);
    return (slot < 8 * NPORT) || (slot >= STAT_SHOTS && slot <= STAT_GHOSTS);
  endfunction

  always #1 clk = ~clk;

  mlh_regs #(
      .NUM_PIXELS(NP),
      .NUM_PORTS(NPORT),
      .NUM_ECHOES(NE),
      .COINC_HOLD_MAX(HOLD_MAX)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .i_pprot          (pprot),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_row_cfg        (row_cfg),
      .o_cal            (cal),
      .o_walk           (walk),
      .o_glb_cfg        (glb_cfg),
      .o_run_start      (run_start),
      .o_run_interleave (run_interleave),
      .o_run_stop       (run_stop),
      .o_stats_clear    (stats_clear),
      .i_row_start      (row_start),
      .i_row_parity     (row_parity),
      .i_row_number     (row_number),
      .i_run_busy       (run_busy),
      .i_run_interleaved(run_interleaved),
      .i_port_down      (port_down),
      .i_port_stats     (port_stats),
      .i_stats          (block_stats),
      .i_irq_event      (irq_event),
      .o_irq            (irq)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  string test_name;
  int cyc = 0;

  always @(posedge clk) cyc <= cyc + 1;

  initial begin
    wait (cyc == WATCHDOG);
    $error("watchdog: %0d cycles", WATCHDOG);
    $finish;
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Model of the shadow and active sets
  // ---------------------------------------------------------------------------
  logic [31:0] sh_row[NROW];
  int sh_walk[WALK_ENTRIES];
  int sh_cal[NP];
  logic [31:0] act_row[2][NROW];
  int act_walk[2][WALK_ENTRIES];
  int act_cal[2][NP];
  bit latest_parity;  // parity of the latest row start

  bit cm_active;  // commit requested and not yet resolved
  bit cm_ok;  // model rules passed
  int cm_done_cyc;  // first cycle with pending or refused visible
  logic [NRULES-1:0] cm_rules;
  bit cm_refused;
  logic [15:0] cm_row;
  int loads;

  // GLB_COINC as held, and the hold of the run as taken at its start
  logic [31:0] hold_model;
  logic [9:0] run_hold_model;

  function automatic void model_reset();
    for (int i = 0; i < NROW; i++) sh_row[i] = row_reset(i);
    foreach (sh_walk[i]) sh_walk[i] = 0;
    foreach (sh_cal[i]) sh_cal[i] = 0;
    for (int p = 0; p < 2; p++) begin
      act_row[p]  = sh_row;
      act_walk[p] = sh_walk;
      act_cal[p]  = sh_cal;
    end
    latest_parity  = 0;
    cm_active      = 0;
    cm_ok          = 0;
    cm_rules       = '0;
    cm_refused     = 0;
    cm_row         = '0;
    hold_model     = 32'h1D8;
    run_hold_model = 10'd472;
  endfunction

  function automatic bit model_locked(input int at_cyc);
    return cm_active && (at_cyc < cm_done_cyc || cm_ok);
  endfunction

  function automatic bit model_pending(input int at_cyc);
    return cm_active && cm_ok && at_cyc >= cm_done_cyc;
  endfunction

  function automatic int sext(input logic [31:0] value, input int width);
    logic [31:0] shifted;
    shifted = value << (32 - width);
    return $signed(shifted) >>> (32 - width);
  endfunction

  function automatic row_cfg_t unpack(input logic [31:0] w[NROW]);
    row_cfg_t c;
    c                   = '0;
    c.coarse_bins       = w[0][9:0];
    c.coarse_width      = w[0][13:12];
    c.coarse_shots      = w[0][26:16];
    c.fine_bins         = w[1][6:0];
    c.fine_width        = w[1][9:8];
    c.num_windows       = w[1][14:12];
    c.fine_shots        = w[1][26:16];
    c.shot_period       = w[2][15:0];
    c.retire_time       = w[2][31:16];
    c.ref_timeout       = w[3][15:0];
    c.ref_limit         = w[3][30:16];
    c.dither_mask       = w[4][7:0];
    c.queue_threshold   = w[4][13:8];
    c.coarse_spads_log2 = w[5][2:0];
    c.fine_spads_log2   = w[5][6:4];
    c.fine_dead_span    = w[5][14:8];
    c.coarse_dead_span  = w[5][25:16];
    c.ambient_min_bins  = w[6][9:0];
    c.min_signal        = w[6][31:16];
    c.num_taps          = w[7][3:0];
    c.interp_parabola   = w[7][8];
    c.k_thresh          = w[7][31:16];
    for (int t = 0; t < 4; t++) begin
      c.taps[t]   = w[8][8*t+:8];
      c.taps[4+t] = w[9][8*t+:8];
    end
    c.dump_coarse  = w[10][0];
    c.dump_fine    = w[10][1];
    c.coinc_en     = w[11][0];
    c.coinc_min    = w[11][5:4];
    c.coinc_window = w[11][15:8];
    c.totals_beat  = w[11][16];
    c.ghost_en     = w[12][0];
    c.ghost_tol    = w[12][6:4];
    c.ghost_span   = w[12][11:8];
    c.ghost_ratio  = w[12][19:12];
    c.ghost_thresh = w[12][31:20];
    return c;
  endfunction

  function automatic logic [NRULES-1:0] model_rules();
    row_cfg_t c;
    logic [NRULES-1:0] r;
    int cmax, sum, span, cbin;
    c    = unpack(sh_row);
    cmax = 0;
    foreach (sh_cal[i]) if (sh_cal[i] > cmax) cmax = sh_cal[i];
    sum = (int'(c.coarse_bins) << (4 + c.coarse_width)) + c.dither_mask + c.ref_limit + cmax;
    span = int'(c.fine_bins) << c.fine_width;
    cbin = 16 << c.coarse_width;
    r = '0;
    r[B_CBINS] = c.coarse_bins < 128 || c.coarse_bins > 512;
    r[B_FBINS] = c.fine_bins < 16 || c.fine_bins > 64;
    r[B_CSHOTS] = c.coarse_shots < 16 || c.coarse_shots > 1024;
    r[B_FSHOTS] = c.fine_shots < 16 || c.fine_shots > 1024;
    r[B_WIN] = c.num_windows < 1 || c.num_windows > NE;
    r[B_TAPS] = c.num_taps < 1 || c.num_taps > 8;
    r[B_SPADS] = c.coarse_spads_log2 > 4 || c.fine_spads_log2 > 4;
    r[B_RANGE] = sum > 32768;
    r[B_REFTO] = c.ref_timeout >= c.shot_period;
    r[B_RETIRE] = c.retire_time <= c.ref_timeout;
    r[B_SPAN] = span < cbin;
    r[B_DEAD] = c.coarse_dead_span > 128;
    r[B_MIN_SIGNAL] = c.min_signal == 0;
    r[B_COINC] = c.coinc_en && (c.coinc_min == 0 || c.coinc_min == 3 ||
                                c.coarse_dead_span == 0 || c.fine_dead_span == 0);
    r[B_GHOST] = c.ghost_en && (c.ghost_span == 0 || c.ghost_span > 8);
    return r;
  endfunction

  // Active set outputs against the model, every cycle
  bit mon_on = 0;
  always @(posedge clk) begin
    #0.5;
    if (mon_on && rst_n) begin
      for (int p = 0; p < 2; p++) begin
        if (row_cfg[p] !== unpack(act_row[p])) begin
          errors++;
          $error("cycle %0d: active row set %0d differs from the model", cyc, p);
        end
        for (int i = 0; i < WALK_ENTRIES; i++) begin
          if (walk[p][i] !== 16'(act_walk[p][i])) begin
            errors++;
            $error("cycle %0d: active walk %0d[%0d] %h, model %h", cyc, p, i, walk[p][i],
                   16'(act_walk[p][i]));
          end
        end
        for (int i = 0; i < NP; i++) begin
          if (cal[p][i] !== 12'(act_cal[p][i])) begin
            errors++;
            $error("cycle %0d: active cal %0d[%0d] %h, model %h", cyc, p, i, cal[p][i],
                   12'(act_cal[p][i]));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  int last_a1;  // first access cycle of the latest transfer
  int last_done;  // completing cycle of the latest transfer

  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    last_a1 = cyc;
    waits   = 0;
    while (!pready) begin
      waits++;
      if (waits > 8) begin
        errors++;
        $error("no PREADY at %h", addr);
        break;
      end
      @(negedge clk);
    end
    check(waits == 1, $sformatf("%0d wait states at %h, one expected", waits, addr));
    last_done = cyc;
    rdata     = prdata;
    err       = pslverr;
  endtask

  task automatic apb_idle();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'($urandom);
    pwdata  = $urandom;
    pstrb   = 4'($urandom);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                    output bit err);
    logic [31:0] unused;
    apb_xfer(1'b1, addr, data, strb, unused, err);
    apb_idle();
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, output bit err);
    apb_xfer(1'b0, addr, '0, '0, data, err);
    apb_idle();
  endtask

  task automatic wr_ok(input logic [11:0] addr, input logic [31:0] data);
    bit err;
    wr(addr, data, 4'hF, err);
    check(!err, $sformatf("write %h refused", addr));
  endtask

  task automatic rd_expect(input logic [11:0] addr, input logic [31:0] expect_data,
                           input string what);
    logic [31:0] data;
    bit err;
    rd(addr, data, err);
    check(!err && data === expect_data, $sformatf(
          "%s: read %h gave %h err %0d, expected %h", what, addr, data, err, expect_data));
  endtask

  // Bus checks that hold in every cycle, reset as seen at the last edge
  logic rst_seen_n = 1'b0;
  always @(posedge clk) rst_seen_n <= rst_n;

  always @(negedge clk) begin
    if (!rst_seen_n && pready) begin
      errors++;
      $error("PREADY in reset");
    end
    if (!(psel && penable) && pready) begin
      errors++;
      $error("PREADY outside an access phase");
    end
    if (!pready && (pslverr || prdata != '0)) begin
      errors++;
      $error("PSLVERR or PRDATA outside the completing cycle");
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow writes through the model
  // ---------------------------------------------------------------------------
  task automatic row_write(input int idx, input logic [31:0] value);
    bit err;
    bit locked;
    wr(A_ROW + 12'(4 * idx), value, 4'hF, err);
    locked = model_locked(last_a1);
    check(err == locked, $sformatf("row %0d write err %0d, locked %0d", idx, err, locked));
    if (!err) sh_row[idx] = value & ROW_MASK[idx];
  endtask

  task automatic row_field(input int idx, input int lsb, input int width, input int value);
    logic [31:0] word;
    word = sh_row[idx];
    for (int b = 0; b < width; b++) word[lsb+b] = value[b];
    row_write(idx, word);
  endtask

  task automatic walk_write(input int idx, input int value);
    bit err;
    wr(A_WALK + 12'(4 * idx), 32'(value), 4'hF, err);
    check(err == model_locked(last_a1), $sformatf("walk %0d write err %0d", idx, err));
    if (!err) sh_walk[idx] = sext(32'(value), 16);
  endtask

  task automatic cal_write(input int idx, input int value);
    bit err;
    wr(A_CAL + 12'(4 * idx), 32'(value), 4'hF, err);
    check(err == model_locked(last_a1), $sformatf("cal %0d write err %0d", idx, err));
    if (!err) sh_cal[idx] = sext(32'(value), 12);
  endtask

  // ---------------------------------------------------------------------------
  // Commit and row start
  // ---------------------------------------------------------------------------
  task automatic commit_request(output bit err);
    wr(A_CTRL, 32'h4, 4'h1, err);
    check(err == model_locked(last_a1), $sformatf("commit request err %0d", err));
    if (!err) begin
      cm_active   = 1;
      cm_rules    = model_rules();
      cm_ok       = (cm_rules == '0);
      cm_done_cyc = last_done + CHECK_CYCLES + 1;
      cm_refused  = 0;
    end
  endtask

  // Waits for the check to end and checks status, rules and interrupt
  task automatic commit_result();
    logic [31:0] data;
    bit err;
    while (cyc < cm_done_cyc) @(negedge clk);
    rd(A_STATUS, data, err);
    check(!err && data[1] == 1'b0, "commit still checking after its check time");
    check(data[2] == cm_ok, $sformatf("pending %0d, model %0d", data[2], cm_ok));
    check(data[3] == !cm_ok, $sformatf("refused %0d, model %0d", data[3], !cm_ok));
    rd_expect(A_RULES, 32'(cm_rules), "commit rules");
    if (!cm_ok) begin
      cm_active  = 0;
      cm_refused = 1;
    end
  endtask

  task automatic row_go(input bit parity, input logic [15:0] number);
    @(negedge clk);
    row_start  = 1'b1;
    row_parity = parity;
    row_number = number;
    if (model_pending(cyc)) begin
      act_row[parity]  = sh_row;
      act_walk[parity] = sh_walk;
      act_cal[parity]  = sh_cal;
      cm_active        = 0;
      cm_row           = number;
      loads++;
    end else begin
      act_row[parity]  = act_row[latest_parity];
      act_walk[parity] = act_walk[latest_parity];
      act_cal[parity]  = act_cal[latest_parity];
    end
    latest_parity = parity;
    @(negedge clk);
    row_start  = 1'b0;
    row_number = 16'($urandom);
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic do_reset(input int n);
    @(negedge clk);
    rst_n = 1'b0;
    cycles(n);
    model_reset();
    rst_n = 1'b1;
  endtask

  initial begin
    rst_n           = 1'b0;
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = '0;
    pwdata          = '0;
    pstrb           = '0;
    pprot           = '0;
    row_start       = 1'b0;
    row_parity      = 1'b0;
    row_number      = '0;
    run_busy        = 1'b0;
    run_interleaved = 1'b0;
    port_down       = '0;
    irq_pulse       = '0;
    loads           = 0;
    for (int s = 0; s < NUM_STATS; s++) stats[s] = '0;
    model_reset();
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "tb_regs_tests.svh"

  initial begin
    do_reset(5);
    mon_on = 1;
    void'($value$plusargs("test=%s", test_name));
    case (test_name)
      "apb":    test_apb();
      "reset":  test_reset_values();
      "rules":  test_rules();
      "rows":   test_rows();
      "midrow": test_midrow();
      "irq":    test_irq();
      "stats":  test_stats();
      "interleave": test_interleave();
      "coinc":  test_coinc();
      "ghost":  test_ghost();
      "runs":   test_runs();
      "short_reset": test_short_reset();
      default:  $fatal(1, "no test selected, +test=NAME expected");
    endcase
    cycles(4);
    if (errors == 0 && checks > 20) $display("TEST PASSED, %0d checks", checks);
    else $error("TEST FAILED, %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
