// =============================================================================
// tb_shot_seq.sv : sequencer with time correction against a spec model
// =============================================================================

module tb_shot_seq;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;
  import mlh_event_pkg::INFLIGHT_REJECT_W;

  localparam int NUM_PORTS = 2;
  localparam int NUM_DEC = 4;
  localparam int WATCHDOG = 400000;

  // shot periods of rows 0 to 5 in the period edge cases
  localparam int EDGE_PERIODS[6] = '{0, 1, 2, 1000, 65535, 300};
  localparam int LONG_INTERVAL = 65535;
  localparam int COUNTED_INTERVAL = 16777215;

  // ---------------------------------------------------------------------------
  // Case settings
  // ---------------------------------------------------------------------------
  typedef struct {
    int period;
    int retire;
    int timeout;
    int mask;
    int limit;
    int shots;
    int rows;
    int p_miss;
    int p_early;
    int p_over;
    int p_stray;
    int events;
    int edges;
    int busy;
    int dec_max;
    int close;
    int stop_row;
    int run_rows;
    int il;         // interleaved run
    int vary;       // odd rows take other shot counts, period and retire time
    int stop_pass;  // stop in this pass of the pair of rows 2 and 3
    int dump_row;   // row whose active set enables the coarse dump
    int readout;    // cycles of one readout
    int zoom;       // cycles from a coarse readout to its zoom done
    int zoom_hold;  // zoom dones of a pair held back to come back to back
    int zoom_meet;  // zoom done of a first row in the cycle its partner's coarse pass ends
    int stop_wait;  // stop while the second row of the pair of rows 2 and 3 waits to start
    int periods;    // rows take the shot periods of EDGE_PERIODS
    int hold_row;   // row whose zoom done is held back
    int hold;       // cycles by which that zoom done is held
    int saturate;   // row whose zoom done is held past the counted interval
    int watchdog;   // cycles before the run is given up
  } case_t;

  case_t settings;
  string test_name;

  function automatic case_t case_settings(string name);
    case_t c = '{stop_row: -1, dec_max: 1, close: 1, default: 0};
    case (name)
      "fire":
        c = '{period: 40, retire: 100, timeout: 20, mask: 8'h3F, limit: 1000,
              shots: 64, rows: 1, p_miss: 0, p_early: 0, p_over: 0, p_stray: 0,
              events: 0, edges: 0, busy: 0, dec_max: 4, close: 100,
              stop_row: -1, run_rows: 0, default: 0};
      "retire":
        c = '{period: 20, retire: 400, timeout: 15, mask: 8'hFF, limit: 1000,
              shots: 48, rows: 1, p_miss: 0, p_early: 0, p_over: 0, p_stray: 0,
              events: 2, edges: 0, busy: 0, dec_max: 20, close: 100,
              stop_row: -1, run_rows: 0, default: 0};
      "invalid":
        c = '{period: 60, retire: 200, timeout: 25, mask: 8'h0F, limit: 900,
              shots: 96, rows: 2, p_miss: 15, p_early: 15, p_over: 10, p_stray: 30,
              events: 3, edges: 0, busy: 0, dec_max: 30, close: 100,
              stop_row: -1, run_rows: 0, default: 0};
      "pass_end":
        c = '{period: 30, retire: 120, timeout: 20, mask: 8'hFF, limit: 1000,
              shots: 32, rows: 3, p_miss: 5, p_early: 5, p_over: 0, p_stray: 0,
              events: 4, edges: 1, busy: 1, dec_max: 600, close: 300,
              stop_row: -1, run_rows: 0, default: 0};
      "schedule":
        c = '{period: 16, retire: 60, timeout: 10, mask: 8'hFF, limit: 1000,
              shots: 16, rows: 6, p_miss: 0, p_early: 0, p_over: 0, p_stray: 0,
              events: 1, edges: 0, busy: 0, dec_max: 10, close: 900,
              stop_row: -1, run_rows: 0, default: 0};
      "stop":
        c = '{period: 16, retire: 60, timeout: 10, mask: 8'hFF, limit: 1000,
              shots: 16, rows: 0, p_miss: 0, p_early: 0, p_over: 0, p_stray: 0,
              events: 1, edges: 0, busy: 0, dec_max: 10, close: 400,
              stop_row: 2, run_rows: 0, default: 0};
      "reset":
        c = '{period: 16, retire: 60, timeout: 10, mask: 8'hFF, limit: 1000,
              shots: 16, rows: 4, p_miss: 0, p_early: 0, p_over: 0, p_stray: 0,
              events: 2, edges: 0, busy: 0, dec_max: 10, close: 400,
              stop_row: -1, run_rows: 0, default: 0};
      "edge":
        c = '{period: 25, retire: 150, timeout: 12, mask: 8'hFF, limit: 1000,
              shots: 40, rows: 2, p_miss: 0, p_early: 0, p_over: 0, p_stray: 0,
              events: 2, edges: 1, busy: 0, dec_max: 40, close: 100,
              stop_row: -1, run_rows: 0, default: 0};
      // A retire time of 6 frees every tag within eight shots of one cycle,
      // so no live tag holds a shot back at any period of the list.
      "period_edges":
        c = '{retire: 6, timeout: 6, mask: 8'hFF, limit: 1000, shots: 16, rows: 6,
              dec_max: 1, close: 300, stop_row: -1, periods: 1, watchdog: 4000000,
              default: 0};
      default: ;
    endcase
    c.stop_pass = -1;
    c.dump_row  = -1;

    // interleaved runs, named il_*
    if (name.substr(0, 2) == "il_") begin
      c = '{period: 16, retire: 60, timeout: 10, mask: 8'hFF, limit: 1000, shots: 16, rows: 6,
            events: 2, dec_max: 10, close: 300, stop_row: -1, stop_pass: -1, dump_row: -1,
            readout: 150, zoom: 40, il: 1, default: 0};
      case (name)
        "il_pairs": ;
        "il_vary": begin
          c.vary  = 1;
          c.edges = 1;
          c.busy  = 1;
          c.dec_max = 40;
        end
        "il_invalid": begin
          c.vary    = 1;
          c.rows    = 4;
          c.p_miss  = 15;
          c.p_early = 15;
          c.p_over  = 10;
          c.p_stray = 30;
          c.events  = 3;
        end
        "il_odd": c.rows = 5;
        "il_stop0", "il_stop1", "il_stop2", "il_stop3": begin
          c.rows      = 0;
          c.stop_pass = name.substr(7, 7).atoi();
        end
        // short readouts, so that only the dump rule holds the dump row back
        "il_dump_first", "il_dump_second": begin
          c.dump_row = (name == "il_dump_first") ? 2 : 3;
          c.readout  = 60;
          c.close    = 20;
        end
        "il_wait": begin
          c.vary    = 1;
          c.readout = 500;
          c.close   = 700;
        end
        "il_zoom": c.zoom_hold = 1;
        "il_zoom_meet": begin
          c.zoom_meet = 1;
          c.events    = 0;
        end
        // row 3 waits for row 1 to close, and the stop comes meanwhile
        "il_stop_wait": begin
          c.rows      = 0;
          c.stop_wait = 1;
        end
        "il_reset": c.rows = 4;
        // zoom dones of rows 2 and 4 held past a 16-bit and a 24-bit interval
        "il_period_edges": begin
          c.retire       = 6;
          c.timeout      = 6;
          c.events       = 0;
          c.periods      = 1;
          c.hold_row     = 2;
          c.hold         = 100000;
          c.saturate     = 4;
          c.watchdog     = 24000000;
        end
        default: c.shots = 0;
      endcase
    end
    if (c.watchdog == 0) c.watchdog = WATCHDOG;
    c.run_rows = (c.stop_row >= 0) ? c.stop_row + 1 : c.rows;
    if (c.stop_pass >= 0 || c.stop_wait != 0) c.run_rows = (c.stop_pass == 0 || c.stop_wait != 0) ? 3 : 4;
    return c;
  endfunction

  // settings of one row, as its active set holds them
  typedef struct {
    int   period;
    int   retire;
    int   timeout;
    int   coarse_shots;
    int   fine_shots;
    logic dump;
  } row_set_t;

  function automatic row_set_t row_set(int row);
    row_set_t r;
    r.period       = settings.period;
    r.retire       = settings.retire;
    r.timeout      = settings.timeout;
    r.coarse_shots = settings.shots;
    r.fine_shots   = settings.shots;
    r.dump         = row == settings.dump_row;
    if (settings.periods != 0) r.period = EDGE_PERIODS[row % 6];
    // odd rows retire far sooner, so their first tags come due before the
    // last tags of the pass before them
    if (settings.vary != 0 && row % 2 == 1) begin
      r.period       = settings.period + 8;
      r.retire       = settings.timeout + 8;
      r.coarse_shots = settings.shots + 5;
      r.fine_shots   = settings.shots - 3;
    end
    return r;
  endfunction

  localparam int REF_DELAY = 4;
  localparam int READOUT = 150;
  localparam int ZOOM = 40;

  // ---------------------------------------------------------------------------
  // DUT and time correction
  // ---------------------------------------------------------------------------
  logic                                     clk = 1'b0;
  logic                                     rst_n;
  row_cfg_t    [          1:0]              row_cfg;
  glb_cfg_t                                 glb_cfg;
  logic                                     run_start;
  logic                                     run_stop;
  logic                                     run_interleave;
  logic                                     run_interleaved;
  logic        [         15:0]              fire_row;
  logic        [          1:0]              live_halves;
  logic        [          1:0]              live_parities;
  logic        [         31:0]              stat_pass_wait;
  logic                                     fire;
  logic        [ DITHER_W-1:0]              fire_dither;
  logic                                     ref_valid;
  logic        [  STAMP_W-1:0]              ref_time;
  shot_entry_t [ NUM_TAGS-1:0]              shot_table;
  logic        [NUM_PORTS-1:0]              early;
  logic        [NUM_PORTS-1:0][  TAG_W-1:0] early_tag;
  logic                                     retire;
  logic        [    TAG_W-1:0]              retire_tag;
  logic                                     retire_valid;
  pass_ctx_t                                retire_ctx;
  logic        [          1:0][SHOTS_W-1:0] valid_shots;
  logic        [NUM_PORTS-1:0]              inc;
  logic        [NUM_PORTS-1:0]              inc_half;
  logic        [  NUM_DEC-1:0]              dec;
  logic        [  NUM_DEC-1:0]              dec_half;
  logic        [1:0][INFLIGHT_REJECT_W-1:0]      reject_dec;

  // share of forwarded events that leave as coincidence rejects, in percent
  int                                       reject_pct = 0;
  int                                       reject_cal [2][int];
  int                                       seen_rejects = 0;
  logic        [NUM_BANKS-1:0][        1:0] bank_busy;
  logic                                     pass_start;
  pass_info_t                               pass_start_info;
  logic                                     pass_end;
  pass_info_t                               pass_end_info;
  logic                                     acc_active;
  pass_ctx_t                                acc_ctx;
  logic        [          1:0]              half_clear;
  logic                                     zoom_done;
  logic                                     row_closed;
  logic                                     row_closed_parity;
  logic                                     row_start;
  logic        [         15:0]              row_number;
  logic                                     row_parity;
  logic                                     run_busy;
  logic        [         31:0]              stat_shots;
  logic        [         31:0]              stat_invalid;
  logic        [         31:0]              stat_stray;
  logic                                     irq_row_done;
  logic                                     irq_run_done;
  logic                                     err_valid;
  err_event_t                               err;
  logic        [          1:0][ERR_LOST_W-1:0] err_lost;

  logic        [NUM_PORTS-1:0]              ev_valid;
  event_t      [NUM_PORTS-1:0]              ev;
  logic        [NUM_PORTS-1:0]              cev_valid;
  cevent_t     [NUM_PORTS-1:0]              cev;
  logic        [NUM_PORTS-1:0]              late;
  logic        [NUM_PORTS-1:0]              invalid;

  always #1 clk = ~clk;

  mlh_shot_seq #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DEC  (NUM_DEC)
  ) dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_row_cfg          (row_cfg),
    .i_glb_cfg          (glb_cfg),
    .i_run_start        (run_start),
    .i_run_interleave   (run_interleave),
    .i_run_stop         (run_stop),
    .i_stats_clear      (1'b0),
    .o_fire             (fire),
    .o_fire_dither      (fire_dither),
    .o_fire_row         (fire_row),
    .i_ref_valid        (ref_valid),
    .i_ref_time         (ref_time),
    .o_shot_table       (shot_table),
    .i_early            (early),
    .i_early_tag        (early_tag),
    .o_retire           (retire),
    .o_retire_tag       (retire_tag),
    .o_retire_valid_shot(retire_valid),
    .o_retire_ctx       (retire_ctx),
    .o_valid_shots      (valid_shots),
    .i_inflight_inc     (inc),
    .i_inflight_inc_half(inc_half),
    .i_inflight_dec     (dec),
    .i_inflight_dec_half(dec_half),
    .i_reject_dec       (reject_dec),
    .i_bank_busy        (bank_busy),
    .o_pass_start       (pass_start),
    .o_pass_start_info  (pass_start_info),
    .o_pass_end         (pass_end),
    .o_pass_end_info    (pass_end_info),
    .i_half_clear       (half_clear),
    .i_zoom_done        (zoom_done),
    .i_row_closed       (row_closed),
    .i_row_closed_parity(row_closed_parity),
    .o_row_start        (row_start),
    .o_row_number       (row_number),
    .o_row_parity       (row_parity),
    .o_run_busy         (run_busy),
    .o_run_interleaved  (run_interleaved),
    .o_live_halves      (live_halves),
    .o_live_parities    (live_parities),
    .o_stat_shots       (stat_shots),
    .o_stat_invalid     (stat_invalid),
    .o_stat_stray       (stat_stray),
    .o_stat_pass_wait   (stat_pass_wait),
    .o_irq_row_done     (irq_row_done),
    .o_irq_run_done     (irq_run_done),
    .o_err_valid        (err_valid),
    .o_err              (err),
    .o_err_lost         (err_lost)
  );

  // passes started and not ended, and the context of the latest start
  int        passes_open;
  pass_ctx_t start_ctx;

  always @(posedge clk) begin
    if (!rst_n) begin
      passes_open <= 0;
      start_ctx   <= '0;
    end else begin
      passes_open <= passes_open + int'(pass_start) - int'(pass_end);
      if (pass_start) start_ctx <= pass_start_info.ctx;
    end
  end

  assign acc_active = pass_start || passes_open > 0;
  assign acc_ctx    = pass_start ? pass_start_info.ctx : start_ctx;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    mlh_time_corr u_time_corr (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (ev_valid[port]),
      .i_event        (ev[port]),
      .i_shot_table   (shot_table),
      .o_valid        (cev_valid[port]),
      .o_event        (cev[port]),
      .o_inflight_inc (inc[port]),
      .o_inflight_half(inc_half[port]),
      .o_early        (early[port]),
      .o_early_tag    (early_tag[port]),
      .o_late         (late[port]),
      .o_invalid      (invalid[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Shot model
  // ---------------------------------------------------------------------------
  typedef struct {
    int        fire_cycle;
    int        tag;
    pass_ctx_t ctx;
    logic      missing;
    logic      early;
    logic      over;
    int        ref_at;
    int        pass_index;
    int        retire_at;
  } shot_t;

  // passes in start order, with what the spec makes of them
  typedef struct {
    int        row;
    pass_ctx_t ctx;
    int        start;
    int        shots;
    int        period;
    int        retire;
    int        timeout;
    int        fired;
    int        last_fire;
    int        retired;
    int        last_retire;
    int        valid;
    int        ended;
  } pass_t;

  pass_t passes[$];

  int            cyc = 0;
  logic          model_on = 1'b1;
  int            errors = 0;
  shot_t         shots                [        $];
  int            exp_invalid = 0;
  int            exp_stray = 0;
  int            exp_forward = 0;
  int            exp_late = 0;
  int            exp_refused = 0;
  int            seen_forward = 0;
  int            seen_late = 0;
  int            seen_refused = 0;
  int            seen_err_invalid = 0;
  int            seen_err_stray = 0;
  int            tag_live_until       [ NUM_TAGS];
  pass_ctx_t     tag_ctx              [ NUM_TAGS];
  int            last_fire = -1;
  int            fires_in_pass = 0;
  int            waited_fires = 0;
  int            exp_shots;
  int            retires = 0;
  logic   [15:0] lfsr_model;

  // fire intervals seen, keyed by the programmed period
  int            period_intervals     [int];
  int            free_firsts          [int];
  int            ready_boundaries     [int];
  int            long_holds = 0;
  int            saturated_holds = 0;
  int            pass_wait_slack = 0;

  // calendars of stimulus, keyed by cycle
  logic          ref_cal              [int];
  logic          stray_cal            [int];
  logic          clear_cal            [2] [int];
  logic          zoom_cal             [int];
  int            seen_stray_parity    [2] = '{0, 0};
  int            last_zoom = 0;
  logic          zoom_held = 1'b0;
  int            deferred_retires = 0;
  int            ref_cal_time         [int];
  event_t        ev_cal               [NUM_PORTS] [int];
  logic   [ 1:0] dec_cal              [  NUM_DEC] [int];
  int            outstanding          [        2];

  function automatic int free_slot(input int port, input int from, input int last);
    for (int c = from; c <= last; c++) begin
      if (!ev_cal[port].exists(c)) return c;
    end
    return -1;
  endfunction

  // an event whose lookup falls in cycle c
  task automatic plan_event(input int port, input int c, input int tag);
    event_t e;
    e               = event_t'($urandom);
    e.tag           = TAG_W'(tag);
    e.pixel         = PIXEL_W'(port * 16 + $urandom_range(0, 15));
    ev_cal[port][c] = e;
  endtask

  task automatic plan_shot(input int tag, input pass_ctx_t ctx);
    shot_t s;
    int    c;
    int    port;
    int    live;
    int    timeout;
    s.fire_cycle = cyc;
    s.tag        = tag;
    s.ctx        = ctx;
    s.pass_index = passes.size() - 1;
    timeout      = passes[$].timeout;
    // retires keep fire order, so a tag that comes due early waits
    s.retire_at  = cyc + passes[$].retire;
    if (shots.size() > 0 && shots[$].retire_at >= s.retire_at) begin
      s.retire_at = shots[$].retire_at + 1;
      deferred_retires++;
    end
    live = s.retire_at - cyc;
    s.missing    = $urandom_range(0, 99) < settings.p_miss;
    s.early      = !s.missing && $urandom_range(0, 99) < settings.p_early;
    s.over       = !s.missing && !s.early && $urandom_range(0, 99) < settings.p_over;
    // a strobe in the last cycle of the timeout is still taken
    s.ref_at     = (settings.p_stray != 0 && $urandom_range(0, 3) == 0) ? timeout - 1 : REF_DELAY;
    shots.push_back(s);
    if (s.missing || s.early || s.over) exp_invalid++;

    if (!s.missing) begin
      ref_cal[cyc+s.ref_at] = 1'b1;
      ref_cal_time[cyc+s.ref_at] = s.over ? settings.limit + 1 + $urandom_range(0, 50) :
          $urandom_range(0, settings.limit);
    end else if (settings.p_stray != 0 && $urandom_range(0, 1) == 0) begin
      // one cycle after the timeout the strobe is stray
      ref_cal[cyc+timeout]      = 1'b1;
      ref_cal_time[cyc+timeout] = 0;
      stray_cal[cyc+timeout]    = 1'b1;
      exp_stray++;
    end

    // the early event is looked up before the strobe
    port = $urandom_range(0, NUM_PORTS - 1);
    if (s.early) begin
      c = free_slot(port, cyc + 2, cyc + s.ref_at);
      if (c < 0) $fatal(1, "no slot for the early event");
      plan_event(port, c, tag);
      exp_refused++;
    end

    for (int i = 0; i < settings.events; i++) begin
      port = $urandom_range(0, NUM_PORTS - 1);
      c    = free_slot(port, cyc + $urandom_range(s.ref_at + 1, live - 1), cyc + live - 1);
      if (c >= 0) begin
        plan_event(port, c, tag);
        if (s.missing && c >= cyc + timeout) exp_refused++;
        else if (s.missing || s.early || s.over) exp_refused++;
        else exp_forward++;
      end
    end

    // last live cycle and retire cycle, on both ports
    if (settings.edges != 0 && !s.missing && !s.early && !s.over) begin
      if (!ev_cal[0].exists(cyc + live - 1)) begin
        plan_event(0, cyc + live - 1, tag);
        exp_forward++;
      end
      if (!ev_cal[1].exists(cyc + live)) begin
        plan_event(1, cyc + live, tag);
        exp_late++;
      end
    end

    // a stray strobe once this shot has stopped waiting and before the next one
    if (settings.p_stray != 0 && $urandom_range(0, 99) < settings.p_stray && !ref_cal.exists(cyc + timeout + 2)) begin
      ref_cal[cyc+timeout+2]      = 1'b1;
      ref_cal_time[cyc+timeout+2] = 0;
      stray_cal[cyc+timeout+2]    = 1'b1;
      exp_stray++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Readout, zoom and formatter models
  // ---------------------------------------------------------------------------
  int         clear_at          [2];
  int         zoom_at;
  int         close_at          [$];
  logic       close_parity      [$];
  logic [1:0] clean;
  logic       zoom_seen;
  int         rows_started = 0;
  int         rows_closed = 0;
  logic       row_open_model    [2];
  int         closed_at_row     [int];
  int         overlaps = 0;
  int         close_waits = 0;
  int         pass_ends = 0;
  int         run_done_seen = 0;
  logic       coarse_ended;
  int         ready_since       [2];
  int         busy_until        [2];

  // ---------------------------------------------------------------------------
  // Per-cycle model and checks
  // ---------------------------------------------------------------------------
  // The cycle count steps on the falling edge, so every block that runs at a
  // rising edge reads the same count whatever order the simulator takes.
  always @(negedge clk) begin
    if (!rst_n) begin
      lfsr_model = 16'hACE1;
      cyc        = 0;
    end else begin
      cyc++;
      if (cyc > settings.watchdog) begin
        $error("watchdog at cycle %0d", cyc);
        $finish;
      end
    end
  end

  // valid shot count held from a pass end to the next start of its half
  int hold_valid[2] = '{-1, -1};

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid = '{-1, -1};
    end else if (model_on) begin
      if (pass_start) hold_valid[pass_start_info.ctx.half] = -1;
      for (int h = 0; h < 2; h++) begin
        if (hold_valid[h] >= 0 && int'(valid_shots[h]) != hold_valid[h]) begin
          $error("valid shot count of half %0d changed to %0d before its next pass start", h,
                 valid_shots[h]);
          errors++;
          hold_valid[h] = -1;
        end
      end
      if (pass_end) hold_valid[pass_end_info.ctx.half] = int'(pass_end_info.valid_shots);
    end
  end

  always @(posedge clk) begin
    if (rst_n && model_on) begin
      if (pass_start) begin
        row_set_t r;
        pass_t    q;
        r       = row_set(int'(pass_start_info.row));
        q       = '{row: int'(pass_start_info.row), ctx: pass_start_info.ctx, start: cyc,
                    period: r.period, retire: r.retire, timeout: r.timeout, last_fire: -1,
                    last_retire: -1000, ended: -1, default: 0};
        q.shots = (pass_start_info.ctx.pass == PASS_FINE) ? r.fine_shots : r.coarse_shots;
        passes.push_back(q);
      end

      // fire, dither and tag reuse
      if (fire) begin
        int tag;
        tag = (stat_shots_model() % NUM_TAGS);
        if (fire_dither !== (lfsr_model[7:0] & 8'(settings.mask))) begin
          $error("dither %h, expected %h", fire_dither, lfsr_model[7:0] & 8'(settings.mask));
          errors++;
        end
        if ((fire_dither & ~8'(settings.mask)) != 0) begin
          $error("dither %h outside mask", fire_dither);
          errors++;
        end
        if (tag_live_until[tag] >= cyc) begin
          $error("tag %0d fired while live", tag);
          errors++;
        end
        if (!acc_active) begin
          $error("fire outside a pass");
          errors++;
        end
        if (passes.size() == 0 || fire_row !== 16'(passes[$].row)) begin
          $error("fire row %0d, expected %0d", fire_row, passes[$].row);
          errors++;
        end
        if (settings.il != 0) begin
          check_il_fire(tag);
        end else if (fires_in_pass > 0) begin
          int period;
          period = (passes[$].period == 0) ? 1 : passes[$].period;
          if (cyc - last_fire < period) begin
            $error("fire %0d cycles after the last, period %0d", cyc - last_fire, period);
            errors++;
          end else if (cyc - last_fire > period) begin
            // only a live tag may delay a shot, and then by no more than needed
            if (tag_live_until[tag] != cyc - 2) begin
              $error("fire late by %0d cycles with tag %0d free", cyc - last_fire - period, tag);
              errors++;
            end
            waited_fires++;
          end else begin
            period_intervals[passes[$].period]++;
          end
        end else begin
          // first shot of a pass, free of the period
          int due;
          due = max(passes[$].start + 1, tag_live_until[tag] + 2);
          if (cyc != due) begin
            $error("first fire of pass %0d at %0d, expected at %0d", passes.size() - 1, cyc, due);
            errors++;
          end
          if (last_fire >= 0 && cyc - last_fire < passes[$].period) begin
            free_firsts[passes[$].period]++;
          end
        end
        last_fire = cyc;
        fires_in_pass++;
        plan_shot(tag, acc_ctx);
        tag_live_until[tag] = shots[$].retire_at - 1;
        tag_ctx[tag]        = acc_ctx;
        passes[$].fired++;
        passes[$].last_fire = cyc;

        // a held zoom done goes in the cycle in which this pass will end
        if (zoom_held && passes[$].ctx.pass == PASS_COARSE && passes[$].fired == passes[$].shots) begin
          last_zoom = shots[$].retire_at + 7;
          zoom_cal[last_zoom] = 1'b1;
          zoom_held = 1'b0;
        end
      end
      lfsr_model = {
        lfsr_model[14:0], lfsr_model[15] ^ lfsr_model[13] ^ lfsr_model[12] ^ lfsr_model[10]
      };

      // retire_time cycles of its own pass after fire, in fire order
      if (retire) begin
        shot_t s;
        s = shots[retires];
        retires++;
        if (retire_tag != 3'(s.tag) || cyc != s.retire_at) begin
          $error("retire tag %0d at %0d, expected tag %0d at %0d", retire_tag, cyc, s.tag,
                 s.retire_at);
          errors++;
        end
        passes[s.pass_index].retired++;
        passes[s.pass_index].last_retire = cyc;
        if (!(s.missing || s.early || s.over)) passes[s.pass_index].valid++;
        if (retire_valid !== !(s.missing || s.early || s.over) || retire_ctx !== s.ctx) begin
          $error("retire of tag %0d valid %b, expected %b", retire_tag, retire_valid,
                 !(s.missing || s.early || s.over));
          errors++;
        end
      end

      // outcomes at the ports
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (cev_valid[p]) begin
          int c;
          seen_forward++;
          outstanding[inc_half[p]]++;
          c = cyc + $urandom_range(2, settings.dec_max + 1);
          if (reject_pct > 0 && $urandom_range(0, 99) < reject_pct) begin
            // rejects of one cycle may be many, as at a retire
            if (reject_cal[inc_half[p]].exists(c)) reject_cal[inc_half[p]][c]++;
            else reject_cal[inc_half[p]][c] = 1;
          end else begin
            while (dec_cal[p].exists(c)) c++;
            dec_cal[p][c] = {1'b1, inc_half[p]};
          end
        end
        seen_late += late[p];
        seen_refused += invalid[p];
      end
      for (int h = 0; h < 2; h++) begin
        outstanding[h] -= int'(reject_dec[h]);
        seen_rejects   += int'(reject_dec[h]);
      end
      for (int d = 0; d < NUM_DEC; d++) begin
        if (dec[d]) begin
          outstanding[dec_half[d]]--;
          // the bank stays busy for a while after it takes the event
          if (settings.busy != 0) begin
            busy_until[dec_half[d]] = max(busy_until[dec_half[d]], cyc + $urandom_range(0, 40));
          end
        end
      end

      if (err_valid) begin
        if (err.source != ERR_SRC_SEQ) begin
          $error("error event source %0d", err.source);
          errors++;
        end
        if (err.code == 8'd1) seen_err_invalid++;
        else if (err.code == 8'd2) begin
          seen_err_stray++;
          seen_stray_parity[err.parity]++;
        end
      end

      // pass end only when the half is drained and idle
      for (int h = 0; h < 2; h++) begin
        if (outstanding[h] != 0 || busy_until[h] >= cyc || last_live() >= cyc) begin
          ready_since[h] = -1;
        end else if (ready_since[h] < 0) begin
          ready_since[h] = cyc;
        end
      end
      if (pass_end) pass_ends++;
      if (settings.il != 0) begin
        // interleaved pass ends are checked cycle by cycle below
      end else if (pass_end) begin
        int h;
        h = pass_end_info.ctx.half;
        if (ready_since[h] < 0 || ready_since[h] > cyc - 1) begin
          $error("pass end of half %0d before it drained", h);
          errors++;
        end
        if (pass_end_info.valid_shots != valid_in_pass(pass_end_info.ctx)) begin
          $error("valid shots %0d, expected %0d", pass_end_info.valid_shots, valid_in_pass(
                 pass_end_info.ctx));
          errors++;
        end
        if (valid_shots[h] != pass_end_info.valid_shots) begin
          $error("valid shot count of half %0d is %0d, pass end gives %0d", h, valid_shots[h],
                 pass_end_info.valid_shots);
          errors++;
        end
        if (fires_in_pass != settings.shots) begin
          $error("pass ended after %0d shots", fires_in_pass);
          errors++;
        end
      end else begin
        int h;
        h = acc_ctx.half;
        if (acc_active && !pass_start && fires_in_pass == settings.shots && ready_since[h] >= 0 && cyc - ready_since[h] > 12) begin
          $error("pass of half %0d not ended %0d cycles after it drained", h, cyc - ready_since[h]);
          errors++;
          ready_since[h] = cyc;
        end
      end

      model_tags_and_halves();
      if (settings.il != 0) model_interleaved();
    end
  end

  function automatic int max(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int last_live();
    int m;
    m = -100;
    for (int t = 0; t < NUM_TAGS; t++) m = max(m, tag_live_until[t]);
    return m;
  endfunction

  // shots fired so far, from the model
  function automatic int stat_shots_model();
    return shots.size();
  endfunction

  function automatic int valid_in_pass(input pass_ctx_t ctx);
    int n;
    n = 0;
    for (int i = shots.size() - fires_in_pass; i < shots.size(); i++) begin
      if (shots[i].ctx == ctx && !(shots[i].missing || shots[i].early || shots[i].over)) n++;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus from the calendars and the readout models
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      ref_valid  <= 1'b0;
      ev_valid   <= '0;
      dec        <= '0;
      reject_dec <= '0;
      half_clear <= '0;
      zoom_done  <= 1'b0;
      row_closed <= 1'b0;
      bank_busy  <= '0;
    end else begin
      // values for the next cycle, cyc + 1
      ref_valid <= ref_cal.exists(cyc + 1);
      ref_time  <= ref_cal.exists(cyc + 1) ? STAMP_W'(ref_cal_time[cyc+1]) : '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        ev_valid[p] <= ev_cal[p].exists(cyc + 1);
        ev[p]       <= ev_cal[p].exists(cyc + 1) ? ev_cal[p][cyc+1] : '0;
      end
      for (int h = 0; h < 2; h++) begin
        reject_dec[h] <= reject_cal[h].exists(cyc + 1) ? INFLIGHT_REJECT_W'(reject_cal[h][cyc+1]) : '0;
      end
      for (int d = 0; d < NUM_DEC; d++) begin
        dec[d]      <= dec_cal[d].exists(cyc + 1);
        dec_half[d] <= dec_cal[d].exists(cyc + 1) ? dec_cal[d][cyc+1][0] : 1'b0;
      end

      // readout clears the half and writes the zoom table
      half_clear <= '0;
      zoom_done  <= 1'b0;
      row_closed <= 1'b0;
      for (int h = 0; h < 2; h++) begin
        if (clear_at[h] == cyc + 1 || clear_cal[h].exists(cyc + 1)) half_clear[h] <= 1'b1;
      end
      if (zoom_at == cyc + 1 || zoom_cal.exists(cyc + 1)) zoom_done <= 1'b1;
      if (close_at.size() > 0 && close_at[0] == cyc + 1) begin
        row_closed        <= 1'b1;
        row_closed_parity <= close_parity[0];
        void'(close_at.pop_front());
        void'(close_parity.pop_front());
      end

      // banks stay busy for a while after a pass has drained
      for (int h = 0; h < 2; h++) begin
        bank_busy[h%NUM_BANKS][h] <= busy_until[h] >= cyc + 1;
      end
    end
  end

  // schedule, model of the row gates and its checks
  always @(posedge clk) begin
    if (rst_n && model_on) begin
      if (half_clear[0]) clean[0] = 1'b1;
      if (half_clear[1]) clean[1] = 1'b1;
      if (zoom_done) zoom_seen = 1'b1;
      if (row_closed) begin
        if (!row_open_model[row_closed_parity]) begin
          $error("row close of parity %0d with no open row", row_closed_parity);
          errors++;
        end
        row_open_model[row_closed_parity] = 1'b0;
        closed_at_row[rows_closed]        = cyc;
        rows_closed++;
      end

      if (row_start) begin
        if (row_number != 16'(rows_started) || row_parity != rows_started[0]) begin
          $error("row start %0d parity %0d, expected %0d", row_number, row_parity, rows_started);
          errors++;
        end
        if (row_open_model[row_parity]) begin
          $error("row %0d started before row %0d closed", row_number, row_number - 2);
          errors++;
        end
        if (rows_started >= 2 && closed_at_row.exists(
                rows_started - 2
            ) && cyc - closed_at_row[rows_started-2] <= 4)
          close_waits++;
        if (rows_started >= 1 && rows_closed < rows_started) overlaps++;
        row_open_model[row_parity] = 1'b1;
        rows_started++;
        load_row_set(row_parity, int'(row_number));
      end

      if (pass_start && settings.il == 0) begin
        int h;
        h = pass_start_info.ctx.half;
        if (!clean[h]) begin
          $error("pass start on half %0d before it was clear", h);
          errors++;
        end
        if (h == 1 && !zoom_seen) begin
          $error("fine pass start before the zoom table was written");
          errors++;
        end
        if (pass_start_info.ctx.pass != (h ? PASS_FINE : PASS_COARSE)
            || pass_start_info.ctx.parity != row_parity || pass_start_info.row != row_number
            || !acc_active || acc_ctx != pass_start_info.ctx) begin
          $error("pass start record %p", pass_start_info);
          errors++;
        end
        if (h == 1) zoom_seen = 1'b0;
        clean[h]      = 1'b0;
        fires_in_pass = 0;
      end

      if (pass_end && settings.il == 0) begin
        int h;
        h           = pass_end_info.ctx.half;
        clear_at[h] = cyc + READOUT;
        if (h == 0) begin
          zoom_at = cyc + READOUT + ZOOM;
        end else begin
          close_at.push_back(((close_at.size() > 0) ? close_at[$] : cyc) + settings.close);
          close_parity.push_back(pass_end_info.ctx.parity);
        end
      end

      if (irq_run_done) run_done_seen++;
    end
  end


  // ---------------------------------------------------------------------------
  // Active set of a row, loaded at its row start as the register block does
  // ---------------------------------------------------------------------------
  task automatic load_row_set(input logic parity, input int row);
    row_set_t r;
    r = row_set(row);
    row_cfg[parity].coarse_shots <= SHOTS_W'(r.coarse_shots);
    row_cfg[parity].fine_shots   <= SHOTS_W'(r.fine_shots);
    row_cfg[parity].shot_period  <= CYCLES_W'(r.period);
    row_cfg[parity].retire_time  <= CYCLES_W'(r.retire);
    row_cfg[parity].ref_timeout  <= CYCLES_W'(r.timeout);
    row_cfg[parity].dump_coarse  <= r.dump;
  endtask

  // ---------------------------------------------------------------------------
  // Interleaved schedule model
  // ---------------------------------------------------------------------------
  localparam int NEVER = 1 << 30;

  int         run_start_cycle = -1;
  int         stop_cycle = -1;
  int         row_start_at       [int];
  logic       after_first        [int];
  int         clear_ready        [2] = '{NEVER, NEVER};
  int         credit_ready       [2] = '{NEVER, NEVER};
  int         zoom_wait          [$];
  int         all_ended_at = 0;
  int         end_next = 0;
  int         expect_end = -1;
  int         readout_free = 0;
  int         last_close = 0;
  int         exp_pass_wait = 0;
  int         last_fire_run = -1;
  int         inc_prev           [2] = '{0, 0};
  int         dec_prev           [2] = '{0, 0};
  int         net_count          [2] = '{0, 0};
  int         zoom_pairs = 0;
  int         zoom_meets = 0;
  logic       zoom_earlier = 1'b0;
  logic       zoom_prev = 1'b0;
  int         exp_stray_parity   [2] = '{0, 0};
  int         order_errors = 0;
  logic       current_parity = 1'b0;

  function automatic logic pass_wait_ok();
    return stat_pass_wait >= 32'(exp_pass_wait)
        && stat_pass_wait <= 32'(exp_pass_wait + pass_wait_slack);
  endfunction

  function automatic logic dump_of(input int row);
    return row >= 0 && row_set(row).dump;
  endfunction

  // the row before a row may still be waiting to start
  function automatic logic rows_left(input int row);
    return (settings.rows == 0 || row < settings.rows) && stop_cycle < 0;
  endfunction

  // next pass of an interleaved run from the passes started so far
  task automatic next_pass(output int row, output logic fine);
    pass_t prev;
    if (passes.size() < 2) begin
      row  = 0;
      fine = 1'b0;
      return;
    end
    prev = passes[passes.size()-2];
    if (prev.ctx.pass == PASS_COARSE) begin
      if (after_first.exists(prev.row) && !dump_of(prev.row)) begin
        row  = prev.row - 1;
        fine = 1'b1;
      end else if (after_first.exists(prev.row) || dump_of(prev.row)) begin
        row  = prev.row;
        fine = 1'b1;
      end else if (after_first.exists(prev.row + 1)) begin
        row  = dump_of(prev.row + 1) ? prev.row : prev.row + 1;
        fine = dump_of(prev.row + 1);
      end else begin
        row  = rows_left(prev.row + 1) ? prev.row + 1 : prev.row;
        fine = !rows_left(prev.row + 1);
      end
    end else begin
      row  = prev.row + 1;
      fine = after_first.exists(prev.row + 1) && !dump_of(prev.row + 1);
    end
  endtask

  task automatic check_il_fire(input int tag);
    pass_t q;
    int    period;
    int    due;
    q      = passes[$];
    period = (q.period == 0) ? 1 : q.period;
    if (q.fired == 0) begin
      due = q.start + 1;
      if (last_fire_run >= 0) begin
        due = max(due, last_fire_run + period);
        // Beyond the counted range the spec leaves the count open between
        // the saturated value and the full interval, so both are accepted.
        if (cyc - last_fire_run > COUNTED_INTERVAL) begin
          exp_pass_wait += COUNTED_INTERVAL - period;
          pass_wait_slack += cyc - last_fire_run - COUNTED_INTERVAL;
          saturated_holds++;
        end else begin
          exp_pass_wait += max(0, cyc - last_fire_run - period);
        end
      end
    end else begin
      due = last_fire_run + period;
    end
    due = max(due, tag_live_until[tag] + 2);
    if (cyc != due || q.fired >= q.shots) begin
      $error("fire %0d of pass %0d at %0d, expected at %0d", q.fired, passes.size() - 1, cyc,
             due);
      errors++;
    end

    // boundaries met in time, and holds beyond a 16-bit interval
    if (last_fire_run >= 0 && cyc - last_fire_run == period) begin
      if (q.fired == 0) ready_boundaries[q.period]++;
      else period_intervals[q.period]++;
    end
    if (q.fired == 0 && last_fire_run >= 0 && cyc - last_fire_run - period > LONG_INTERVAL
        && cyc - last_fire_run <= COUNTED_INTERVAL) begin
      long_holds++;
    end
    last_fire_run = cyc;
  endtask

  logic [1:0] idle_now;
  logic [1:0] busy_now;

  // called from the per-cycle model after its fire and retire updates
  task automatic model_tags_and_halves();
    begin
      if (run_start) run_start_cycle = cyc;
      if (row_start) current_parity = row_number[0];
      if (run_stop && stop_cycle < 0) stop_cycle = cyc;

      // stray strobes go to the current row, or to the latest pass start
      if (ref_valid && stray_cal.exists(cyc)) begin
        if (settings.il != 0) exp_stray_parity[acc_ctx.parity]++;
        else exp_stray_parity[current_parity]++;
      end

      // halves and parities of the live tags
      begin
        logic [1:0] halves;
        logic [1:0] parities;
        halves   = '0;
        parities = '0;
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (tag_live_until[t] >= cyc) begin
            halves[tag_ctx[t].half]     = 1'b1;
            parities[tag_ctx[t].parity] = 1'b1;
          end
        end
        if (halves == '0) halves = 2'(1) << acc_ctx.half;
        if (parities == '0) parities = 2'(1) << acc_ctx.parity;
        if (live_halves !== halves || live_parities !== parities) begin
          $error("live halves %b parities %b, expected %b %b", live_halves, live_parities, halves,
                 parities);
          errors++;
        end
      end

      // in-flight count as the pass end sees it, two cycles of pipeline
      for (int h = 0; h < 2; h++) begin
        idle_now[h]  = net_count[h] == 0 && inc_prev[h] == 0 && dec_prev[h] == 0;
        net_count[h] += inc_prev[h] - dec_prev[h];
        inc_prev[h]  = 0;
        dec_prev[h]  = 0;
        busy_now[h]  = 1'b0;
        for (int b = 0; b < NUM_BANKS; b++) busy_now[h] |= bank_busy[b][h];
      end
      for (int p = 0; p < NUM_PORTS; p++) if (inc[p]) inc_prev[inc_half[p]]++;
      for (int d = 0; d < NUM_DEC; d++) if (dec[d]) dec_prev[dec_half[d]]++;
      for (int h = 0; h < 2; h++) dec_prev[h] += int'(reject_dec[h]);
    end
  endtask

  task automatic model_interleaved();
    begin
      // readout inputs
      for (int h = 0; h < 2; h++) begin
        if (half_clear[h] && clear_ready[h] == NEVER) clear_ready[h] = cyc + 1;
      end
      if (zoom_done) begin
        if (zoom_wait.size() == 0) begin
          $error("zoom done with no coarse pass waiting for one");
          errors++;
        end else begin
          credit_ready[zoom_wait.pop_front()] = cyc + 1;
        end
        if (zoom_prev) zoom_pairs++;
      end
      zoom_earlier = zoom_prev;
      zoom_prev    = zoom_done;

      // row starts, at the cycle the spec gives
      if (row_start) begin
        int   row;
        int   choice;
        int   due;
        row = int'(row_number);
        row_start_at[row] = cyc;
        if (passes.size() > 0 && passes[$].ctx.pass == PASS_COARSE
            && passes[$].row == row - 1 && !after_first.exists(row - 1) && !dump_of(row - 1)) begin
          after_first[row] = 1'b1;
        end
        choice = (passes.size() == 0) ? run_start_cycle + 1 : passes[$].last_fire + 1;
        due = choice;
        if (row >= 2) begin
          due = max(due, closed_at_row.exists(row - 2) ? closed_at_row[row-2] + 1 : NEVER);
        end
        if (!after_first.exists(row) && dump_of(row - 1)) due = max(due, all_ended_at);
        due++;
        if (cyc != due) begin
          $error("row %0d started at %0d, expected at %0d", row, cyc, due);
          errors++;
        end
        if (stop_cycle >= 0 && cyc >= stop_cycle + 2) begin
          $error("row %0d started after the stop", row);
          errors++;
        end
      end

      // pass starts, in the order and at the cycle the spec gives
      if (pass_start) begin
        int    row;
        logic  fine;
        int    due;
        int    choice;
        pass_t q;
        pass_t prev;
        q = passes[$];
        next_pass(row, fine);
        if (q.row != row || (q.ctx.pass == PASS_FINE) != fine || q.ctx.parity != row[0]
            || q.ctx.half != ((passes.size() < 2) ? 1'b0 : !passes[passes.size()-2].ctx.half)) begin
          $error("pass start %p of row %0d, expected %s of row %0d", q.ctx, q.row,
                 fine ? "fine" : "coarse", row);
          errors++;
          order_errors++;
        end
        if (passes.size() >= 2) begin
          prev   = passes[passes.size()-2];
          choice = prev.last_fire + 1;
        end else begin
          prev   = q;
          choice = 0;
        end
        if (q.ctx.pass == PASS_FINE) begin
          if (prev.ctx.pass == PASS_COARSE && prev.row == q.row && !dump_of(q.row)) begin
            if (after_first.exists(q.row + 1)) choice = row_start_at[q.row+1] + 2;
            else if (stop_cycle >= 0) choice = max(choice, stop_cycle + 2);
          end
          due = max(choice, max(clear_ready[q.ctx.half], credit_ready[q.ctx.parity])) + 1;
          credit_ready[q.ctx.parity] = NEVER;
        end else if (prev.ctx.pass == PASS_FINE && after_first.exists(q.row)) begin
          due = max(choice, max(clear_ready[q.ctx.half], all_ended_at)) + 1;
        end else begin
          due = max(row_start_at.exists(q.row) ? row_start_at[q.row] + 1 : NEVER,
                       clear_ready[q.ctx.half]);
          if (dump_of(q.row)) due = max(due, all_ended_at);
          due++;
        end
        if (cyc != due) begin
          $error("pass %0d started at %0d, expected at %0d", passes.size() - 1, cyc, due);
          errors++;
        end
        if (!pass_wait_ok()) begin
          $error("pass wait %0d at the start of pass %0d, expected %0d to %0d", stat_pass_wait,
                 passes.size() - 1, exp_pass_wait, exp_pass_wait + pass_wait_slack);
          errors++;
        end
        clear_ready[q.ctx.half] = NEVER;
        all_ended_at = NEVER;
      end

      // pass ends, in start order and in the cycle after the rule holds
      if (pass_end) begin
        if (expect_end != cyc || end_next >= passes.size()) begin
          $error("pass end at %0d, expected at %0d", cyc, expect_end);
          errors++;
        end
        if (end_next < passes.size()) begin
          pass_t q;
          int    start;
          int    finish;
          q = passes[end_next];
          if (pass_end_info.row != 16'(q.row) || pass_end_info.ctx != q.ctx
              || int'(pass_end_info.valid_shots) != q.valid
              || int'(valid_shots[q.ctx.half]) != q.valid) begin
            $error("pass end record %p, expected row %0d %p valid %0d", pass_end_info, q.row, q.ctx,
                   q.valid);
            errors++;
          end
          if (q.ctx.pass == PASS_COARSE && zoom_earlier) zoom_meets++;
          passes[end_next].ended = cyc;
          end_next++;
          if (end_next == passes.size()) all_ended_at = cyc;

          // one readout at a time, in the order of the pass ends
          start        = max(cyc, readout_free);
          finish       = start + settings.readout;
          readout_free = finish;
          clear_cal[q.ctx.half][finish] = 1'b1;
          if (q.ctx.pass == PASS_COARSE) begin
            int z;
            zoom_wait.push_back(q.ctx.parity);
            z = finish + settings.zoom;
            if (settings.zoom_hold != 0 && q.row % 2 == 0) z += 2 * settings.readout + 60;
            if (settings.hold != 0 && q.row == settings.hold_row) z += settings.hold;
            if (settings.saturate != 0 && q.row == settings.saturate) begin
              z += COUNTED_INTERVAL + 20000;
            end
            z = max(z, last_zoom + 1);
            // held until the partner's coarse pass is known to end
            if (settings.zoom_meet != 0 && q.row % 2 == 0) begin
              zoom_held = 1'b1;
            end else begin
              last_zoom = z;
              zoom_cal[z] = 1'b1;
            end
          end else begin
            // odd rows close late in il_stop_wait, so row 3 waits for row 1
            last_close = max(finish + settings.close
                             + ((settings.stop_wait != 0 && q.row % 2 == 1) ? 1500 : 0),
                             last_close + 1);
            close_at.push_back(last_close);
            close_parity.push_back(q.ctx.parity);
          end
        end
      end else if (expect_end == cyc) begin
        $error("pass %0d not ended at %0d", end_next, cyc);
        errors++;
      end

      expect_end = -1;
      if (end_next < passes.size()) begin
        pass_t q;
        q = passes[end_next];
        if (q.fired == q.shots && q.last_fire < cyc && q.retired == q.shots
            && cyc >= q.last_retire + 7 && idle_now[q.ctx.half] && !busy_now[q.ctx.half]) begin
          expect_end = cyc + 1;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset in the coarse pass of row 1, then a start in the first cycle after
  // ---------------------------------------------------------------------------
  task automatic run_reset_case();
    int start_cycle;
    wait (rows_started == 2 && fires_in_pass > 4);
    @(posedge clk);
    model_on = 1'b0;
    rst_n <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (fire) begin
        $error("fire during reset");
        errors++;
      end
    end
    ref_cal.delete();
    for (int p = 0; p < NUM_PORTS; p++) ev_cal[p].delete();
    for (int d = 0; d < NUM_DEC; d++) dec_cal[d].delete();
    clear_at = '{-1, -1};
    zoom_at  = -1;
    close_at.delete();
    close_parity.delete();
    rst_n     <= 1'b1;
    run_start <= 1'b1;
    @(posedge clk);
    run_start <= 1'b0;
    if (run_busy || acc_active || fire || stat_shots != 0 || stat_invalid != 0
        || valid_shots != '0 || run_interleaved || stat_pass_wait != 0 || fire_row != 0
        || live_halves != 2'b01 || live_parities != 2'b01) begin
      $error("state after reset: busy %b active %b shots %0d interleaved %b", run_busy, acc_active,
             stat_shots, run_interleaved);
      errors++;
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (shot_table[t].live) begin
        $error("tag %0d live after reset", t);
        errors++;
      end
    end
    @(posedge clk);
    if (!run_busy || run_interleaved !== (settings.il != 0)) begin
      $error("start in the first cycle after reset not taken");
      errors++;
    end

    // no row before the halves are cleared again, and in an interleaved run
    // no coarse pass
    repeat (50) begin
      @(posedge clk);
      if ((row_start && settings.il == 0) || pass_start || fire) begin
        $error("row start or fire before the halves were cleared");
        errors++;
      end
    end
    force half_clear = 2'b11;
    @(posedge clk);
    release half_clear;
    start_cycle = cyc;
    while (!fire && cyc - start_cycle < 20) begin
      @(posedge clk);
      if (row_start && row_number != 0) begin
        $error("row %0d after reset, expected 0", row_number);
        errors++;
      end
    end
    if (!fire) begin
      $error("no fire after the restart");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("reject=%d", reject_pct));
    settings = case_settings(test_name);

    rst_n          = 1'b0;
    run_start      = 1'b0;
    run_interleave = 1'b0;
    run_stop       = 1'b0;
    glb_cfg        = '0;
    row_cfg        = '0;
    clean          = '0;
    zoom_seen      = 1'b0;
    zoom_at        = -1;
    clear_at       = '{-1, -1};
    busy_until     = '{-100, -100};
    ready_since    = '{-1, -1};
    outstanding    = '{0, 0};
    row_open_model = '{1'b0, 1'b0};
    for (int t = 0; t < NUM_TAGS; t++) tag_live_until[t] = -10;
    for (int p = 0; p < 2; p++) begin
      row_cfg[p].coarse_shots = SHOTS_W'(settings.shots);
      row_cfg[p].fine_shots   = SHOTS_W'(settings.shots);
      row_cfg[p].shot_period  = CYCLES_W'(settings.period);
      row_cfg[p].retire_time  = CYCLES_W'(settings.retire);
      row_cfg[p].ref_timeout  = CYCLES_W'(settings.timeout);
      row_cfg[p].dither_mask  = 8'(settings.mask);
      row_cfg[p].ref_limit    = STAMP_W'(settings.limit);
    end
    glb_cfg.row_count = 16'(settings.rows);
    run_interleave    = settings.il != 0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (settings.shots == 0) begin
      $error("no case selected, +test=NAME expected");
      errors++;
    end
    clear_at = '{cyc + 10, cyc + 12};
    run_start <= 1'b1;
    @(posedge clk);
    run_start <= 1'b0;

    // a stop in one pass of the pair of rows 2 and 3
    if (settings.stop_pass >= 0) begin
      wait (passes.size() >= 5 + settings.stop_pass);
      repeat (3) @(posedge clk);
      run_stop <= 1'b1;
      @(posedge clk);
      run_stop <= 1'b0;
    end

    // a stop after the last shot of C(2), while row 3 waits for row 1
    if (settings.stop_wait != 0) begin
      wait (passes.size() >= 5 && passes[4].fired == passes[4].shots);
      repeat (20) @(posedge clk);
      if (rows_started != 3) begin
        $error("row 3 did not wait for row 1 to close");
        errors++;
      end
      run_stop <= 1'b1;
      @(posedge clk);
      run_stop <= 1'b0;
    end

    // a stop in the coarse pass of a row lets that row finish
    if (settings.stop_row >= 0) begin
      wait (rows_started == settings.stop_row + 1);
      repeat (20) @(posedge clk);
      run_stop <= 1'b1;
      @(posedge clk);
      run_stop <= 1'b0;
    end

    if (test_name == "reset" || test_name == "il_reset") run_reset_case();

    wait (run_done_seen > 0);
    repeat (20) @(posedge clk);

    if (rows_started != settings.run_rows || rows_closed != settings.run_rows || pass_ends != 2 * settings.run_rows
        || run_busy || run_done_seen != 1) begin
      $error("rows %0d closed %0d pass ends %0d busy %b", rows_started, rows_closed, pass_ends,
             run_busy);
      errors++;
    end
    exp_shots = 0;
    for (int row = 0; row < settings.run_rows; row++) begin
      exp_shots += row_set(row).coarse_shots + row_set(row).fine_shots;
    end
    if (stat_shots != 32'(exp_shots) || stat_invalid != 32'(exp_invalid)
        || stat_stray != 32'(exp_stray)) begin
      $error("statistics shots %0d invalid %0d/%0d stray %0d/%0d", stat_shots, stat_invalid,
             exp_invalid, stat_stray, exp_stray);
      errors++;
    end
    if (seen_err_invalid != exp_invalid || seen_err_stray != exp_stray) begin
      $error("error events invalid %0d stray %0d", seen_err_invalid, seen_err_stray);
      errors++;
    end
    if (seen_forward != exp_forward || seen_late != exp_late || seen_refused != exp_refused) begin
      $error("forwarded %0d/%0d late %0d/%0d refused %0d/%0d", seen_forward, exp_forward,
             seen_late, exp_late, seen_refused, exp_refused);
      errors++;
    end
    if (outstanding[0] != 0 || outstanding[1] != 0) begin
      $error("events still in flight");
      errors++;
    end
    if (!pass_wait_ok() || run_interleaved !== (settings.il != 0)) begin
      $error("pass wait %0d, expected %0d to %0d, interleaved %b", stat_pass_wait, exp_pass_wait,
             exp_pass_wait + pass_wait_slack, run_interleaved);
      errors++;
    end
    if (seen_stray_parity != exp_stray_parity) begin
      $error("stray strobes by parity %p, expected %p", seen_stray_parity, exp_stray_parity);
      errors++;
    end
    if ((test_name == "il_wait" && exp_pass_wait == 0) || (test_name == "il_zoom" && zoom_pairs == 0)
        || (test_name == "il_zoom_meet" && zoom_meets == 0)
        || (test_name == "il_vary" && deferred_retires == 0)) begin
      $error("case not reached: pass wait %0d, back-to-back zoom dones %0d, late retires %0d",
             exp_pass_wait, zoom_pairs, deferred_retires);
      errors++;
    end
    if (settings.periods != 0) begin
      int reached;
      reached = settings.il == 0
          || (long_holds > 0 && (settings.saturate == 0 || saturated_holds > 0));
      foreach (EDGE_PERIODS[i]) begin
        int p;
        p = EDGE_PERIODS[i];
        $display("period %0d: intervals %0d, first shots inside a period %0d, boundaries in time %0d",
                 p, period_intervals.exists(p) ? period_intervals[p] : 0,
                 free_firsts.exists(p) ? free_firsts[p] : 0,
                 ready_boundaries.exists(p) ? ready_boundaries[p] : 0);
        if (!period_intervals.exists(p)) reached = 0;
        if (p >= 3 && settings.il != 0 && !ready_boundaries.exists(p)) reached = 0;
        if (p == LONG_INTERVAL && settings.il == 0 && !free_firsts.exists(p)) reached = 0;
      end
      if (!reached) begin
        $error("case not reached: holds past %0d cycles %0d, past %0d cycles %0d",
               LONG_INTERVAL, long_holds, COUNTED_INTERVAL, saturated_holds);
        errors++;
      end
    end
    if (test_name == "retire" && waited_fires == 0) begin
      $error("no shot waited for its tag");
      errors++;
    end
    if (test_name == "schedule" && (overlaps == 0 || close_waits == 0)) begin
      $error("coarse passes during readout %0d, starts right after a close %0d", overlaps,
             close_waits);
      errors++;
    end
    $display("shots %0d invalid %0d stray %0d forwarded %0d late %0d refused %0d waits %0d",
             stat_shots, stat_invalid, stat_stray, seen_forward, seen_late, seen_refused,
             waited_fires);
    $display("passes %0d pass wait %0d late retires %0d back-to-back zoom dones %0d, at a pass end %0d",
             passes.size(), exp_pass_wait, deferred_retires, zoom_pairs, zoom_meets);
    if (reject_pct > 0) begin
      $display("coincidence rejects %0d", seen_rejects);
      if (seen_rejects == 0) begin
        $error("no coincidence reject was decremented");
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
