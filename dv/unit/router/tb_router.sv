// =============================================================================
// tb_router.sv : router tests against a pixel-shot reference model
// =============================================================================

module tb_router;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

  localparam int NP = 8;
  localparam int NPIX = 128;
  localparam int PPP = NPIX / NP;
  localparam int FIFO_DEPTH = 16;
  localparam int QUEUE_DEPTH = 96;
  localparam int WATCHDOG = 400000;

  // the router sees the shot table and the retire as time correction saw
  // them at the lookup of the events that arrive with them
  localparam int VIEW_DELAY = 2;

  localparam int S_IDLE = 0;
  localparam int S_OPEN = 1;
  localparam int S_REJECT = 2;
  localparam int S_LOST = 3;
  localparam int S_PENDING = 4;

  localparam int K_NONE = 0;
  localparam int K_DISCARD = 1;
  localparam int K_DELIVER = 2;
  localparam int K_UNDECIDED = 3;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                                      clk = 1'b0;
  logic                                                      rst_n;
  row_cfg_t    [          1:0]                               row_cfg;
  logic                                                      stats_clear;
  shot_entry_t [ NUM_TAGS-1:0]                               shot_table;
  pass_ctx_t                                                 acc_ctx;
  logic        [          1:0]                               link_halves;
  logic        [       NP-1:0]                               ev_valid;
  cevent_t     [       NP-1:0]                               ev;
  logic        [       NP-1:0]                               port_down;
  logic        [       NP-1:0]                               link_err;
  logic        [       NP-1:0][PIXEL_W-1:0]                  link_err_pixel;
  logic                                                      retire;
  logic        [    TAG_W-1:0]                               retire_tag;
  logic                                                      retire_valid_shot;
  pass_ctx_t                                                 retire_ctx;
  logic                                                      pass_start;
  pass_info_t                                                pass_start_info;
  logic        [NUM_BANKS-1:0]                               bq_valid;
  bevent_t     [NUM_BANKS-1:0]                               bq;
  logic        [NUM_BANKS-1:0]                               bq_ready;
  logic        [          1:0][   NPIX-1:0][  DISCARD_W-1:0] discards;
  logic        [          1:0][   NPIX-1:0]                  pix_overrun;
  logic        [          1:0][   NPIX-1:0]                  pix_link;
  logic        [     2*NP-1:0]                               dec;
  logic        [     2*NP-1:0]                               dec_half;
  logic        [       NP-1:0][       31:0]                  cnt_overrun;
  logic        [       NP-1:0][       31:0]                  cnt_down_shots;
  logic        [         31:0]                               stat_orphans;
  logic        [         31:0]                               stat_discards;
  logic                                                      irq_overrun;
  logic                                                      err_valid;
  err_event_t                                                err;
  logic        [          1:0][   NPIX-1:0][PIX_TOTAL_W-1:0] reject;
  logic        [          1:0][       11:0]                  reject_dec;
  logic        [         31:0]                               stat_rejects;

  always #1 clk = ~clk;

  mlh_router #(
      .NUM_PIXELS(NPIX),
      .NUM_PORTS (NP)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_row_cfg           (row_cfg),
      .i_stats_clear       (stats_clear),
      .i_shot_table        (shot_table),
      .i_link_halves       (link_halves),
      .i_cal               ('0),
      .i_coinc_hold        (COINC_HOLD_W'(16)),
      .i_valid             (ev_valid),
      .i_event             (ev),
      .i_port_down         (port_down),
      .i_link_err          (link_err),
      .i_link_err_pixel    (link_err_pixel),
      .i_retire            (retire),
      .i_retire_tag        (retire_tag),
      .i_retire_valid_shot (retire_valid_shot),
      .i_retire_ctx        (retire_ctx),
      .i_pass_start        (pass_start),
      .i_pass_start_info   (pass_start_info),
      .o_bq_valid          (bq_valid),
      .o_bq                (bq),
      .i_bq_ready          (bq_ready),
      .o_discards          (discards),
      .o_pix_overrun       (pix_overrun),
      .o_pix_link          (pix_link),
      .o_reject            (reject),
      .o_reject_dec        (reject_dec),
      .o_inflight_dec      (dec),
      .o_inflight_dec_half (dec_half),
      .o_cnt_overrun       (cnt_overrun),
      .o_cnt_down_shots    (cnt_down_shots),
      .o_stat_orphans      (stat_orphans),
      .o_stat_discards     (stat_discards),
      .o_stat_coinc_rejects(stat_rejects),
      .o_irq_overrun       (irq_overrun),
      .o_err_valid         (err_valid),
      .o_err               (err)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  int errors = 0;
  string test_name;
  int cycle = 0;
  bit strict = 1'b1;  // bank level known exactly at every first event
  bit contract = 1'b0;  // inside the sensor contract, no overrun allowed
  int spacing = 4;  // cycles between serialized events
  bit serialize = 1'b1;

  // halves with a live tag, else the half of the latest pass start
  bit live_rule = 1'b0;

  always_comb begin
    link_halves = '0;
    if (live_rule) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (shot_table[t].live) link_halves[shot_table[t].ctx.half] = 1'b1;
      end
    end
    if (link_halves == '0) link_halves[acc_ctx.half] = 1'b1;
  end

  // model
  int mstate[NP][PPP][NUM_TAGS];
  int mdisc[2][NPIX];
  bit movr[2][NPIX];
  bit mlink[2][NPIX];
  bit mdown_seen[NP][NUM_TAGS];
  bit movr_seen[NP][2];
  int prev_kind[NP];
  cevent_t prev_ev[NP];
  int prev_ub[NP];
  int delivered[NUM_BANKS];
  int popped[NUM_BANKS];
  int port_in[NP];
  int port_out[NP];
  int max_level[NUM_BANKS];
  bevent_t expq[NP][NUM_BANKS][$];

  longint m_orphans = 0;
  longint m_discards = 0;
  longint m_overruns[NP];
  longint m_down_shots[NP];
  int m_err = 0;
  int seen_err = 0;
  int seen_irq = 0;
  int n_delivered = 0;
  int n_rejected = 0;
  int n_popped = 0;
  int popped_pix[NPIX];

  // stimulus
  cevent_t srcq[NP][$];
  int gport[$];
  cevent_t gev[$];
  int last_sent[NP];
  int glast = 0;
  int ctime_seq = 0;

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Event drivers, inputs change at the falling edge
  // ---------------------------------------------------------------------------
  int port_gap[NP];

  // events planned for one cycle, ahead of the queues
  cevent_t plan_ev[NP];
  int plan_at[NP];

  always @(negedge clk) begin
    ev_valid <= '0;
    if (rst_n) begin
      for (int p = 0; p < NP; p++) begin
        if (plan_at[p] == cycle) begin
          ev_valid[p] <= 1'b1;
          ev[p]       <= plan_ev[p];
          plan_at[p] = -1;
        end
      end
      if (serialize) begin
        if (gport.size() > 0 && (cycle - glast) >= spacing) begin
          ev_valid[gport[0]] <= 1'b1;
          ev[gport[0]]       <= gev[0];
          void'(gport.pop_front());
          void'(gev.pop_front());
          glast = cycle;
        end
      end else begin
        for (int p = 0; p < NP; p++) begin
          if (srcq[p].size() > 0 && (cycle - last_sent[p]) >= port_gap[p]) begin
            ev_valid[p] <= 1'b1;
            ev[p]       <= srcq[p].pop_front();
            last_sent[p] = cycle;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model, stepped at each rising edge
  // ---------------------------------------------------------------------------
  function automatic int port_of(logic [PIXEL_W-1:0] pixel);
    return int'(pixel) / PPP;
  endfunction

  function automatic int qlevel(int bank);
    return delivered[bank] - popped[bank];
  endfunction

  function automatic bevent_t to_bevent(cevent_t e);
    bevent_t b;
    b.pixel = e.pixel;
    b.ctime = e.ctime;
    b.tot   = e.tot;
    b.ctx   = e.ctx;
    return b;
  endfunction

  task automatic model_deliver(int p, cevent_t e, logic lost);
    int bank;
    bank = int'(e.pixel) % NUM_BANKS;
    if (lost) begin
      if (contract) begin
        $error("port %0d overrun inside the contract", p);
        errors++;
      end
      if (port_in[p] - port_out[p] < FIFO_DEPTH) begin
        $error("port %0d overrun with at most %0d events queued", p, port_in[p] - port_out[p]);
        errors++;
      end
      movr[e.ctx.half][e.pixel] = 1'b1;
      m_overruns[p]++;
      if (!movr_seen[p][e.ctx.half]) m_err++;
      movr_seen[p][e.ctx.half] = 1'b1;
    end else begin
      expq[p][bank].push_back(to_bevent(e));
      delivered[bank]++;
      port_in[p]++;
      n_delivered++;
      if (qlevel(bank) > max_level[bank]) max_level[bank] = qlevel(bank);
    end
  endtask

  // shot table and retire, newest first, so entry VIEW_DELAY is the router's view
  typedef struct {
    shot_entry_t [NUM_TAGS-1:0] shots;
    logic                       retire;
    logic [TAG_W-1:0]           tag;
    logic                       valid;
    logic                       half;
  } view_t;

  view_t view_hist[$];

  task automatic model_step();
    bit usable[NUM_TAGS];
    int thr;
    int lpix;
    int tag;
    int st;
    view_t now;
    view_t view;

    now.shots  = shot_table;
    now.retire = retire;
    now.tag    = retire_tag;
    now.valid  = retire_valid_shot;
    now.half   = retire_ctx.half;
    view_hist.push_front(now);
    view = view_hist.pop_back();

    // decrements of the previous cycle
    for (int p = 0; p < NP; p++) begin
      logic dd;
      logic od;
      dd   = dec[p];
      od   = dec[NP+p];
      lpix = int'(prev_ev[p].pixel) % PPP;
      tag  = int'(prev_ev[p].tag);
      case (prev_kind[p])
        K_NONE: begin
          if (dd || od) begin
            $error("port %0d: decrement with no event", p);
            errors++;
          end
        end
        K_DISCARD: begin
          if (!dd || od || dec_half[p] != prev_ev[p].ctx.half) begin
            $error("port %0d: discard decrement %0b/%0b half %0b", p, dd, od, dec_half[p]);
            errors++;
          end
        end
        K_DELIVER: begin
          if (dd) begin
            $error("port %0d: delivered event decremented as discard", p);
            errors++;
          end
          if (od && dec_half[NP+p] != prev_ev[p].ctx.half) begin
            $error("port %0d: overrun decrement half", p);
            errors++;
          end
          model_deliver(p, prev_ev[p], od);
        end
        K_UNDECIDED: begin
          if (dd) begin
            if (od) begin
              $error("port %0d: discard and overrun together", p);
              errors++;
            end
            mstate[p][lpix][tag] = S_REJECT;
            n_rejected++;
          end else begin
            mstate[p][lpix][tag] = S_OPEN;
            model_deliver(p, prev_ev[p], od);
          end
        end
        default: ;
      endcase
      prev_kind[p] = K_NONE;
    end

    for (int t = 0; t < NUM_TAGS; t++) begin
      usable[t] = view.shots[t].live && !(view.retire && view.tag == TAG_W'(t));
    end

    // pass start clears its half
    if (pass_start) begin
      for (int pix = 0; pix < NPIX; pix++) begin
        mdisc[pass_start_info.ctx.half][pix] = 0;
        movr[pass_start_info.ctx.half][pix]  = 1'b0;
        mlink[pass_start_info.ctx.half][pix] = 1'b0;
      end
      for (int p = 0; p < NP; p++) movr_seen[p][pass_start_info.ctx.half] = 1'b0;
    end

    // port down marking
    for (int p = 0; p < NP; p++) begin
      if (port_down[p]) begin
        for (int t = 0; t < NUM_TAGS; t++) begin
          if (usable[t]) begin
            mdown_seen[p][t] = 1'b1;
            for (int l = 0; l < PPP; l++) begin
              if (mstate[p][l][t] < S_REJECT) mstate[p][l][t] = S_LOST;
              mlink[view.shots[t].ctx.half][p*PPP+l] = 1'b1;
            end
          end
        end
      end
    end

    // events
    for (int p = 0; p < NP; p++) begin
      if (ev_valid[p]) begin
        prev_ev[p] = ev[p];
        tag = int'(ev[p].tag);
        lpix = int'(ev[p].pixel) % PPP;
        if (port_of(ev[p].pixel) != p || !usable[tag]) begin
          prev_kind[p] = K_DISCARD;
          m_orphans++;
        end else begin
          st = mstate[p][lpix][tag];
          case (st)
            S_OPEN:   prev_kind[p] = K_DELIVER;
            S_IDLE: begin
              if (!ev[p].first) begin
                prev_kind[p] = K_DISCARD;
                mstate[p][lpix][tag] = S_LOST;
                m_orphans++;
              end else begin
                thr = int'(row_cfg[ev[p].ctx.parity].queue_threshold);
                if (qlevel(int'(ev[p].pixel) % NUM_BANKS) < thr) begin
                  prev_kind[p] = K_DELIVER;
                  mstate[p][lpix][tag] = S_OPEN;
                end else if (strict) begin
                  prev_kind[p] = K_DISCARD;
                  mstate[p][lpix][tag] = S_REJECT;
                  n_rejected++;
                end else begin
                  prev_kind[p] = K_UNDECIDED;
                  mstate[p][lpix][tag] = S_PENDING;
                end
              end
            end
            S_REJECT: prev_kind[p] = K_DISCARD;
            S_LOST: begin
              prev_kind[p] = K_DISCARD;
              m_orphans++;
            end
            default: begin
              $error("model: event on a pending pixel-shot");
              errors++;
            end
          endcase
        end
      end
    end

    // retire
    if (view.retire) begin
      tag = int'(view.tag);
      for (int p = 0; p < NP; p++) begin
        for (int l = 0; l < PPP; l++) begin
          if (view.valid && mstate[p][l][tag] >= S_REJECT) begin
            if (mdisc[view.half][p*PPP+l] < 2047) mdisc[view.half][p*PPP+l]++;
            m_discards++;
          end
          mstate[p][l][tag] = S_IDLE;
        end
        if (view.valid && mdown_seen[p][tag]) m_down_shots[p]++;
        mdown_seen[p][tag] = 1'b0;
      end
    end

    // link errors
    for (int p = 0; p < NP; p++) begin
      if (link_err[p] && port_of(link_err_pixel[p]) == p) begin
        for (int h = 0; h < 2; h++) begin
          if (link_halves[h]) mlink[h][link_err_pixel[p]] = 1'b1;
        end
      end
    end

    // bank queue outputs
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bq_valid[b] && bq_ready[b]) begin
        int p;
        bevent_t exp_ev;
        p = port_of(bq[b].pixel);
        if (int'(bq[b].pixel) % NUM_BANKS != b) begin
          $error("bank %0d: pixel %0d in the wrong bank", b, bq[b].pixel);
          errors++;
        end else if (p >= NP || expq[p][b].size() == 0) begin
          $error("bank %0d: unexpected event of pixel %0d", b, bq[b].pixel);
          errors++;
        end else begin
          exp_ev = expq[p][b].pop_front();
          if (exp_ev != bq[b]) begin
            $error("bank %0d port %0d: got %h expected %h", b, p, bq[b], exp_ev);
            errors++;
          end
          popped[b]++;
          popped_pix[bq[b].pixel]++;
          port_out[p]++;
          n_popped++;
        end
      end
    end

    if (err_valid) begin
      seen_err++;
      if (err.source != ERR_SRC_ROUTER || err.code != 8'h01) begin
        $error("error event source %0d code %0d", err.source, err.code);
        errors++;
      end
    end
    if (irq_overrun) seen_irq++;
  endtask

  always @(posedge clk) begin
    if (rst_n) model_step();
  end

  // per-half state against the model, after each edge
  always @(negedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < 2; h++) begin
        for (int pix = 0; pix < NPIX; pix++) begin
          if (int'(discards[h][pix]) != mdisc[h][pix]) begin
            $error("discards[%0d][%0d] = %0d, model %0d", h, pix, discards[h][pix], mdisc[h][pix]);
            errors++;
          end
          if (pix_link[h][pix] != mlink[h][pix]) begin
            $error("link[%0d][%0d] = %0b, model %0b", h, pix, pix_link[h][pix], mlink[h][pix]);
            errors++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic cevent_t make_event(int pixel, int tag, bit first, bit half, bit parity);
    cevent_t e;
    e.pixel      = PIXEL_W'(pixel);
    e.ctime      = CTIME_W'(ctime_seq);
    e.tot        = TOT_W'($urandom);
    e.tag        = TAG_W'(tag);
    e.first      = first;
    e.ctx.half   = half;
    e.ctx.pass   = half ? PASS_FINE : PASS_COARSE;
    e.ctx.parity = parity;
    ctime_seq++;
    return e;
  endfunction

  // one event in the serialized order
  task automatic send(int port, int pixel, int tag, bit first);
    gport.push_back(port);
    gev.push_back(make_event(pixel, tag, first, shot_table[tag].ctx.half, shot_table[tag].ctx.parity
                  ));
  endtask

  task automatic send_pshot(int port, int pixel, int tag, int n);
    for (int i = 0; i < n; i++) send(port, pixel, tag, i == 0);
  endtask

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain_inputs();
    while (gport.size() > 0) @(negedge clk);
    for (int p = 0; p < NP; p++) begin
      while (srcq[p].size() > 0) @(negedge clk);
    end
    idle(4);
  endtask

  task automatic drain_outputs();
    logic [NUM_BANKS-1:0] saved;
    saved = bq_ready;
    drain_inputs();
    bq_ready = '1;
    while (bq_valid != '0) @(negedge clk);
    idle(4);
    bq_ready = saved;
  endtask

  task automatic fire(int tag, bit half, bit parity);
    @(negedge clk);
    shot_table[tag].live       = 1'b1;
    shot_table[tag].ctx.half   = half;
    shot_table[tag].ctx.pass   = half ? PASS_FINE : PASS_COARSE;
    shot_table[tag].ctx.parity = parity;
    idle(VIEW_DELAY);
  endtask

  // retire pulse with live still high, live falls after it, then the router
  // takes it VIEW_DELAY cycles later
  task automatic retire_pulse(int tag, bit valid);
    @(negedge clk);
    retire            = 1'b1;
    retire_tag        = TAG_W'(tag);
    retire_valid_shot = valid;
    retire_ctx        = shot_table[tag].ctx;
    @(negedge clk);
    retire               = 1'b0;
    shot_table[tag].live = 1'b0;
  endtask

  task automatic do_retire(int tag, bit valid);
    retire_pulse(tag, valid);
    idle(VIEW_DELAY);
  endtask

  task automatic do_pass_start(bit half);
    @(negedge clk);
    pass_start               = 1'b1;
    pass_start_info          = '0;
    pass_start_info.ctx.half = half;
    pass_start_info.ctx.pass = half ? PASS_FINE : PASS_COARSE;
    acc_ctx.half             = half;
    acc_ctx.pass             = half ? PASS_FINE : PASS_COARSE;
    @(negedge clk);
    pass_start = 1'b0;
  endtask

  task automatic set_threshold(int parity, int value);
    row_cfg[parity].queue_threshold = 6'(value);
  endtask

  task automatic expect_eq(string what, longint got, longint exp);
    if (got != exp) begin
      $error("%s = %0d, expected %0d", what, got, exp);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Bank 0 is held while pixel-shots of its pixels are offered, so the level
  // at each first event is known exactly.
  task automatic test_threshold();
    set_threshold(0, 4);
    set_threshold(1, 10);
    do_pass_start(1'b0);
    fire(0, 1'b0, 1'b0);
    bq_ready[0] = 1'b0;

    send(0, 0, 0, 1'b1);  // pixel 0 opens at level 0
    send(1, 24, 0, 1'b1);  // pixel 24 opens at level 1
    send(0, 0, 0, 1'b0);
    send(0, 0, 0, 1'b0);
    send(0, 8, 0, 1'b1);  // level 4, refused
    send(0, 0, 0, 1'b0);  // still delivered above the threshold
    send(1, 24, 0, 1'b0);
    send(0, 8, 0, 1'b0);
    send(0, 8, 0, 1'b0);
    send_pshot(2, 33, 0, 3);  // bank 1, admitted
    send_pshot(3, 48, 0, 2);  // bank 0, refused
    drain_inputs();
    expect_eq("bank 0 level", qlevel(0), 6);

    // parity 1 set, threshold 10, at level 6
    fire(1, 1'b0, 1'b1);
    send_pshot(4, 64, 1, 3);
    drain_inputs();
    expect_eq("bank 0 level", qlevel(0), 9);
    send_pshot(5, 80, 1, 2);  // level 9 < 10
    send_pshot(6, 96, 1, 2);  // level 10, refused
    drain_outputs();
    do_retire(0, 1'b1);
    do_retire(1, 1'b1);
    idle(2);
    expect_eq("discards pixel 8", discards[0][8], 1);
    expect_eq("discards pixel 48", discards[0][48], 1);
    expect_eq("discards pixel 96", discards[0][96], 1);
    expect_eq("discards pixel 0", discards[0][0], 0);
    expect_eq("discards pixel 24", discards[0][24], 0);

    // threshold 0 refuses every pixel-shot, a retire of an invalid shot counts nothing
    set_threshold(0, 0);
    fire(2, 1'b0, 1'b0);
    fire(3, 1'b0, 1'b0);
    for (int p = 0; p < NP; p++) send_pshot(p, p * PPP + 3, 2, 2);
    send_pshot(0, 8, 3, 2);
    drain_outputs();
    do_retire(2, 1'b1);
    do_retire(3, 1'b0);
    idle(2);
    expect_eq("discards pixel 8", discards[0][8], 1);
    expect_eq("discards pixel 3", discards[0][3], 1);

    // random pixel-shots one event at a time with random bank stalls
    set_threshold(0, 6);
    set_threshold(1, 3);
    for (int round = 0; round < 30; round++) begin
      int tag;
      tag = round % NUM_TAGS;
      fire(tag, 1'b0, 1'(round % 2));
      for (int b = 0; b < NUM_BANKS; b++) bq_ready[b] = ($urandom_range(0, 2) == 0);
      for (int k = 0; k < 12; k++) begin
        int p;
        p = $urandom_range(0, NP - 1);
        send_pshot(p, p * PPP + $urandom_range(0, PPP - 1), tag, $urandom_range(1, 4));
      end
      drain_outputs();
      do_retire(tag, 1'b1);
    end
  endtask

  task automatic test_orphan();
    set_threshold(0, 63);
    do_pass_start(1'b0);
    fire(0, 1'b0, 1'b0);
    send(0, 5, 0, 1'b0);  // no open pixel-shot
    send(0, 5, 0, 1'b0);
    send(0, 5, 0, 1'b1);  // first on a lost pixel-shot
    send(1, 5, 0, 1'b1);  // pixel of port 0 on port 1
    send(2, 40, 4, 1'b1);  // tag not live
    send_pshot(3, 50, 0, 3);  // ordinary
    drain_outputs();
    expect_eq("orphans in flight", m_orphans, 5);
    do_retire(0, 1'b1);
    idle(4);
    expect_eq("discards pixel 5", discards[0][5], 1);
    expect_eq("discards pixel 40", discards[0][40], 0);
    expect_eq("discards pixel 50", discards[0][50], 0);
    expect_eq("orphan statistic", stat_orphans, 5);
    expect_eq("discard statistic", stat_discards, 1);
  endtask

  task automatic test_port_down();
    set_threshold(0, 63);
    set_threshold(1, 63);
    do_pass_start(1'b1);
    fire(0, 1'b1, 1'b1);
    fire(1, 1'b1, 1'b1);
    send(2, 35, 0, 1'b1);  // open
    send(2, 36, 1, 1'b1);
    send(2, 35, 0, 1'b0);
    drain_inputs();
    @(negedge clk);
    port_down[2] = 1'b1;
    idle(5);
    fire(2, 1'b1, 1'b1);  // fired while down
    idle(3);
    port_down[2] = 1'b0;
    idle(2);
    fire(3, 1'b1, 1'b1);  // fired after relock
    send(2, 35, 0, 1'b0);  // closed, orphan
    send(2, 36, 1, 1'b0);
    send(2, 37, 2, 1'b1);  // tag live during the down interval
    send_pshot(2, 38, 3, 3);  // new shot, admitted
    send_pshot(3, 49, 0, 2);  // other port unaffected
    drain_outputs();
    expect_eq("orphans", m_orphans, 3);
    for (int t = 0; t < 4; t++) do_retire(t, 1'b1);
    idle(4);
    for (int pix = 32; pix < 48; pix++) begin
      expect_eq($sformatf("half 1 discards pixel %0d", pix), discards[1][pix], 3);
      expect_eq($sformatf("half 1 link pixel %0d", pix), pix_link[1][pix], 1);
      expect_eq($sformatf("half 0 link pixel %0d", pix), pix_link[0][pix], 0);
    end
    expect_eq("discards pixel 49", discards[1][49], 0);
    expect_eq("down shots port 2", cnt_down_shots[2], 3);
    expect_eq("down shots port 3", cnt_down_shots[3], 0);

    // link error names a pixel in the accumulating half, stray pixel ignored
    @(negedge clk);
    link_err[4]       = 1'b1;
    link_err_pixel[4] = 7'd70;
    link_err[5]       = 1'b1;
    link_err_pixel[5] = 7'd10;
    @(negedge clk);
    link_err = '0;
    idle(2);
    expect_eq("link pixel 70", pix_link[1][70], 1);
    expect_eq("link pixel 10", pix_link[1][10], 0);
  endtask

  // one lost pixel-shot counted once, whatever hit it
  task automatic test_once();
    set_threshold(0, 2);
    do_pass_start(1'b0);
    fire(0, 1'b0, 1'b0);
    fire(1, 1'b0, 1'b0);
    bq_ready[1] = 1'b0;
    send_pshot(0, 1, 0, 2);  // bank 1 level 2
    send_pshot(0, 9, 0, 3);  // refused
    send(0, 9, 0, 1'b1);  // a second first, still refused
    send(0, 9, 1, 1'b0);  // orphan on tag 1
    send(0, 9, 1, 1'b1);  // then its first
    send(0, 9, 1, 1'b0);
    drain_outputs();
    do_retire(0, 1'b1);
    do_retire(1, 1'b1);
    idle(4);
    expect_eq("discards pixel 9, refusal and orphan", discards[0][9], 2);
    expect_eq("discards pixel 1", discards[0][1], 0);

    // port down on top of an orphan and an open pixel-shot
    fire(2, 1'b0, 1'b0);
    fire(3, 1'b0, 1'b0);
    send(0, 9, 2, 1'b0);  // orphan
    send_pshot(0, 1, 3, 2);  // open, bank 1 level 2
    send(0, 9, 3, 1'b1);  // refused
    drain_inputs();
    @(negedge clk);
    port_down[0] = 1'b1;
    @(negedge clk);
    port_down[0] = 1'b0;
    send(0, 9, 2, 1'b0);
    send(0, 1, 3, 1'b0);  // orphan after the close
    send(0, 9, 3, 1'b0);  // refused before the down, not an orphan
    drain_outputs();
    expect_eq("orphans", m_orphans, 6);
    do_retire(2, 1'b1);
    do_retire(3, 1'b1);
    idle(4);
    expect_eq("discards pixel 9, down, orphan and refusal", discards[0][9], 4);
    expect_eq("discards pixel 1, closed", discards[0][1], 2);
    expect_eq("discards pixel 15", discards[0][15], 2);
    expect_eq("discards pixel 16", discards[0][16], 0);
  endtask

  // 64 events on one pixel at the port rate into a bank served one cycle in two
  task automatic test_burst();
    int tags_used;
    contract  = 1'b1;
    strict    = 1'b0;
    serialize = 1'b0;
    set_threshold(0, 63);
    do_pass_start(1'b0);
    for (int t = 0; t < 4; t++) fire(t, 1'b0, 1'b0);

    // fill bank 0 to 62 while it is held
    bq_ready = '1;
    bq_ready[0] = 1'b0;
    for (int p = 0; p < NP; p++) port_gap[p] = 2 * NP;
    for (int k = 0; k < 62; k++) begin
      int p;
      p = k % NP;
      srcq[p].push_back(make_event(p * PPP, 0, k < NP, 1'b0, 1'b0));
    end
    drain_inputs();
    idle(8);
    expect_eq("preload level", qlevel(0), 62);
    expect_eq("preload level in the queue", dut.queue_level[0], 62);
    for (int p = 0; p < NP; p++) port_gap[p] = 2;

    // burst on pixel 16 with contract background on every port
    fork
      begin
        srcq[1].push_back(make_event(24, 1, 1'b1, 1'b0, 1'b0));
        for (int i = 1; i < 64; i++) srcq[1].push_back(make_event(24, 1, 1'b0, 1'b0, 1'b0));
      end
      begin
        for (int i = 0; i < 300; i++) begin
          @(negedge clk);
          bq_ready[0] = (i % 2 == 0);
          for (int p = 0; p < NP; p++) begin
            if (p != 1 && $urandom_range(0, 999) < 114) begin
              int pix;
              pix = p * PPP + $urandom_range(0, PPP - 1);
              if (mstate[p][pix%PPP][2] == S_IDLE) begin
                srcq[p].push_back(make_event(pix, 2, 1'b1, 1'b0, 1'b0));
              end else begin
                srcq[p].push_back(make_event(pix, 2, 1'b0, 1'b0, 1'b0));
              end
            end
          end
        end
      end
    join
    drain_outputs();
    for (int t = 0; t < 4; t++) do_retire(t, 1'b1);
    idle(4);
    expect_eq("burst pixel discards", discards[0][24], 0);
    expect_eq("overruns port 1", cnt_overrun[1], 0);
    expect_eq("burst events out", popped_pix[24], 64);
    $display("burst: bank 0 level at most %0d of %0d", max_level[0], QUEUE_DEPTH);
  endtask

  // the sensor sends one event a cycle into a held bank
  task automatic test_overrun();
    strict    = 1'b0;
    serialize = 1'b0;
    set_threshold(0, 63);
    set_threshold(1, 63);
    do_pass_start(1'b0);
    do_pass_start(1'b1);
    fire(0, 1'b0, 1'b0);
    fire(1, 1'b1, 1'b1);
    bq_ready = '1;
    bq_ready[3] = 1'b0;
    port_gap[0] = 1;
    port_gap[6] = 1;
    for (int i = 0; i < 150; i++) srcq[0].push_back(make_event(3, 0, i == 0, 1'b0, 1'b0));
    for (int i = 0; i < 20; i++) srcq[0].push_back(make_event(4, 0, i == 0, 1'b0, 1'b0));
    for (int i = 0; i < 140; i++) srcq[6].push_back(make_event(99, 1, i == 0, 1'b1, 1'b1));
    drain_inputs();
    drain_outputs();
    do_retire(0, 1'b1);
    do_retire(1, 1'b1);
    idle(4);
    expect_eq("overruns port 0", cnt_overrun[0], m_overruns[0]);
    expect_eq("overruns port 6", cnt_overrun[6], m_overruns[6]);
    if (m_overruns[0] == 0 || m_overruns[6] == 0) begin
      $error("no overrun seen");
      errors++;
    end
    expect_eq("overrun flag pixel 3", pix_overrun[0][3], 1);
    expect_eq("overrun flag pixel 99", pix_overrun[1][99], 1);
    expect_eq("overrun flag pixel 4, behind the held head", pix_overrun[0][4], 1);
    expect_eq("discards pixel 3", discards[0][3], 0);
    expect_eq("error events", seen_err, 2);
    if (seen_irq == 0) begin
      $error("no overrun interrupt");
      errors++;
    end

    // a new pass of half 0 clears its flag and arms the error event again
    do_pass_start(1'b0);
    idle(2);
    expect_eq("overrun flag after pass start", pix_overrun[0][3], 0);
    expect_eq("overrun flag other half", pix_overrun[1][99], 1);
    fire(2, 1'b0, 1'b0);
    bq_ready[3] = 1'b0;
    for (int i = 0; i < 130; i++) srcq[0].push_back(make_event(11, 2, i == 0, 1'b0, 1'b0));
    drain_outputs();
    do_retire(2, 1'b1);
    idle(4);
    expect_eq("error events", seen_err, 3);
  endtask

  // discards in C(r+1) while R(r) holds the fine half
  task automatic test_two_pass();
    set_threshold(0, 1);
    set_threshold(1, 1);
    do_pass_start(1'b1);
    fire(0, 1'b1, 1'b0);
    bq_ready[2] = 1'b0;
    send_pshot(0, 2, 0, 2);
    send_pshot(0, 10, 0, 2);  // refused in half 1
    drain_inputs();
    do_retire(0, 1'b1);
    bq_ready[2] = 1'b1;
    drain_outputs();
    idle(2);
    expect_eq("half 1 pixel 10", discards[1][10], 1);

    // next coarse pass, half 1 untouched
    do_pass_start(1'b0);
    for (int s = 0; s < 5; s++) begin
      fire(s, 1'b0, 1'b1);
      bq_ready[2] = 1'b0;
      send_pshot(1, 18, s, 2);
      send_pshot(0, 10, s, 2);
      drain_inputs();
      do_retire(s, 1'b1);
      bq_ready[2] = 1'b1;
      drain_outputs();
    end
    idle(2);
    expect_eq("half 0 pixel 10", discards[0][10], 5);
    expect_eq("half 1 pixel 10", discards[1][10], 1);

    // fine pass of the next row clears half 1 only
    do_pass_start(1'b1);
    idle(2);
    expect_eq("half 1 pixel 10 cleared", discards[1][10], 0);
    expect_eq("half 0 pixel 10 held", discards[0][10], 5);
  endtask

  // link flags with the tags of two passes live
  task automatic pass_start_parity(bit half, bit parity);
    @(negedge clk);
    pass_start                 = 1'b1;
    pass_start_info            = '0;
    pass_start_info.ctx.half   = half;
    pass_start_info.ctx.pass   = PASS_COARSE;
    pass_start_info.ctx.parity = parity;
    acc_ctx                    = pass_start_info.ctx;
    @(negedge clk);
    pass_start = 1'b0;
  endtask

  task automatic link_pulse(int pixel);
    int port;
    port = pixel / PPP;
    @(negedge clk);
    link_err[port]       = 1'b1;
    link_err_pixel[port] = PIXEL_W'(pixel);
    @(negedge clk);
    link_err = '0;
    idle(2);
  endtask

  task automatic expect_link(string what, int pixel, bit half0, bit half1);
    expect_eq($sformatf("%s, half 0 link pixel %0d", what, pixel), pix_link[0][pixel], half0);
    expect_eq($sformatf("%s, half 1 link pixel %0d", what, pixel), pix_link[1][pixel], half1);
  endtask

  task automatic test_interleave();
    set_threshold(0, 63);
    set_threshold(1, 63);

    // C(r) in half 0, its tags alone
    pass_start_parity(1'b0, 1'b0);
    fire(0, 1'b0, 1'b0);
    fire(1, 1'b0, 1'b0);
    link_pulse(20);
    expect_link("one pass live", 20, 1, 0);

    // C(r+1) in half 1 while the tags of C(r) are live
    pass_start_parity(1'b1, 1'b1);
    fire(2, 1'b1, 1'b1);
    fire(3, 1'b1, 1'b1);
    send_pshot(1, 21, 0, 2);
    send_pshot(1, 22, 2, 2);
    drain_outputs();
    link_pulse(21);
    link_pulse(40);
    expect_link("two passes live", 21, 1, 1);
    expect_link("two passes live", 40, 1, 1);
    expect_link("two passes live", 20, 1, 0);

    // port down flags both halves
    @(negedge clk);
    port_down[3] = 1'b1;
    idle(3);
    port_down[3] = 1'b0;
    idle(2);
    for (int pix = 48; pix < 64; pix++) expect_link("port down", pix, 1, 1);

    // C(r) retires, only half 1 is live
    do_retire(0, 1'b1);
    do_retire(1, 1'b1);
    link_pulse(70);
    expect_link("half 1 live", 70, 0, 1);

    // F(r) starts in half 0 and clears half 0 only
    pass_start_parity(1'b0, 1'b0);
    idle(2);
    expect_link("half 0 clear", 21, 0, 1);
    expect_link("half 0 clear", 40, 0, 1);
    expect_link("half 0 clear", 20, 0, 0);
    expect_link("half 0 clear", 70, 0, 1);
    for (int pix = 48; pix < 64; pix++) expect_link("half 0 clear", pix, 0, 1);

    // a link error in the clear cycle of half 0 with both halves live
    fire(4, 1'b0, 1'b0);
    @(negedge clk);
    pass_start                 = 1'b1;
    pass_start_info            = '0;
    pass_start_info.ctx.half   = 1'b0;
    pass_start_info.ctx.parity = 1'b0;
    link_err[5]                = 1'b1;
    link_err_pixel[5]          = PIXEL_W'(85);
    @(negedge clk);
    pass_start = 1'b0;
    link_err   = '0;
    idle(2);
    expect_link("set in the clear cycle", 85, 1, 1);

    // C(r+1) retires, F(r+1) clears half 1
    do_retire(2, 1'b1);
    do_retire(3, 1'b1);
    link_pulse(100);
    expect_link("half 0 live", 100, 1, 0);
    pass_start_parity(1'b1, 1'b1);
    idle(2);
    expect_link("half 1 clear", 21, 0, 0);
    expect_link("half 1 clear", 85, 1, 0);
    expect_link("half 1 clear", 100, 1, 0);
    do_retire(4, 1'b1);
    drain_outputs();
  endtask

  // random multi-port traffic with stalls, port downs, orphans and late events;
  // with overlap the last shots of a pass retire after the next pass has
  // started in the other half, as in an interleaved run
  task automatic test_random(bit overlap);
    bit half;
    int next_tag;
    int held[$];
    strict    = 1'b0;
    serialize = 1'b0;
    half      = 1'b0;
    next_tag  = 0;
    for (int p = 0; p < NP; p++) port_gap[p] = $urandom_range(1, 2);
    for (int pass = 0; pass < 6; pass++) begin
      set_threshold(0, $urandom_range(2, 24));
      set_threshold(1, $urandom_range(2, 24));
      do_pass_start(half);
      for (int batch = 0; batch < 6; batch++) begin
        int tags[$];
        int pool[$];
        for (int k = 0; k < 3; k++) begin
          fire(next_tag, half, 1'(pass % 2));
          tags.push_back(next_tag);
          next_tag = (next_tag + 1) % NUM_TAGS;
        end
        pool = tags;
        if (overlap && batch == 0) pool = {tags, held};
        for (int p = 0; p < NP; p++) begin
          cevent_t pshots[$][$];
          int n;
          n = $urandom_range(2, 10);
          for (int k = 0; k < n; k++) begin
            int pix;
            int tag;
            int len;
            cevent_t one[$];
            tag = pool[$urandom_range(0, pool.size()-1)];
            pix = p * PPP + $urandom_range(0, PPP - 1);
            if ($urandom_range(0, 30) == 0) pix = $urandom_range(0, NPIX - 1);
            len = $urandom_range(1, 12);
            for (int i = 0; i < len; i++) begin
              bit first;
              first = (i == 0) && ($urandom_range(0, 20) != 0);
              one.push_back(make_event(
                            pix, tag, first, shot_table[tag].ctx.half, shot_table[tag].ctx.parity));
            end
            if ($urandom_range(0, 40) == 0) begin
              one.push_back(make_event(pix, (tags[2] + 3) % NUM_TAGS, 1'b1, half, 1'(pass % 2)));
            end
            pshots.push_back(one);
          end
          // merge the pixel-shots, each in its own order
          while (pshots.size() > 0) begin
            int pick;
            pick = $urandom_range(0, pshots.size() - 1);
            srcq[p].push_back(pshots[pick].pop_front());
            if (pshots[pick].size() == 0) pshots.delete(pick);
          end
        end
        fork
          begin
            drain_inputs();
          end
          begin
            repeat (200) begin
              @(negedge clk);
              for (int b = 0; b < NUM_BANKS; b++) bq_ready[b] = ($urandom_range(0, 3) != 0);
              for (int p = 0; p < NP; p++) begin
                if (port_down[p]) port_down[p] = ($urandom_range(0, 7) != 0);
                else port_down[p] = ($urandom_range(0, 600) == 0);
                link_err[p]       = ($urandom_range(0, 200) == 0);
                link_err_pixel[p] = PIXEL_W'(p * PPP + $urandom_range(0, PPP + 2));
              end
            end
            port_down = '0;
            link_err  = '0;
          end
        join
        bq_ready = '1;
        drain_outputs();
        if (overlap && batch == 0) begin
          foreach (held[k]) do_retire(held[k], $urandom_range(0, 5) != 0);
          held.delete();
        end
        if (overlap && batch == 5 && pass < 5) held = tags;
        else for (int k = 0; k < 3; k++) do_retire(tags[k], $urandom_range(0, 5) != 0);
      end
      half = ~half;
    end
    $display("random: %0d delivered, %0d pixel-shots refused, %0d orphans", n_delivered,
             n_rejected, m_orphans);
    if (n_rejected == 0 || m_orphans == 0) begin
      $error("random traffic did not reach the threshold or make orphans");
      errors++;
    end
  endtask

  // Time correction forwards an event looked up in the last two live cycles
  // of its tag, and it reaches the router in the retire cycle or the cycle
  // after. Both belong to the live pixel-shot, also in a filtered row, and an
  // event in the second cycle after the retire is an orphan.
  function automatic cevent_t edge_event(int pixel, int tag, bit first, int ctime);
    cevent_t e;
    e       = make_event(pixel, tag, first, shot_table[tag].ctx.half, shot_table[tag].ctx.parity);
    e.ctime = CTIME_W'(ctime);
    return e;
  endfunction

  task automatic test_retire_edge();
    int at;
    int dec_at;
    set_threshold(0, 63);
    set_threshold(1, 63);
    row_cfg[1].coinc_en     = 1'b1;
    row_cfg[1].coinc_min    = 2'd1;
    row_cfg[1].coinc_window = COINC_WINDOW_W'(8);
    row_cfg[1].coarse_bins  = COARSE_BINS_W'(128);
    row_cfg[1].coarse_width = 2'd0;
    do_pass_start(1'b0);
    pass_start_parity(1'b1, 1'b1);

    // unfiltered, pixel 5 already open, pixel 21 opened by its first event
    fire(0, 1'b0, 1'b0);
    send(0, 5, 0, 1'b1);
    drain_outputs();
    @(negedge clk);
    at         = cycle;
    plan_ev[0] = edge_event(5, 0, 1'b0, 200);
    plan_at[0] = at + 1;
    plan_ev[1] = edge_event(21, 0, 1'b1, 201);
    plan_at[1] = at + 2;
    plan_ev[2] = edge_event(37, 0, 1'b1, 202);
    plan_at[2] = at + 3;
    retire_pulse(0, 1'b1);
    idle(VIEW_DELAY + 2);
    drain_outputs();
    expect_eq("unfiltered orphans", m_orphans, 1);
    expect_eq("pixel 5 events out", popped_pix[5], 2);
    expect_eq("pixel 21 events out", popped_pix[21], 1);
    expect_eq("pixel 37 events out", popped_pix[37], 0);
    expect_eq("pixel 5 discards", discards[0][5], 0);
    expect_eq("pixel 21 discards", discards[0][21], 0);
    expect_eq("pixel 37 discards", discards[0][37], 0);

    // filtered, partners across the port boundary in the retire cycle and the
    // cycle after, and an event with no partner that becomes a reject
    fire(1, 1'b1, 1'b1);
    @(negedge clk);
    at         = cycle;
    plan_ev[0] = edge_event(15, 1, 1'b1, 100);
    plan_at[0] = at + 1;
    plan_ev[1] = edge_event(16, 1, 1'b1, 104);
    plan_at[1] = at + 2;
    plan_ev[3] = edge_event(50, 1, 1'b1, 300);
    plan_at[3] = at + 2;
    plan_ev[2] = edge_event(40, 1, 1'b1, 102);
    plan_at[2] = at + 3;
    retire_pulse(1, 1'b1);
    dec_at = -1;
    repeat (20) begin
      if (reject_dec[1] != '0 && dec_at < 0) dec_at = cycle;
      @(negedge clk);
    end
    expect_eq("reject decrement, cycles after the retire pulse", dec_at - (at + 1), 9);
    idle(VIEW_DELAY + 20);
    drain_outputs();
    idle(8);
    expect_eq("orphans", m_orphans, 2);
    expect_eq("pixel 15 events out", popped_pix[15], 1);
    expect_eq("pixel 16 events out", popped_pix[16], 1);
    expect_eq("pixel 40 events out", popped_pix[40], 0);
    expect_eq("pixel 50 events out", popped_pix[50], 0);
    expect_eq("pixel 15 rejects", reject[1][15], 0);
    expect_eq("pixel 16 rejects", reject[1][16], 0);
    expect_eq("pixel 50 rejects", reject[1][50], 1);
    expect_eq("reject statistic", stat_rejects, 1);
    for (int pix = 0; pix < NPIX; pix++) begin
      expect_eq($sformatf("half 1 discards pixel %0d", pix), discards[1][pix], 0);
    end

    // the model has no filter, so the reject leaves its expected queue here
    if (reject[1][50] == 1 && expq[3][50%NUM_BANKS].size() == 1) begin
      void'(expq[3][50%NUM_BANKS].pop_back());
      delivered[50%NUM_BANKS]--;
      port_in[3]--;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("test=%s", test_name));
    rst_n             = 1'b0;
    row_cfg           = '0;
    stats_clear       = 1'b0;
    shot_table        = '0;
    acc_ctx           = '0;
    port_down         = '0;
    link_err          = '0;
    link_err_pixel    = '0;
    retire            = 1'b0;
    retire_tag        = '0;
    retire_valid_shot = 1'b0;
    retire_ctx        = '0;
    pass_start        = 1'b0;
    pass_start_info   = '0;
    bq_ready          = '1;
    for (int p = 0; p < NP; p++) begin
      prev_kind[p]    = K_NONE;
      last_sent[p]    = 0;
      port_gap[p]     = 2;
      m_overruns[p]   = 0;
      m_down_shots[p] = 0;
      port_in[p]      = 0;
      port_out[p]     = 0;
      movr_seen[p]    = '{default: 1'b0};
      for (int t = 0; t < NUM_TAGS; t++) begin
        mdown_seen[p][t] = 1'b0;
        for (int l = 0; l < PPP; l++) mstate[p][l][t] = S_IDLE;
      end
    end
    for (int p = 0; p < NP; p++) plan_at[p] = -1;
    repeat (VIEW_DELAY) begin
      view_t blank;
      blank.shots  = '0;
      blank.retire = 1'b0;
      blank.tag    = '0;
      blank.valid  = 1'b0;
      blank.half   = 1'b0;
      view_hist.push_back(blank);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      delivered[b] = 0;
      popped[b]    = 0;
      max_level[b] = 0;
    end
    for (int pix = 0; pix < NPIX; pix++) popped_pix[pix] = 0;
    for (int h = 0; h < 2; h++) begin
      for (int pix = 0; pix < NPIX; pix++) begin
        mdisc[h][pix] = 0;
        movr[h][pix]  = 1'b0;
        mlink[h][pix] = 1'b0;
      end
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    idle(3);

    case (test_name)
      "threshold":   test_threshold();
      "orphan":      test_orphan();
      "port_down":   test_port_down();
      "once":        test_once();
      "burst":       test_burst();
      "overrun":     test_overrun();
      "two_pass":    test_two_pass();
      "retire_edge": test_retire_edge();
      "random":      test_random(1'b0);
      "random_il": begin
        live_rule = 1'b1;
        test_random(1'b1);
      end
      "interleave": begin
        live_rule = 1'b1;
        test_interleave();
      end
      default:       $fatal(1, "no test selected, +test=NAME expected");
    endcase

    drain_outputs();
    idle(6);

    // closing checks
    for (int p = 0; p < NP; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (expq[p][b].size() != 0) begin
          $error("port %0d bank %0d: %0d admitted events never left", p, b, expq[p][b].size());
          errors++;
        end
      end
      expect_eq($sformatf("overruns port %0d", p), cnt_overrun[p], m_overruns[p]);
      expect_eq($sformatf("down shots port %0d", p), cnt_down_shots[p], m_down_shots[p]);
    end
    for (int h = 0; h < 2; h++) begin
      for (int pix = 0; pix < NPIX; pix++) begin
        if (pix_overrun[h][pix] != movr[h][pix]) begin
          $error("overrun[%0d][%0d] = %0b, model %0b", h, pix, pix_overrun[h][pix], movr[h][pix]);
          errors++;
        end
      end
    end
    expect_eq("orphan statistic", stat_orphans, m_orphans);
    expect_eq("discard statistic", stat_discards, m_discards);
    expect_eq("error events", seen_err, m_err);

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
