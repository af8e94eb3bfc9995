// =============================================================================
// mlh_router_fv.sv : router delivery and pixel-shot checker
// =============================================================================

module mlh_router_fv
  import mlh_pkg::*;
#(
    parameter  int NUM_PIXELS      = 16,
    parameter  int NUM_PORTS       = 2,
    parameter  int PORT_FIFO_DEPTH = 2,
    parameter  int QUEUE_DEPTH     = 4,
    parameter  int USED_BANKS      = 2,
    parameter  int CNT_W           = 6,
    parameter  int SHOT_TAGS       = 2,
    parameter  int LINE_DEPTH      = 2,
    localparam int CAPACITY        = NUM_PORTS * PORT_FIFO_DEPTH + USED_BANKS * QUEUE_DEPTH,
    localparam int QUIET           = CAPACITY + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // queue thresholds and coarse range of both row parities
    input logic [1:0][              5:0] i_threshold,
    input logic [1:0][COARSE_BINS_W-1:0] i_coarse_bins,
    input logic [1:0][              1:0] i_coarse_width,

    // shots, fired and retired by tag
    input logic             i_fire,
    input logic [TAG_W-1:0] i_fire_tag,
    input logic             i_fire_half,
    input logic             i_retire,
    input logic [TAG_W-1:0] i_retire_tag,
    input logic             i_retire_valid_shot,
    input logic             i_pass_start,
    input logic             i_pass_half,

    // events, with time and time-over-threshold filled in here
    input logic      [NUM_PORTS-1:0]              i_valid,
    input logic      [NUM_PORTS-1:0][PIXEL_W-1:0] i_pixel,
    input logic      [NUM_PORTS-1:0][  TAG_W-1:0] i_tag,
    input logic      [NUM_PORTS-1:0]              i_first,
    input pass_ctx_t [NUM_PORTS-1:0]              i_ctx,
    input logic      [NUM_PORTS-1:0]              i_port_down,

    // bank queue sinks
    input logic [NUM_BANKS-1:0] i_bq_ready,

    // watched event and tracked pixel-shot choices
    input logic                         i_watch,
    input logic [$clog2(NUM_PORTS)-1:0] i_watch_port,
    input logic                         i_track,
    input logic [          PIXEL_W-1:0] i_track_pixel,

    // completed checks, for the testbench
    output logic [15:0] o_watched,
    output logic [15:0] o_tracked,
    output logic [15:0] o_tracked_whole,
    output logic [15:0] o_drains
);

  localparam int PIX_PER_PORT = NUM_PIXELS / NUM_PORTS;
  localparam int LOCAL_W = $clog2(PIX_PER_PORT);
  localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int PIXEL_IDX_W = $clog2(NUM_PIXELS);
  localparam int QUIET_W = 8;
  localparam int FIFO_LEVEL_W = $clog2(PORT_FIFO_DEPTH + 1);
  localparam int INNER_DEPTH = PORT_FIFO_DEPTH;
  localparam int INNER_PTR_W = (INNER_DEPTH > 1) ? $clog2(INNER_DEPTH) : 1;
  localparam int INNER_LEVEL_W = $clog2(INNER_DEPTH + 1);
  localparam int QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int OCC_W = 8;

  // time-over-threshold marks: tracked pixel-shot, watched event, and events
  // of the watched event's port presented after it
  localparam int MARK_TRACKED = 0;
  localparam int MARK_WATCHED = 1;
  localparam int MARK_LATER = 2;

  // The router takes the shot table and the retire this many cycles late, at
  // the arrival of the events looked up with them.
  localparam int VIEW_DELAY = 2;

  // ===========================================================================
  // Shot table
  // ===========================================================================
  logic        [NUM_TAGS-1:0] live_r;
  logic        [NUM_TAGS-1:0] half_r;
  logic        [NUM_TAGS-1:0] usable;
  shot_entry_t [NUM_TAGS-1:0] shot_table;
  pass_ctx_t                  retire_ctx;
  pass_info_t                 pass_start_info;
  row_cfg_t    [         1:0] row_cfg;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      half_r <= '0;
    end else begin
      if (i_retire) begin
        live_r[i_retire_tag] <= 1'b0;
      end
      if (i_fire) begin
        live_r[i_fire_tag] <= 1'b1;
        half_r[i_fire_tag] <= i_fire_half;
      end
    end
  end

  // ===========================================================================
  // Shot table as the router sees it
  // ===========================================================================
  // Entry s holds the table and the shot events of s + 1 cycles ago, so the
  // last entry is the view of the router.
  logic [VIEW_DELAY-1:0][NUM_TAGS-1:0] live_lag_r;
  logic [VIEW_DELAY-1:0][NUM_TAGS-1:0] half_lag_r;
  logic [VIEW_DELAY-1:0]               fire_lag_r;
  logic [VIEW_DELAY-1:0][   TAG_W-1:0] fire_tag_lag_r;
  logic [VIEW_DELAY-1:0]               fire_half_lag_r;
  logic [VIEW_DELAY-1:0]               retire_lag_r;
  logic [VIEW_DELAY-1:0][   TAG_W-1:0] retire_tag_lag_r;
  logic [VIEW_DELAY-1:0]               retire_valid_lag_r;
  logic [  NUM_TAGS-1:0]               view_live;
  logic [  NUM_TAGS-1:0]               view_half;
  logic                                view_fire;
  logic [     TAG_W-1:0]               view_fire_tag;
  logic                                view_retire;
  logic [     TAG_W-1:0]               view_retire_tag;
  logic                                view_retire_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_lag_r         <= '0;
      half_lag_r         <= '0;
      fire_lag_r         <= '0;
      fire_tag_lag_r     <= '0;
      fire_half_lag_r    <= '0;
      retire_lag_r       <= '0;
      retire_tag_lag_r   <= '0;
      retire_valid_lag_r <= '0;
    end else begin
      live_lag_r         <= {live_lag_r[VIEW_DELAY-2:0], live_r};
      half_lag_r         <= {half_lag_r[VIEW_DELAY-2:0], half_r};
      fire_lag_r         <= {fire_lag_r[VIEW_DELAY-2:0], i_fire};
      fire_tag_lag_r     <= {fire_tag_lag_r[VIEW_DELAY-2:0], i_fire_tag};
      fire_half_lag_r    <= {fire_half_lag_r[VIEW_DELAY-2:0], i_fire_half};
      retire_lag_r       <= {retire_lag_r[VIEW_DELAY-2:0], i_retire};
      retire_tag_lag_r   <= {retire_tag_lag_r[VIEW_DELAY-2:0], i_retire_tag};
      retire_valid_lag_r <= {retire_valid_lag_r[VIEW_DELAY-2:0], i_retire_valid_shot};
    end
  end

  assign view_live         = live_lag_r[VIEW_DELAY-1];
  assign view_half         = half_lag_r[VIEW_DELAY-1];
  assign view_fire         = fire_lag_r[VIEW_DELAY-1];
  assign view_fire_tag     = fire_tag_lag_r[VIEW_DELAY-1];
  assign view_retire       = retire_lag_r[VIEW_DELAY-1];
  assign view_retire_tag   = retire_tag_lag_r[VIEW_DELAY-1];
  assign view_retire_valid = retire_valid_lag_r[VIEW_DELAY-1];

  always_comb begin
    shot_table = '0;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      shot_table[tag].live = live_r[tag];
      shot_table[tag].ctx.half = half_r[tag];
      usable[tag] = view_live[tag] && !(view_retire && (view_retire_tag == TAG_W'(tag)));
    end
    retire_ctx               = '0;
    retire_ctx.half          = half_r[i_retire_tag];
    pass_start_info          = '0;
    pass_start_info.ctx.half = i_pass_half;
    row_cfg                  = '0;
    for (int parity = 0; parity < 2; parity++) begin
      row_cfg[parity].queue_threshold = i_threshold[parity];
      row_cfg[parity].coarse_bins     = i_coarse_bins[parity];
      row_cfg[parity].coarse_width    = i_coarse_width[parity];
    end
  end

  // ===========================================================================
  // Events, with the port's sequence number as corrected time
  // ===========================================================================
  typedef enum logic [2:0] {
    W_NONE,
    W_SENT,
    W_INSIDE,
    W_LEFT,
    W_DROPPED
  } watch_e;

  watch_e                             watch_r;
  logic    [   PORT_W-1:0]            watch_port_r;
  logic    [NUM_PORTS-1:0][CNT_W-1:0] seq_r;
  logic    [NUM_PORTS-1:0]            tracked_event;
  logic    [NUM_PORTS-1:0]            watched_event;
  logic    [NUM_PORTS-1:0]            later_event;
  logic                               watch_arm;
  logic    [  QUIET_W-1:0]            quiet_r;
  cevent_t [NUM_PORTS-1:0]            events;

  assign watch_arm = i_watch && (32'(i_watch_port) < NUM_PORTS) && i_valid[i_watch_port]
                     && ((watch_r == W_NONE) || (((watch_r == W_LEFT) || (watch_r == W_DROPPED))
                                                 && (int'(quiet_r) >= QUIET)));

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      watched_event[port] = watch_arm && (32'(i_watch_port) == port);
      later_event[port] = ((watch_r == W_SENT) || (watch_r == W_INSIDE))
                          && (watch_port_r == PORT_W'(port)) && i_valid[port];
      events[port] = '0;
      events[port].pixel = i_pixel[port];
      events[port].ctime = CTIME_W'(seq_r[port]);
      events[port].tot[MARK_TRACKED] = tracked_event[port];
      events[port].tot[MARK_WATCHED] = watched_event[port];
      events[port].tot[MARK_LATER] = later_event[port];
      events[port].tag = i_tag[port];
      events[port].first = i_first[port];
      events[port].ctx = i_ctx[port];
    end
  end

  // ===========================================================================
  // Router
  // ===========================================================================
  logic       [  NUM_BANKS-1:0]                                  bq_valid;
  bevent_t    [  NUM_BANKS-1:0]                                  bq;
  logic       [            1:0][NUM_PIXELS-1:0][  DISCARD_W-1:0] discards;
  logic       [            1:0][NUM_PIXELS-1:0]                  pix_overrun_unused;
  logic       [            1:0][NUM_PIXELS-1:0]                  pix_link_unused;
  logic       [2*NUM_PORTS-1:0]                                  dec;
  logic       [2*NUM_PORTS-1:0]                                  dec_half_unused;
  logic       [  NUM_PORTS-1:0][          31:0]                  cnt_overrun_unused;
  logic       [  NUM_PORTS-1:0][          31:0]                  cnt_down_unused;
  logic       [           31:0]                                  stat_orphans_unused;
  logic       [           31:0]                                  stat_discards_unused;
  logic                                                          irq_overrun_unused;
  logic                                                          err_valid_unused;
  err_event_t                                                    err_unused;
  logic       [            1:0][NUM_PIXELS-1:0][PIX_TOTAL_W-1:0] reject_unused;
  logic       [            1:0][          11:0]                  reject_dec_unused;
  logic       [           31:0]                                  stat_rejects_unused;

  mlh_router #(
      .NUM_PIXELS     (NUM_PIXELS),
      .NUM_PORTS      (NUM_PORTS),
      .PORT_FIFO_DEPTH(PORT_FIFO_DEPTH),
      .QUEUE_DEPTH    (QUEUE_DEPTH),
      .LINE_DEPTH     (LINE_DEPTH)
  ) u_router (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_row_cfg           (row_cfg),
      .i_stats_clear       (1'b0),
      .i_shot_table        (shot_table),
      .i_link_halves       (2'b01),
      .i_cal               ('0),
      .i_coinc_hold        (COINC_HOLD_W'(2)),
      .i_valid             (i_valid),
      .i_event             (events),
      .i_port_down         (i_port_down),
      .i_link_err          ('0),
      .i_link_err_pixel    ('0),
      .i_retire            (i_retire),
      .i_retire_tag        (i_retire_tag),
      .i_retire_valid_shot (i_retire_valid_shot),
      .i_retire_ctx        (retire_ctx),
      .i_pass_start        (i_pass_start),
      .i_pass_start_info   (pass_start_info),
      .o_bq_valid          (bq_valid),
      .o_bq                (bq),
      .i_bq_ready          (i_bq_ready),
      .o_discards          (discards),
      .o_pix_overrun       (pix_overrun_unused),
      .o_pix_link          (pix_link_unused),
      .o_reject            (reject_unused),
      .o_reject_dec        (reject_dec_unused),
      .o_inflight_dec      (dec),
      .o_inflight_dec_half (dec_half_unused),
      .o_cnt_overrun       (cnt_overrun_unused),
      .o_cnt_down_shots    (cnt_down_unused),
      .o_stat_orphans      (stat_orphans_unused),
      .o_stat_discards     (stat_discards_unused),
      .o_stat_coinc_rejects(stat_rejects_unused),
      .o_irq_overrun       (irq_overrun_unused),
      .o_err_valid         (err_valid_unused),
      .o_err               (err_unused)
  );

  // ===========================================================================
  // Event accounting per port
  // ===========================================================================
  // Every presented event either leaves a bank queue or raises one in-flight
  // decrement (discard, orphan or overrun) in the cycle after it was presented.
  logic [NUM_BANKS-1:0]             out_fire;
  logic [NUM_BANKS-1:0][PORT_W-1:0] out_port;
  logic [NUM_PORTS-1:0][ CNT_W-1:0] out_add;
  logic [NUM_PORTS-1:0][ CNT_W-1:0] out_total_r;
  logic [NUM_PORTS-1:0][ CNT_W-1:0] dec_total_r;
  logic [NUM_PORTS-1:0]             dropped;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      out_fire[bank] = bq_valid[bank] && i_bq_ready[bank];
      out_port[bank] = PORT_W'(bq[bank].pixel >> LOCAL_W);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      dropped[port] = dec[port] || dec[NUM_PORTS+port];
      out_add[port] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (out_fire[bank] && (out_port[bank] == PORT_W'(port))) begin
          out_add[port] = out_add[port] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r       <= '0;
      out_total_r <= '0;
      dec_total_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        seq_r[port]       <= seq_r[port] + CNT_W'(i_valid[port]);
        out_total_r[port] <= out_total_r[port] + out_add[port];
        dec_total_r[port] <= dec_total_r[port] + CNT_W'(dropped[port]);
      end
    end
  end

  // ===========================================================================
  // Watched event, any presented event chosen by i_watch
  // ===========================================================================
  bevent_t                 watch_event_r;
  logic    [         15:0] watched_r;
  logic    [   BANK_W-1:0] watch_bank;
  logic    [NUM_BANKS-1:0] watch_out;
  logic    [NUM_BANKS-1:0] later_out;
  logic                    watch_ok;
  logic                    overtake_ok;

  assign watch_bank = watch_event_r.pixel[BANK_W-1:0];

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      watch_out[bank] = out_fire[bank] && bq[bank].tot[MARK_WATCHED];
      later_out[bank] = out_fire[bank] && bq[bank].tot[MARK_LATER];
    end
  end

  // it leaves once, unchanged, from its own bank and only if delivered, and
  // no later event of its port leaves that bank before it
  assign watch_ok = (watch_out == '0)
                    || ((watch_r == W_INSIDE) && (watch_out == (NUM_BANKS'(1) << watch_bank))
                        && (bq[watch_bank] == watch_event_r));
  assign overtake_ok = !((watch_r == W_INSIDE) && later_out[watch_bank]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r       <= W_NONE;
      watch_port_r  <= '0;
      watch_event_r <= '0;
      watched_r     <= '0;
    end else begin
      if (watch_r == W_SENT) begin
        watch_r <= dropped[watch_port_r] ? W_DROPPED : W_INSIDE;
      end
      if ((watch_r == W_INSIDE) && watch_out[watch_bank]) begin
        watch_r   <= W_LEFT;
        watched_r <= watched_r + 1'b1;
      end
      if (watch_arm) begin
        watch_r             <= W_SENT;
        watch_port_r        <= PORT_W'(i_watch_port);
        watch_event_r       <= '0;
        watch_event_r.pixel <= events[i_watch_port].pixel;
        watch_event_r.ctime <= events[i_watch_port].ctime;
        watch_event_r.tot   <= events[i_watch_port].tot;
        watch_event_r.ctx   <= events[i_watch_port].ctx;
      end
    end
  end

  // ===========================================================================
  // Tracked pixel-shot, from the fire of its tag to the retire
  // ===========================================================================
  logic                 track_r;
  logic [  PIXEL_W-1:0] track_pixel_r;
  logic [    TAG_W-1:0] track_tag_r;
  logic [   PORT_W-1:0] track_port;
  logic [  LOCAL_W-1:0] track_local;
  logic                 track_usable;
  logic                 track_retire;
  logic [    CNT_W-1:0] ts_presented_r;
  logic [    CNT_W-1:0] ts_dropped_r;
  logic [    CNT_W-1:0] ts_overrun_r;
  logic [    CNT_W-1:0] ts_out_r;
  logic                 ts_down_r;
  logic                 ts_any_pushed_r;
  logic                 ts_any_dropped_r;
  logic [NUM_PORTS-1:0] ts_sent_r;
  logic [    CNT_W-1:0] ts_out_add;
  logic [    CNT_W-1:0] ts_pushed;
  logic                 ts_pending_push;
  logic                 ts_pending_drop;
  logic                 ts_pending_overrun;

  assign track_port = PORT_W'(track_pixel_r >> LOCAL_W);
  assign track_local = track_pixel_r[LOCAL_W-1:0];
  assign track_usable = track_r && usable[track_tag_r];
  assign track_retire = track_r && view_retire && (view_retire_tag == track_tag_r);
  assign ts_pushed = ts_presented_r - ts_dropped_r - ts_overrun_r;
  assign ts_pending_drop = ts_sent_r[track_port] && dec[track_port];
  assign ts_pending_overrun = ts_sent_r[track_port] && dec[NUM_PORTS+track_port];
  assign ts_pending_push = ts_sent_r[track_port] && !dropped[track_port];

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      tracked_event[port] = track_usable && (PORT_W'(port) == track_port) && i_valid[port]
                            && (i_pixel[port] == track_pixel_r) && (i_tag[port] == track_tag_r);
    end
    ts_out_add = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (out_fire[bank] && bq[bank].tot[MARK_TRACKED]) begin
        ts_out_add = ts_out_add + 1'b1;
      end
    end
  end

  // result of the retire, checked against the discard count one cycle later
  logic                 check_r;
  logic                 check_valid_r;
  logic                 check_half_r;
  logic [DISCARD_W-1:0] check_base_r;
  logic [DISCARD_W-1:0] check_count;
  logic                 whole_ok;
  logic                 expect_inc;
  logic [DISCARD_W-1:0] expect_count;
  logic [         15:0] tracked_r;
  logic [         15:0] tracked_whole_r;

  assign check_count = discards[check_half_r][track_pixel_r[PIXEL_IDX_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r          <= 1'b0;
      track_pixel_r    <= '0;
      track_tag_r      <= '0;
      ts_presented_r   <= '0;
      ts_dropped_r     <= '0;
      ts_overrun_r     <= '0;
      ts_out_r         <= '0;
      ts_down_r        <= 1'b0;
      ts_any_pushed_r  <= 1'b0;
      ts_any_dropped_r <= 1'b0;
      ts_sent_r        <= '0;
      check_r          <= 1'b0;
      check_valid_r    <= 1'b0;
      check_half_r     <= 1'b0;
      check_base_r     <= '0;
      tracked_r        <= '0;
      tracked_whole_r  <= '0;
    end else begin
      ts_sent_r <= tracked_event;
      ts_out_r  <= ts_out_r + ts_out_add;
      check_r   <= 1'b0;
      if (check_r) begin
        tracked_r <= tracked_r + 1'b1;
        if (expect_inc && !ts_down_r) begin
          tracked_whole_r <= tracked_whole_r + 1'b1;
        end
      end
      if (ts_pending_drop) begin
        ts_dropped_r     <= ts_dropped_r + 1'b1;
        ts_any_dropped_r <= 1'b1;
      end
      if (ts_pending_overrun) begin
        ts_overrun_r <= ts_overrun_r + 1'b1;
      end
      if (ts_pending_push) begin
        ts_any_pushed_r <= 1'b1;
      end
      if (tracked_event[track_port]) begin
        ts_presented_r <= ts_presented_r + 1'b1;
      end
      if (track_usable && i_port_down[track_port]) begin
        ts_down_r <= 1'b1;
      end
      if (track_retire) begin
        track_r <= 1'b0;
        check_r <= 1'b1;
        check_valid_r <= view_retire_valid;
        check_half_r <= view_half[track_tag_r];
        check_base_r  <= (i_pass_start && (i_pass_half == view_half[track_tag_r])) ? '0
                         : discards[view_half[track_tag_r]][track_pixel_r[PIXEL_IDX_W-1:0]];
      end

      // a new pixel-shot starts at the fire of its tag in the router's view,
      // once every earlier tracked event has left
      if (!track_r && !check_r && i_track && view_fire && (ts_out_r == ts_pushed)
          && (ts_sent_r == '0) && (32'(i_track_pixel) < NUM_PIXELS)) begin
        track_r          <= 1'b1;
        track_pixel_r    <= i_track_pixel;
        track_tag_r      <= view_fire_tag;
        ts_presented_r   <= '0;
        ts_dropped_r     <= '0;
        ts_overrun_r     <= '0;
        ts_out_r         <= '0;
        ts_down_r        <= 1'b0;
        ts_any_pushed_r  <= 1'b0;
        ts_any_dropped_r <= 1'b0;
      end
    end
  end

  // The count rises exactly when an event was dropped or the port went down,
  // and a pixel-shot counted as discarded delivered nothing unless its port
  // went down.

  assign expect_inc = check_valid_r && (ts_any_dropped_r || ts_down_r);
  assign expect_count = (expect_inc && (check_base_r != '1)) ? check_base_r + 1'b1 : check_base_r;
  assign whole_ok = !check_r || ((check_count == expect_count)
                                 && (!expect_inc || !ts_any_pushed_r || ts_down_r));

  // ===========================================================================
  // Discard counts, at most one a pixel for each valid retire
  // ===========================================================================
  logic [1:0][NUM_PIXELS-1:0][DISCARD_W-1:0] discards_q;
  logic [1:0]                                clear_q;
  logic [1:0]                                retire_q;
  logic                                      once_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discards_q <= '0;
      clear_q    <= '0;
      retire_q   <= '0;
    end else begin
      discards_q <= discards;
      for (int half = 0; half < 2; half++) begin
        clear_q[half] <= i_pass_start && (i_pass_half == half[0]);
        retire_q[half] <= view_retire && view_retire_valid && (view_half[view_retire_tag] == half[0]);
      end
    end
  end

  always_comb begin
    once_ok = 1'b1;
    for (int half = 0; half < 2; half++) begin
      for (int pixel = 0; pixel < NUM_PIXELS; pixel++) begin
        logic [DISCARD_W-1:0] base;
        base = clear_q[half] ? '0 : discards_q[half][pixel];
        if (!((discards[half][pixel] == base)
              || (retire_q[half] && (base != '1) && (discards[half][pixel] == base + 1'b1)))) begin
          once_ok = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Drain bound
  // ===========================================================================
  logic        balanced;
  logic [15:0] drains_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_valid != '0) || (i_bq_ready != '1)) begin
      quiet_r <= '0;
    end else if (quiet_r != '1) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  always_comb begin
    balanced = (ts_out_r == ts_pushed);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (CNT_W'(out_total_r[port] + dec_total_r[port]) != seq_r[port]) begin
        balanced = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drains_r <= '0;
    end else if ((int'(quiet_r) == QUIET) && balanced) begin
      drains_r <= drains_r + 1'b1;
    end
  end

  assign o_watched       = watched_r;
  assign o_tracked       = tracked_r;
  assign o_tracked_whole = tracked_whole_r;
  assign o_drains        = drains_r;

  // ===========================================================================
  // Router state, for the invariants
  // ===========================================================================
  typedef logic [PIX_PER_PORT-1:0][NUM_TAGS-1:0][1:0] port_states_t;

  port_states_t [ NUM_PORTS-1:0]                    ps_state;
  bevent_t      [ NUM_PORTS-1:0][  INNER_DEPTH-1:0] fifo_mem;
  logic         [ NUM_PORTS-1:0][  INNER_PTR_W-1:0] fifo_rd;
  logic         [ NUM_PORTS-1:0][  INNER_PTR_W-1:0] fifo_wr;
  logic         [ NUM_PORTS-1:0][INNER_LEVEL_W-1:0] fifo_inner;
  logic         [ NUM_PORTS-1:0][ FIFO_LEVEL_W-1:0] fifo_level;
  logic         [ NUM_PORTS-1:0]                    head_valid;
  bevent_t      [ NUM_PORTS-1:0]                    head_event;
  logic         [ NUM_PORTS-1:0][    NUM_BANKS-1:0] head_bank;
  bevent_t      [ NUM_BANKS-1:0][  QUEUE_DEPTH-1:0] queue_mem;
  logic         [ NUM_BANKS-1:0][  QUEUE_PTR_W-1:0] queue_rd;
  logic         [ NUM_BANKS-1:0][  QUEUE_PTR_W-1:0] queue_wr;
  logic         [ NUM_BANKS-1:0][QUEUE_LEVEL_W-1:0] queue_level;
  logic         [ NUM_BANKS-1:0]                    queue_room;

  logic         [VIEW_DELAY-1:0][     NUM_TAGS-1:0] router_live;
  logic         [VIEW_DELAY-1:0][     NUM_TAGS-1:0] router_half;
  logic         [VIEW_DELAY-1:0][     NUM_TAGS-1:0] router_parity;
  logic         [VIEW_DELAY-1:0]                    router_retire;
  logic         [VIEW_DELAY-1:0][        TAG_W-1:0] router_retire_tag;
  logic         [VIEW_DELAY-1:0]                    router_retire_valid;
  logic         [VIEW_DELAY-1:0]                    router_retire_half;

  assign router_live         = u_router.view_live_r;
  assign router_half         = u_router.view_half_r;
  assign router_parity       = u_router.view_parity_r;
  assign router_retire       = u_router.view_retire_r;
  assign router_retire_tag   = u_router.view_retire_tag_r;
  assign router_retire_valid = u_router.view_retire_valid_r;
  assign router_retire_half  = u_router.view_retire_half_r;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_view
    assign ps_state[port]   = u_router.g_admit[port].u_admit.state_r;
    assign fifo_mem[port]   = u_router.u_crossbar.g_port[port].u_port_fifo.mem_r;
    assign fifo_rd[port]    = u_router.u_crossbar.g_port[port].u_port_fifo.rd_ptr_r;
    assign fifo_wr[port]    = u_router.u_crossbar.g_port[port].u_port_fifo.wr_ptr_r;
    assign fifo_inner[port] = u_router.u_crossbar.g_port[port].u_port_fifo.level_r;
    assign head_valid[port] = u_router.u_crossbar.head_valid_r[port];
    assign head_event[port] = u_router.u_crossbar.head_r[port];
    assign head_bank[port]  = u_router.u_crossbar.head_bank_r[port];
    // the head register and the FIFO behind it, as one queue
    assign fifo_level[port] = FIFO_LEVEL_W'(fifo_inner[port]) + FIFO_LEVEL_W'(head_valid[port]);
  end

  // the array as it stands once the write stage has been written
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_view
    always_comb begin
      queue_mem[bank] = u_router.u_crossbar.g_bank[bank].u_bank_queue.mem_r;
      for (int col = 0; col < NUM_PORTS; col++) begin
        if (u_router.u_crossbar.g_bank[bank].u_bank_queue.write_r[col]) begin
          queue_mem[bank][int'(u_router.u_crossbar.g_bank[bank].u_bank_queue.write_row_r[col])*NUM_PORTS+col] =
              u_router.u_crossbar.g_bank[bank].u_bank_queue.write_event_r[col];
        end
      end
    end
    assign queue_rd[bank]    = u_router.u_crossbar.g_bank[bank].u_bank_queue.rd_ptr_r;
    assign queue_wr[bank]    = u_router.u_crossbar.g_bank[bank].u_bank_queue.wr_ptr_r;
    assign queue_level[bank] = u_router.u_crossbar.g_bank[bank].u_bank_queue.level_r;
    assign queue_room[bank]  = u_router.u_crossbar.g_bank[bank].u_bank_queue.room_r;
  end

  // entries from the head, with their valid bits
  bevent_t [NUM_PORTS-1:0][PORT_FIFO_DEPTH-1:0] fifo_entry;
  logic    [NUM_PORTS-1:0][PORT_FIFO_DEPTH-1:0] fifo_used;
  bevent_t [NUM_BANKS-1:0][    QUEUE_DEPTH-1:0] queue_entry;
  logic    [NUM_BANKS-1:0][    QUEUE_DEPTH-1:0] queue_used;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      fifo_entry[port][0] = head_event[port];
      fifo_used[port][0]  = head_valid[port];
      for (int pos = 1; pos < PORT_FIFO_DEPTH; pos++) begin
        fifo_entry[port][pos] = fifo_mem[port][(int'(fifo_rd[port])+pos-1)%INNER_DEPTH];
        fifo_used[port][pos]  = (pos - 1 < int'(fifo_inner[port]));
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int pos = 0; pos < QUEUE_DEPTH; pos++) begin
        queue_entry[bank][pos] = queue_mem[bank][(int'(queue_rd[bank])+pos)%QUEUE_DEPTH];
        queue_used[bank][pos]  = (pos < int'(queue_level[bank]));
      end
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================
  // inv_queues   : pointers agree with levels, entries sit in their own port
  //                and bank, unused banks stay empty
  // inv_pulses   : one decrement an event, tracked events on their own port
  // inv_count    : presented = out + dropped + pending drop + held, per port
  // inv_watch    : marked entries agree with the watch state, the watched one
  //                is unchanged and no later entry of its port is ahead of it
  // inv_tracked  : tracked entries held equal delivered minus out
  // inv_states   : idle tags hold no state, the tracked pixel-shot's state
  //                agrees with what happened to its events
  // inv_quiet    : occupancy falls by one a quiet cycle
  // inv_view     : the router's shot view is the table of VIEW_DELAY cycles
  //                ago, and each delayed entry steps to the next by its events
  logic                            inv_queues;
  logic                            inv_pulses;
  logic                            inv_count;
  logic                            inv_watch;
  logic                            inv_tracked;
  logic                            inv_states;
  logic                            inv_quiet;
  logic [NUM_PORTS-1:0][OCC_W-1:0] held;
  logic [    OCC_W-1:0]            occupancy;
  logic [    OCC_W-1:0]            watched_inside;
  logic [    OCC_W-1:0]            tracked_inside;
  logic                            watch_in_fifo;
  logic                            banks_empty;
  logic                            fifos_empty;

  always_comb begin
    inv_queues     = 1'b1;
    inv_watch      = 1'b1;
    held           = '0;
    occupancy      = '0;
    watched_inside = '0;
    tracked_inside = '0;
    watch_in_fifo  = 1'b0;
    banks_empty    = 1'b1;
    fifos_empty    = 1'b1;

    // port FIFOs
    for (int port = 0; port < NUM_PORTS; port++) begin
      if ((int'(fifo_inner[port]) > INNER_DEPTH - 1)
          || (int'(fifo_rd[port]) >= INNER_DEPTH) || (int'(fifo_wr[port]) >= INNER_DEPTH)
          || (int'(fifo_wr[port]) != (int'(fifo_rd[port]) + int'(fifo_inner[port])) % INNER_DEPTH)
          || ((fifo_inner[port] != '0) && !head_valid[port])
          || (head_valid[port]
              && (head_bank[port] != (NUM_BANKS'(1) << head_event[port].pixel[BANK_W-1:0])))) begin
        inv_queues = 1'b0;
      end
      if (fifo_level[port] != '0) begin
        fifos_empty = 1'b0;
      end
      held[port] = OCC_W'(fifo_level[port]);
      occupancy  = occupancy + OCC_W'(fifo_level[port]);
      for (int pos = 0; pos < PORT_FIFO_DEPTH; pos++) begin
        if (fifo_used[port][pos]) begin
          if ((32'(fifo_entry[port][pos].pixel >> LOCAL_W) != port)
              || (32'(fifo_entry[port][pos].pixel[BANK_W-1:0]) >= USED_BANKS)) begin
            inv_queues = 1'b0;
          end
          if (fifo_entry[port][pos].tot[MARK_WATCHED]) begin
            watched_inside = watched_inside + 1'b1;
            watch_in_fifo  = 1'b1;
            if ((PORT_W'(port) != watch_port_r) || (fifo_entry[port][pos] != watch_event_r)) begin
              inv_watch = 1'b0;
            end
            for (int ahead = 0; ahead < pos; ahead++) begin
              if (fifo_entry[port][ahead].tot[MARK_LATER]) begin
                inv_watch = 1'b0;
              end
            end
          end
          if (fifo_entry[port][pos].tot[MARK_LATER]
              && ((PORT_W'(port) != watch_port_r) || (watch_r == W_NONE))) begin
            inv_watch = 1'b0;
          end
          if (fifo_entry[port][pos].tot[MARK_TRACKED]) begin
            tracked_inside = tracked_inside + 1'b1;
          end
        end
      end
    end

    // bank queues
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if ((int'(queue_level[bank]) > ((bank < USED_BANKS) ? QUEUE_DEPTH : 0))
          || (queue_room[bank] != (int'(queue_level[bank]) <= QUEUE_DEPTH - NUM_PORTS))
          || (int'(queue_wr[bank]) != (int'(queue_rd[bank]) + int'(queue_level[bank])) % QUEUE_DEPTH)) begin
        inv_queues = 1'b0;
      end
      if (queue_level[bank] != '0) begin
        banks_empty = 1'b0;
      end
      occupancy = occupancy + OCC_W'(queue_level[bank]);
      for (int pos = 0; pos < QUEUE_DEPTH; pos++) begin
        if (queue_used[bank][pos]) begin
          if ((32'(queue_entry[bank][pos].pixel[BANK_W-1:0]) != bank)
              || (32'(queue_entry[bank][pos].pixel >> LOCAL_W) >= NUM_PORTS)) begin
            inv_queues = 1'b0;
          end
          for (int port = 0; port < NUM_PORTS; port++) begin
            if (32'(queue_entry[bank][pos].pixel >> LOCAL_W) == port) begin
              held[port] = held[port] + 1'b1;
            end
          end
          if (queue_entry[bank][pos].tot[MARK_WATCHED]) begin
            watched_inside = watched_inside + 1'b1;
            if ((BANK_W'(bank) != watch_bank) || (queue_entry[bank][pos] != watch_event_r)) begin
              inv_watch = 1'b0;
            end
            for (int ahead = 0; ahead < pos; ahead++) begin
              if (queue_entry[bank][ahead].tot[MARK_LATER]
                  && (PORT_W'(queue_entry[bank][ahead].pixel >> LOCAL_W) == watch_port_r)) begin
                inv_watch = 1'b0;
              end
            end
          end
          if (queue_entry[bank][pos].tot[MARK_LATER]
              && (((PORT_W'(queue_entry[bank][pos].pixel >> LOCAL_W) != watch_port_r))
                  || (watch_r == W_NONE))) begin
            inv_watch = 1'b0;
          end
          if (queue_entry[bank][pos].tot[MARK_LATER] && watch_in_fifo
              && (BANK_W'(bank) == watch_bank)) begin
            inv_watch = 1'b0;
          end
          if (queue_entry[bank][pos].tot[MARK_TRACKED]) begin
            tracked_inside = tracked_inside + 1'b1;
          end
        end
      end
    end

    // watch state against the marked entries
    case (watch_r)
      W_NONE, W_LEFT, W_DROPPED: begin
        if (watched_inside != '0) inv_watch = 1'b0;
      end
      W_SENT: begin
        if (watched_inside != OCC_W'(!dropped[watch_port_r])) inv_watch = 1'b0;
      end
      default: begin
        if (watched_inside != OCC_W'(1)) inv_watch = 1'b0;
      end
    endcase
    if ((watch_r != W_NONE)
        && (watch_event_r.tot[MARK_LATER] || !watch_event_r.tot[MARK_WATCHED])) begin
      inv_watch = 1'b0;
    end
    if ((watch_r > W_DROPPED) || (32'(watch_port_r) >= NUM_PORTS)
        || (((watch_r == W_INSIDE) || ((watch_r == W_SENT) && !dropped[watch_port_r]))
            && (PORT_W'(watch_event_r.pixel >> LOCAL_W) != watch_port_r))
        || ((watch_r != W_NONE) && ((32'(watch_event_r.pixel) >= NUM_PIXELS)
                                    || (32'(watch_bank) >= USED_BANKS)))) begin
      inv_watch = 1'b0;
    end
  end

  // one decrement an event, tracked events on the tracked port only
  always_comb begin
    inv_pulses = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (dec[port] && dec[NUM_PORTS+port]) begin
        inv_pulses = 1'b0;
      end
      if ((PORT_W'(port) != track_port) && ts_sent_r[port]) begin
        inv_pulses = 1'b0;
      end
    end
  end

  // accounting, pending decrements and tracked entries
  always_comb begin
    inv_count = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (seq_r[port] != CNT_W'(out_total_r[port] + dec_total_r[port] + CNT_W'(dropped[port])
                                + CNT_W'(held[port]))) begin
        inv_count = 1'b0;
      end
    end
    inv_tracked = (CNT_W'(tracked_inside) == CNT_W'(ts_presented_r - ts_dropped_r - ts_overrun_r
                                                   - CNT_W'(ts_pending_drop)
                                                   - CNT_W'(ts_pending_overrun) - ts_out_r))
                  && (int'(tracked_inside) <= CAPACITY);
  end

  // admission state of idle tags and of the tracked pixel-shot
  logic [1:0] track_state;
  logic       any_pushed;
  logic       any_dropped;

  assign track_state = ps_state[track_port][track_local][track_tag_r];
  assign any_pushed  = ts_any_pushed_r || ts_pending_push;
  assign any_dropped = ts_any_dropped_r || ts_pending_drop;

  always_comb begin
    inv_states = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int pix = 0; pix < PIX_PER_PORT; pix++) begin
        for (int tag = 0; tag < NUM_TAGS; tag++) begin
          if (!view_live[tag] && (ps_state[port][pix][tag] != 2'b00)) begin
            inv_states = 1'b0;
          end
        end
      end
    end
    for (int tag = SHOT_TAGS; tag < NUM_TAGS; tag++) begin
      if (live_r[tag]) begin
        inv_states = 1'b0;
      end
    end
    if (track_r || check_r) begin
      if ((32'(track_pixel_r) >= NUM_PIXELS) || (32'(track_pixel_r[BANK_W-1:0]) >= USED_BANKS)) begin
        inv_states = 1'b0;
      end
    end
    if (track_r) begin
      if (!view_live[track_tag_r] || check_r) begin
        inv_states = 1'b0;
      end
      case (track_state)
        2'b00: begin
          if ((ts_presented_r != '0) || ts_down_r || any_pushed || any_dropped
              || (ts_sent_r != '0) || (ts_overrun_r != '0)) begin
            inv_states = 1'b0;
          end
        end
        2'b01: begin
          if (any_dropped || ts_down_r) inv_states = 1'b0;
        end
        2'b10: begin
          if (any_pushed || !any_dropped) inv_states = 1'b0;
        end
        default: begin
          if (!(any_dropped || ts_down_r) || (any_pushed && !ts_down_r)) inv_states = 1'b0;
        end
      endcase
    end
    if (check_r && ts_sent_r != '0) begin
      inv_states = 1'b0;
    end
  end

  // The entries of the view are the table of each earlier cycle, stepped by
  // the shot events of that cycle, and the router holds the same entries.
  logic inv_view;

  always_comb begin
    inv_view = 1'b1;
    for (int stage = 0; stage < VIEW_DELAY; stage++) begin
      logic [NUM_TAGS-1:0] newer_live;
      logic [NUM_TAGS-1:0] newer_half;
      logic [NUM_TAGS-1:0] step_live;
      logic [NUM_TAGS-1:0] step_half;
      newer_live = (stage == 0) ? live_r : live_lag_r[(stage+VIEW_DELAY-1)%VIEW_DELAY];
      newer_half = (stage == 0) ? half_r : half_lag_r[(stage+VIEW_DELAY-1)%VIEW_DELAY];
      step_live  = live_lag_r[stage];
      step_half  = half_lag_r[stage];
      if (retire_lag_r[stage]) begin
        step_live[retire_tag_lag_r[stage]] = 1'b0;
      end
      if (fire_lag_r[stage]) begin
        step_live[fire_tag_lag_r[stage]] = 1'b1;
        step_half[fire_tag_lag_r[stage]] = fire_half_lag_r[stage];
      end
      if ((newer_live != step_live) || (newer_half != step_half)) begin
        inv_view = 1'b0;
      end
      if ((retire_lag_r[stage] && !live_lag_r[stage][retire_tag_lag_r[stage]])
          || (fire_lag_r[stage] && ((32'(fire_tag_lag_r[stage]) >= SHOT_TAGS)
                                    || live_lag_r[stage][fire_tag_lag_r[stage]]))
          || (fire_lag_r[stage] && retire_lag_r[stage]
              && (fire_tag_lag_r[stage] == retire_tag_lag_r[stage]))) begin
        inv_view = 1'b0;
      end
      for (int tag = SHOT_TAGS; tag < NUM_TAGS; tag++) begin
        if (live_lag_r[stage][tag]) begin
          inv_view = 1'b0;
        end
      end
      if ((router_live[stage] != live_lag_r[stage]) || (router_half[stage] != half_lag_r[stage])
          || (router_parity[stage] != '0) || (router_retire[stage] != retire_lag_r[stage])
          || (router_retire_tag[stage] != retire_tag_lag_r[stage])
          || (router_retire_valid[stage] != retire_valid_lag_r[stage])
          || (router_retire_half[stage] != half_lag_r[stage][router_retire_tag[stage]])) begin
        inv_view = 1'b0;
      end
    end
  end

  // occupancy falls while the router drains
  always_comb begin
    inv_quiet = (int'(occupancy) <= CAPACITY);
    if ((quiet_r != '0) && banks_empty && !fifos_empty) begin
      inv_quiet = 1'b0;
    end
    if ((occupancy != '0) && (int'(occupancy) + int'(quiet_r) > CAPACITY + 1)) begin
      inv_quiet = 1'b0;
    end
    if ((quiet_r != '0) && ((dec != '0) || (ts_sent_r != '0))) begin
      inv_quiet = 1'b0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // p_watch    : the watched event leaves once, unchanged, from its own bank,
  //              and only if it was delivered
  // p_overtake : no later event of its port leaves its bank before it
  // p_whole    : at a valid retire the tracked pixel-shot is counted as
  //              discarded exactly when one of its events was dropped or its
  //              port went down, and a discarded pixel-shot delivered nothing
  //              unless its port went down
  // p_once     : a discard count rises by at most one a valid retire
  // p_drain    : after QUIET quiet cycles every presented event has left or
  //              was dropped, and every delivered tracked event has left
`ifdef FORMAL
  logic past_valid_r = 1'b0;
  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
  end

  // Reset is held in the first cycle only. Events use local pixels 0 and 1 of
  // each port, which are banks 0 and 1 for both ports, and shots use the
  // lowest SHOT_TAGS tags. The other banks and tags take the same paths.
  always_comb begin
    if (!past_valid_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
    assume (!i_fire || ((32'(i_fire_tag) < SHOT_TAGS) && !live_r[i_fire_tag]));
    assume (!i_retire || live_r[i_retire_tag]);
    assume (!(i_fire && i_retire && (i_fire_tag == i_retire_tag)));
    assume ((32'(i_track_pixel) < NUM_PIXELS) && (32'(i_track_pixel[BANK_W-1:0]) < USED_BANKS));
    for (int port = 0; port < NUM_PORTS; port++) begin
      assume ((32'(i_pixel[port]) < NUM_PIXELS) && (32'(i_pixel[port][BANK_W-1:0]) < USED_BANKS));
      assume (32'(i_tag[port]) < SHOT_TAGS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (past_valid_r && i_rst_n) begin
`ifdef PROVE_DELIVER
      p_watch : assert (watch_ok);
      p_overtake : assert (overtake_ok);
      p_drain : assert ((int'(quiet_r) < QUIET) || balanced);
      inv_queues_a : assert (inv_queues);
      inv_pulses_a : assert (inv_pulses);
      inv_count_a : assert (inv_count);
      inv_watch_a : assert (inv_watch);
      inv_tracked_a : assert (inv_tracked);
      inv_quiet_a : assert (inv_quiet);
      inv_view_a : assert (inv_view);
`endif
`ifdef PROVE_COVER
      c_watch_left : cover ((watch_r == W_INSIDE) && watch_out[watch_bank]);
      c_later_other_bank : cover ((watch_r == W_INSIDE) && (later_out != '0));
      c_whole_discard : cover (check_r && expect_inc && !ts_down_r && (ts_presented_r > 1));
      c_split_by_down : cover (check_r && expect_inc && ts_any_pushed_r && ts_down_r);
      c_kept_overrun :
      cover (check_r && check_valid_r && !expect_inc && ts_any_pushed_r && (ts_overrun_r != '0));
      c_full :
      cover ((queue_level[0] == QUEUE_LEVEL_W'(QUEUE_DEPTH)) && (fifo_level[0] != '0)
                      && (fifo_level[1] != '0));
      c_drain : cover ((int'(quiet_r) == QUIET) && (seq_r[0] > CNT_W'(3)));
`endif
`ifdef PROVE_WHOLE
      p_whole : assert (whole_ok);
      p_once : assert (once_ok);
      inv_states_a : assert (inv_states);
      inv_pulses_b : assert (inv_pulses);
      inv_view_b : assert (inv_view);
`endif
    end
  end
`else
  a_watch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_ok)
  else $error("watched event changed, repeated, misrouted or left after it was dropped");
  a_overtake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overtake_ok)
  else $error("later event of the watched event's port left its bank first");
  a_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) whole_ok)
  else $error("tracked pixel-shot split from its discard count");
  a_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) once_ok)
  else $error("discard count rose by more than one at a retire");
  a_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (int'(quiet_r) >= QUIET) |-> balanced)
  else $error("events still held after the drain bound");
  a_inv_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_queues)
  else $error("queue pointers, levels or entry places inconsistent");
  a_inv_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_pulses)
  else $error("two decrements for one event, or a tracked event on another port");
  a_inv_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_count)
  else $error("presented events not equal to out, dropped and held");
  a_inv_watch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_watch)
  else $error("marked entries disagree with the watched event");
  a_inv_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_tracked)
  else $error("tracked entries held disagree with the tracked counts");
  a_inv_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_states)
  else $error("pixel-shot state disagrees with its events");
  a_inv_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_quiet)
  else $error("occupancy did not fall while quiet");
  a_inv_view :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_view)
  else $error("router's shot view disagrees with the delayed shot table");
`endif

endmodule
