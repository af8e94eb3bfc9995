// =============================================================================
// mlh_router_coinc_fv.sv : router checker with every row filtered
// =============================================================================

module mlh_router_coinc_fv
  import mlh_pkg::*;
  import mlh_coinc_pkg::*;
#(
    parameter  int NUM_PIXELS      = 16,
    parameter  int NUM_PORTS       = 2,
    parameter  int PORT_FIFO_DEPTH = 2,
    parameter  int QUEUE_DEPTH     = 4,
    parameter  int LINE_DEPTH      = 2,
    parameter  int CNT_W           = 6,
    localparam int HOLD_MAX        = 2 * LINE_DEPTH,
    // cycles after the last event by which every copy has left the line and
    // every reject of a retire or an expiry has reached the totals
    localparam int SETTLE          = HOLD_MAX + 6,
    // steps from reset in which the prover may present events, of which the
    // router's shot view shows a fired tag from step 4 on
    parameter  int EVENT_STEPS     = 9,
    // pixels that events may name, two on each side of the port boundary
    parameter  int FIRST_PIXEL     = NUM_PIXELS / NUM_PORTS - 2,
    parameter  int LAST_PIXEL      = NUM_PIXELS / NUM_PORTS + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // row settings of both parities, held for the run
    input logic [             1:0][               5:0]            i_threshold,
    input logic [             1:0]                                i_coinc_en,
    input logic [             1:0][               1:0]            i_coinc_min,
    input logic [             1:0][COINC_WINDOW_W-1:0]            i_coinc_window,
    input logic [             1:0][ COARSE_BINS_W-1:0]            i_coarse_bins,
    input logic [             1:0][               1:0]            i_coarse_width,
    input logic [             1:0][    NUM_PIXELS-1:0][CAL_W-1:0] i_cal,
    input logic [COINC_HOLD_W-1:0]                                i_hold,

    // shots, fired and retired by tag
    input logic             i_fire,
    input logic [TAG_W-1:0] i_fire_tag,
    input logic             i_fire_half,
    input logic             i_retire,
    input logic [TAG_W-1:0] i_retire_tag,
    input logic             i_retire_valid_shot,

    // events
    input logic [NUM_PORTS-1:0]              i_valid,
    input logic [NUM_PORTS-1:0][PIXEL_W-1:0] i_pixel,
    input logic [NUM_PORTS-1:0][  TAG_W-1:0] i_tag,
    input logic [NUM_PORTS-1:0]              i_first,
    input logic [NUM_PORTS-1:0]              i_parity,
    input logic [NUM_PORTS-1:0][CTIME_W-1:0] i_ctime,

    // bank queue sinks
    input logic [NUM_BANKS-1:0] i_bq_ready,

    // completed checks, for the testbench
    output logic [15:0] o_drains,
    output logic [15:0] o_left,
    output logic [15:0] o_rejected
);

  localparam int PIX_PER_PORT = NUM_PIXELS / NUM_PORTS;
  localparam int LOCAL_W = $clog2(PIX_PER_PORT);
  localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int PIXEL_IDX_W = $clog2(NUM_PIXELS);
  localparam int QUIET_W = 8;

  // ===========================================================================
  // Shot table
  // ===========================================================================
  logic        [NUM_TAGS-1:0] live_r;
  logic        [NUM_TAGS-1:0] half_r;
  shot_entry_t [NUM_TAGS-1:0] shot_table;
  pass_ctx_t                  retire_ctx;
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

  always_comb begin
    shot_table = '0;
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      shot_table[tag].live     = live_r[tag];
      shot_table[tag].ctx.half = half_r[tag];
    end
    retire_ctx      = '0;
    retire_ctx.half = half_r[i_retire_tag];
    row_cfg         = '0;
    for (int parity = 0; parity < 2; parity++) begin
      row_cfg[parity].queue_threshold = i_threshold[parity];
      row_cfg[parity].coinc_en        = i_coinc_en[parity];
      row_cfg[parity].coinc_min       = i_coinc_min[parity];
      row_cfg[parity].coinc_window    = i_coinc_window[parity];
      row_cfg[parity].coarse_bins     = i_coarse_bins[parity];
      row_cfg[parity].coarse_width    = i_coarse_width[parity];
    end
  end

  // ===========================================================================
  // Events, each with the half of its tag
  // ===========================================================================
  cevent_t [NUM_PORTS-1:0] events;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      events[port]            = '0;
      events[port].pixel      = i_pixel[port];
      events[port].ctime      = i_ctime[port];
      events[port].tag        = i_tag[port];
      events[port].first      = i_first[port];
      events[port].ctx.half   = half_r[i_tag[port]];
      events[port].ctx.pass   = pass_e'(half_r[i_tag[port]]);
      events[port].ctx.parity = i_parity[port];
    end
  end

  // ===========================================================================
  // Router
  // ===========================================================================
  logic       [  NUM_BANKS-1:0]                                  bq_valid;
  bevent_t    [  NUM_BANKS-1:0]                                  bq;
  logic       [            1:0][NUM_PIXELS-1:0][  DISCARD_W-1:0] discards_unused;
  logic       [            1:0][NUM_PIXELS-1:0]                  pix_overrun_unused;
  logic       [            1:0][NUM_PIXELS-1:0]                  pix_link_unused;
  logic       [2*NUM_PORTS-1:0]                                  dec;
  logic       [2*NUM_PORTS-1:0]                                  dec_half;
  logic       [  NUM_PORTS-1:0][          31:0]                  cnt_overrun_unused;
  logic       [  NUM_PORTS-1:0][          31:0]                  cnt_down_unused;
  logic       [           31:0]                                  stat_orphans_unused;
  logic       [           31:0]                                  stat_discards_unused;
  logic                                                          irq_overrun_unused;
  logic                                                          err_valid_unused;
  err_event_t                                                    err_unused;
  logic       [            1:0][NUM_PIXELS-1:0][PIX_TOTAL_W-1:0] reject;
  logic       [            1:0][          11:0]                  reject_dec;
  logic       [           31:0]                                  stat_rejects;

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
      .i_cal               (i_cal),
      .i_coinc_hold        (i_hold),
      .i_valid             (i_valid),
      .i_event             (events),
      .i_port_down         ('0),
      .i_link_err          ('0),
      .i_link_err_pixel    ('0),
      .i_retire            (i_retire),
      .i_retire_tag        (i_retire_tag),
      .i_retire_valid_shot (i_retire_valid_shot),
      .i_retire_ctx        (retire_ctx),
      .i_pass_start        (1'b0),
      .i_pass_start_info   ('0),
      .o_bq_valid          (bq_valid),
      .o_bq                (bq),
      .i_bq_ready          (i_bq_ready),
      .o_discards          (discards_unused),
      .o_pix_overrun       (pix_overrun_unused),
      .o_pix_link          (pix_link_unused),
      .o_inflight_dec      (dec),
      .o_inflight_dec_half (dec_half),
      .o_cnt_overrun       (cnt_overrun_unused),
      .o_cnt_down_shots    (cnt_down_unused),
      .o_stat_orphans      (stat_orphans_unused),
      .o_stat_discards     (stat_discards_unused),
      .o_irq_overrun       (irq_overrun_unused),
      .o_err_valid         (err_valid_unused),
      .o_err               (err_unused),
      .o_reject            (reject),
      .o_reject_dec        (reject_dec),
      .o_stat_coinc_rejects(stat_rejects)
  );

  // ===========================================================================
  // Accounting per pixel and half
  // ===========================================================================
  // An event presented in c0 is admitted when its port raises no discard or
  // orphan decrement in c0 + 1. Every row is filtered, so an admitted event
  // leaves its bank queue, is counted in its reject total or is lost as an
  // overrun when its copy leaves the line.
  logic [NUM_PORTS-1:0]                                   sent_r;
  logic [NUM_PORTS-1:0][PIXEL_IDX_W-1:0]                  sent_pixel_r;
  logic [NUM_PORTS-1:0]                                   sent_half_r;
  logic [          1:0][ NUM_PIXELS-1:0][      CNT_W-1:0] admitted_r;
  logic [          1:0][ NUM_PIXELS-1:0][      CNT_W-1:0] left_r;
  logic [          1:0][ NUM_PIXELS-1:0][      CNT_W-1:0] rejected_r;
  logic [          1:0][  NUM_PORTS-1:0][      CNT_W-1:0] lost_r;
  logic [          1:0][ NUM_PIXELS-1:0][PIX_TOTAL_W-1:0] reject_last_r;
  logic [          1:0][ NUM_PIXELS-1:0][      CNT_W-1:0] admitted_add;
  logic [          1:0][ NUM_PIXELS-1:0][      CNT_W-1:0] left_add;
  logic [          1:0][ NUM_PIXELS-1:0][      CNT_W-1:0] rejected_add;
  logic [          1:0][           11:0]                  reject_rise;
  logic [          1:0][           11:0]                  reject_rise_r;

  always_comb begin
    admitted_add = '0;
    left_add     = '0;
    rejected_add = '0;
    reject_rise  = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (sent_r[port] && !dec[port]) begin
        admitted_add[sent_half_r[port]][sent_pixel_r[port]] = CNT_W'(1);
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bq_valid[bank] && i_bq_ready[bank] && (32'(bq[bank].pixel) < NUM_PIXELS)) begin
        left_add[bq[bank].ctx.half][bq[bank].pixel[PIXEL_IDX_W-1:0]] =
            left_add[bq[bank].ctx.half][bq[bank].pixel[PIXEL_IDX_W-1:0]] + 1'b1;
      end
    end
    for (int half = 0; half < 2; half++) begin
      for (int pixel = FIRST_PIXEL; pixel <= LAST_PIXEL; pixel++) begin
        rejected_add[half][pixel] = CNT_W'(reject[half][pixel] - reject_last_r[half][pixel]);
        reject_rise[half] = reject_rise[half] + 12'(rejected_add[half][pixel]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r        <= '0;
      sent_pixel_r  <= '0;
      sent_half_r   <= '0;
      admitted_r    <= '0;
      left_r        <= '0;
      rejected_r    <= '0;
      lost_r        <= '0;
      reject_last_r <= '0;
      reject_rise_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        sent_r[port]       <= i_valid[port];
        sent_pixel_r[port] <= i_pixel[port][PIXEL_IDX_W-1:0];
        sent_half_r[port]  <= events[port].ctx.half;
        if (dec[NUM_PORTS+port]) begin
          lost_r[dec_half[NUM_PORTS+port]][port] <= lost_r[dec_half[NUM_PORTS+port]][port] + 1'b1;
        end
      end
      for (int half = 0; half < 2; half++) begin
        for (int pixel = 0; pixel < NUM_PIXELS; pixel++) begin
          admitted_r[half][pixel] <= admitted_r[half][pixel] + admitted_add[half][pixel];
          left_r[half][pixel]     <= left_r[half][pixel] + left_add[half][pixel];
          rejected_r[half][pixel] <= rejected_r[half][pixel] + rejected_add[half][pixel];
        end
      end
      reject_last_r <= reject;
      reject_rise_r <= reject_rise;
    end
  end

  // ===========================================================================
  // Events in flight per half, as the shot sequencer counts them
  // ===========================================================================
  // Every presented event leaves, or raises one discard, orphan or overrun
  // decrement, or is counted in the reject decrement of its half.
  logic [1:0][CNT_W+3:0] presented_r;
  logic [1:0][CNT_W+3:0] settled_r;
  logic [1:0][CNT_W+3:0] presented_add;
  logic [1:0][CNT_W+3:0] settled_add;

  always_comb begin
    presented_add = '0;
    settled_add   = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_valid[port]) begin
        presented_add[events[port].ctx.half] = presented_add[events[port].ctx.half] + 1'b1;
      end
      for (int kind = 0; kind < 2; kind++) begin
        if (dec[kind*NUM_PORTS+port]) begin
          settled_add[dec_half[kind*NUM_PORTS+port]] =
              settled_add[dec_half[kind*NUM_PORTS+port]] + 1'b1;
        end
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bq_valid[bank] && i_bq_ready[bank]) begin
        settled_add[bq[bank].ctx.half] = settled_add[bq[bank].ctx.half] + 1'b1;
      end
    end
    for (int half = 0; half < 2; half++) begin
      settled_add[half] = settled_add[half] + (CNT_W + 4)'(reject_dec[half]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      presented_r <= '0;
      settled_r   <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        presented_r[half] <= presented_r[half] + presented_add[half];
        settled_r[half]   <= settled_r[half] + settled_add[half];
      end
    end
  end

  // ===========================================================================
  // Drain, no event and every bank ready for SETTLE cycles
  // ===========================================================================
  logic [QUIET_W-1:0] quiet_r;
  logic               banks_idle_r;
  logic               drained;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r      <= '0;
      banks_idle_r <= 1'b0;
    end else begin
      if ((i_valid != '0) || (i_bq_ready != '1)) begin
        quiet_r <= '0;
      end else if (quiet_r != '1) begin
        quiet_r <= quiet_r + 1'b1;
      end
      banks_idle_r <= (bq_valid == '0);
    end
  end

  // two idle cycles with every bank ready: a port FIFO head would have
  // entered its empty bank queue and shown
  assign drained = (int'(quiet_r) >= SETTLE) && banks_idle_r && (bq_valid == '0);

  // ===========================================================================
  // Checks
  // ===========================================================================
  // once_ok  : no pixel has more events left or counted than admitted
  // drain_ok : after the drain every admitted event of a port has left, was
  //            counted or was lost, exactly once
  // dec_ok   : the decrement of a half is the rise of its totals in the
  //            cycle before
  // flight_ok: after the drain every presented event of a half is settled
  // stat_ok  : after the drain the statistic holds every reject counted
  logic once_ok;
  logic drain_ok;
  logic dec_ok;
  logic flight_ok;
  logic stat_ok;

  always_comb begin
    flight_ok = 1'b1;
    for (int half = 0; half < 2; half++) begin
      if (drained && (presented_r[half] != settled_r[half])) flight_ok = 1'b0;
    end
  end

  always_comb begin
    once_ok  = 1'b1;
    drain_ok = 1'b1;
    dec_ok   = 1'b1;
    for (int half = 0; half < 2; half++) begin
      logic [CNT_W+1:0] admitted;
      logic [CNT_W+1:0] settled;
      if (reject_dec[half] != reject_rise_r[half]) begin
        dec_ok = 1'b0;
      end
      for (int pixel = 0; pixel < NUM_PIXELS; pixel++) begin
        if ((pixel < FIRST_PIXEL || pixel > LAST_PIXEL) && (reject[half][pixel] != '0)) begin
          once_ok = 1'b0;
        end
      end
      for (int pixel = FIRST_PIXEL; pixel <= LAST_PIXEL; pixel++) begin
        if (({1'b0, left_r[half][pixel]} + {1'b0, rejected_r[half][pixel]})
            > {1'b0, admitted_r[half][pixel]}) begin
          once_ok = 1'b0;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        admitted = '0;
        settled  = (CNT_W + 2)'(lost_r[half][port]);
        for (int pixel = FIRST_PIXEL; pixel <= LAST_PIXEL; pixel++) begin
          if ((pixel >> LOCAL_W) == port) begin
            admitted = admitted + (CNT_W + 2)'(admitted_r[half][pixel]);
            settled  = settled + (CNT_W+2)'(left_r[half][pixel])
                       + (CNT_W+2)'(rejected_r[half][pixel]);
          end
        end
        if (drained && (settled != admitted)) begin
          drain_ok = 1'b0;
        end
      end
    end
  end

  logic [15:0] drains_r;
  logic [15:0] left_total_r;
  logic [15:0] rejected_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drains_r         <= '0;
      left_total_r     <= '0;
      rejected_total_r <= '0;
    end else begin
      if (drained && (int'(quiet_r) == SETTLE)) drains_r <= drains_r + 1'b1;
      left_total_r     <= left_total_r + 16'($countones(bq_valid & i_bq_ready));
      rejected_total_r <= rejected_total_r + 16'(reject_rise[0]) + 16'(reject_rise[1]);
    end
  end

  assign o_drains   = drains_r;
  assign o_left     = left_total_r;
  assign o_rejected = rejected_total_r;
  assign stat_ok    = !drained || (stat_rejects == 32'(rejected_total_r));

  // ===========================================================================
  // Properties
  // ===========================================================================
  // p_coinc_once  : every pixel and half, events left plus events counted as
  //                 rejects never exceed the events admitted
  // p_coinc_drain : after the drain, per port and half, admitted events equal
  //                 those left, counted and lost
  // p_coinc_dec   : the reject decrement of each half equals the rise of the
  //                 half's totals one cycle earlier
  // p_coinc_flight: after the drain, per half, every presented event has left
  //                 or raised exactly one decrement
  // p_coinc_stat  : after the drain, the statistic equals the rejects counted
`ifdef FORMAL
  logic past_valid_r = 1'b0;
  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
  end

  // Reset in the first cycle only. Settings hold after reset. Each port sends
  // at most one event every two cycles, as the sensor does, and only pixels of
  // its own, next to the other port's group, so that the boundary pair and
  // one pair inside each port are reached.
  logic [             1:0][               1:0]            min_r;
  logic [             1:0][COINC_WINDOW_W-1:0]            window_r;
  logic [             1:0][ COARSE_BINS_W-1:0]            bins_r;
  logic [             1:0][               1:0]            width_r;
  logic [COINC_HOLD_W-1:0]                                hold_r;
  logic [             1:0][    NUM_PIXELS-1:0][CAL_W-1:0] cal_r;
  logic [   NUM_PORTS-1:0]                                valid_r;
  logic [             3:0]                                step_r = '0;

  always_ff @(posedge i_clk) begin
    if (step_r != '1) step_r <= step_r + 1'b1;
    cal_r    <= i_cal;
    min_r    <= i_coinc_min;
    window_r <= i_coinc_window;
    bins_r   <= i_coarse_bins;
    width_r  <= i_coarse_width;
    hold_r   <= i_hold;
    valid_r  <= i_rst_n ? i_valid : '0;
  end

  always_comb begin
    if (!past_valid_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
      assume (i_coinc_min == min_r);
      assume (i_coinc_window == window_r);
      assume (i_coarse_bins == bins_r);
      assume (i_coarse_width == width_r);
      assume (i_hold == hold_r);
      assume (i_cal == cal_r);
      assume (i_coinc_en == 2'b11);
    end
    assume (int'(i_hold) == HOLD_MAX);
    for (int parity = 0; parity < 2; parity++) begin
      assume ((i_coinc_min[parity] == 2'd1) || (i_coinc_min[parity] == 2'd2));
      assume (i_coinc_window[parity] < COINC_WINDOW_W'(4));
    end
    assume (i_cal == '0);
    assume (i_bq_ready == '1);
    assume ((int'(step_r) < EVENT_STEPS) || (i_valid == '0));
    assume (!i_fire || ((32'(i_fire_tag) < 2) && !live_r[i_fire_tag]));
    assume (!i_retire || live_r[i_retire_tag]);
    assume (!(i_fire && i_retire && (i_fire_tag == i_retire_tag)));
    for (int port = 0; port < NUM_PORTS; port++) begin
      assume (!(i_valid[port] && valid_r[port]));
      assume (32'(i_pixel[port] >> LOCAL_W) == port);
      assume ((32'(i_pixel[port]) >= FIRST_PIXEL) && (32'(i_pixel[port]) <= LAST_PIXEL));
      assume (32'(i_tag[port]) < 2);
      assume (($signed(i_ctime[port]) >= -2) && ($signed(i_ctime[port]) < 8));
    end
  end

  always_ff @(posedge i_clk) begin
    if (past_valid_r && i_rst_n) begin
      p_coinc_once : assert (once_ok);
      p_coinc_drain : assert (drain_ok);
      p_coinc_dec : assert (dec_ok);
      p_coinc_flight : assert (flight_ok);
      p_coinc_stat : assert (stat_ok);
      c_coinc_left : cover (drained && (left_total_r > 16'd1) && (rejected_total_r > 16'd0));
    end
  end
`else
  a_coinc_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) once_ok)
  else $error("events of a pixel left or counted more often than admitted");
  a_coinc_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drained |-> drain_ok)
  else $error("admitted events of a port neither left, counted nor lost after the drain");
  a_coinc_dec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_ok)
  else $error("reject decrement differs from the rise of the reject totals");
  a_coinc_stat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stat_ok)
  else $error("coincidence reject statistic differs from the rejects counted");
  a_coinc_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drained |-> flight_ok)
  else $error("events of a half neither left, decremented nor counted as rejects");
`endif

endmodule
