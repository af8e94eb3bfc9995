// =============================================================================
// mlh_router.sv : event router, admission, crossbar and bank queues
// =============================================================================

module mlh_router
  import mlh_pkg::*;
  import mlh_coinc_pkg::*;
#(
    parameter int NUM_PIXELS      = 128,
    parameter int NUM_PORTS       = 8,
    parameter int PORT_FIFO_DEPTH = 16,
    parameter int QUEUE_DEPTH     = 96,
    parameter int LINE_DEPTH      = mlh_coinc_pkg::COINC_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // configuration and shot state
    input row_cfg_t    [             1:0]                            i_row_cfg,
    input logic                                                      i_stats_clear,
    input shot_entry_t [    NUM_TAGS-1:0]                            i_shot_table,
    input logic        [             1:0]                            i_link_halves,
    input logic        [             1:0][NUM_PIXELS-1:0][CAL_W-1:0] i_cal,
    input logic        [COINC_HOLD_W-1:0]                            i_coinc_hold,

    // corrected events
    input logic    [NUM_PORTS-1:0] i_valid,
    input cevent_t [NUM_PORTS-1:0] i_event,

    // link state
    input logic [NUM_PORTS-1:0]              i_port_down,
    input logic [NUM_PORTS-1:0]              i_link_err,
    input logic [NUM_PORTS-1:0][PIXEL_W-1:0] i_link_err_pixel,

    // shot retire and pass start
    input logic                   i_retire,
    input logic       [TAG_W-1:0] i_retire_tag,
    input logic                   i_retire_valid_shot,
    input pass_ctx_t              i_retire_ctx,
    input logic                   i_pass_start,
    input pass_info_t             i_pass_start_info,

    // bank queues
    output logic    [NUM_BANKS-1:0] o_bq_valid,
    output bevent_t [NUM_BANKS-1:0] o_bq,
    input  logic    [NUM_BANKS-1:0] i_bq_ready,

    // per-half pixel state
    output logic [1:0][NUM_PIXELS-1:0][  DISCARD_W-1:0] o_discards,
    output logic [1:0][NUM_PIXELS-1:0]                  o_pix_overrun,
    output logic [1:0][NUM_PIXELS-1:0]                  o_pix_link,
    output logic [1:0][NUM_PIXELS-1:0][PIX_TOTAL_W-1:0] o_reject,

    // coincidence rejects of each half, in-flight decrement
    output logic [1:0][REJECT_SUM_W-1:0] o_reject_dec,

    // in-flight decrements, port for discards and NUM_PORTS + port for overruns
    output logic [2*NUM_PORTS-1:0] o_inflight_dec,
    output logic [2*NUM_PORTS-1:0] o_inflight_dec_half,

    // statistics, interrupt and error events
    output logic       [NUM_PORTS-1:0][31:0] o_cnt_overrun,
    output logic       [NUM_PORTS-1:0][31:0] o_cnt_down_shots,
    output logic       [         31:0]       o_stat_orphans,
    output logic       [         31:0]       o_stat_discards,
    output logic       [         31:0]       o_stat_coinc_rejects,
    output logic                             o_irq_overrun,
    output logic                             o_err_valid,
    output err_event_t                       o_err
);

  localparam int PIX_PER_PORT = NUM_PIXELS / NUM_PORTS;
  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int COUNT_W = $clog2(PIX_PER_PORT + 1);
  localparam int PORT_CNT_W = $clog2(NUM_PORTS + 1);
  localparam int SUM_W = $clog2(NUM_PIXELS + 1);

  // cycles from the shot lookup of time correction to i_valid
  localparam int CORR_LATENCY = 2;

  // ---------------------------------------------------------------------------
  // Shot view
  // ---------------------------------------------------------------------------
  // The shot table and the retire are delayed by the time correction latency,
  // so an event forwarded in the last live cycle of its tag still finds the
  // tag usable and its pixel-shot open.
  logic [CORR_LATENCY-1:0][NUM_TAGS-1:0] view_live_r;
  logic [CORR_LATENCY-1:0][NUM_TAGS-1:0] view_half_r;
  logic [CORR_LATENCY-1:0][NUM_TAGS-1:0] view_parity_r;
  logic [CORR_LATENCY-1:0]               view_retire_r;
  logic [CORR_LATENCY-1:0][   TAG_W-1:0] view_retire_tag_r;
  logic [CORR_LATENCY-1:0]               view_retire_valid_r;
  logic [CORR_LATENCY-1:0]               view_retire_half_r;
  logic [    NUM_TAGS-1:0]               shot_live;
  logic [    NUM_TAGS-1:0]               shot_half;
  logic [    NUM_TAGS-1:0]               shot_parity;

  always_comb begin
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      shot_live[tag]   = i_shot_table[tag].live;
      shot_half[tag]   = i_shot_table[tag].ctx.half;
      shot_parity[tag] = i_shot_table[tag].ctx.parity;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_live_r         <= '0;
      view_half_r         <= '0;
      view_parity_r       <= '0;
      view_retire_r       <= '0;
      view_retire_tag_r   <= '0;
      view_retire_valid_r <= '0;
      view_retire_half_r  <= '0;
    end else begin
      view_live_r[0]         <= shot_live;
      view_half_r[0]         <= shot_half;
      view_parity_r[0]       <= shot_parity;
      view_retire_r[0]       <= i_retire;
      view_retire_tag_r[0]   <= i_retire_tag;
      view_retire_valid_r[0] <= i_retire_valid_shot;
      view_retire_half_r[0]  <= i_retire_ctx.half;
      for (int stage = 1; stage < CORR_LATENCY; stage++) begin
        view_live_r[stage]         <= view_live_r[stage-1];
        view_half_r[stage]         <= view_half_r[stage-1];
        view_parity_r[stage]       <= view_parity_r[stage-1];
        view_retire_r[stage]       <= view_retire_r[stage-1];
        view_retire_tag_r[stage]   <= view_retire_tag_r[stage-1];
        view_retire_valid_r[stage] <= view_retire_valid_r[stage-1];
        view_retire_half_r[stage]  <= view_retire_half_r[stage-1];
      end
    end
  end

  logic [NUM_TAGS-1:0] tag_live;
  logic [NUM_TAGS-1:0] tag_half;
  logic [NUM_TAGS-1:0] tag_parity;
  logic                retire;
  logic [   TAG_W-1:0] retire_tag;
  logic                retire_valid;
  logic                retire_half;

  assign tag_live     = view_live_r[CORR_LATENCY-1];
  assign tag_half     = view_half_r[CORR_LATENCY-1];
  assign tag_parity   = view_parity_r[CORR_LATENCY-1];
  assign retire       = view_retire_r[CORR_LATENCY-1];
  assign retire_tag   = view_retire_tag_r[CORR_LATENCY-1];
  assign retire_valid = view_retire_valid_r[CORR_LATENCY-1];
  assign retire_half  = view_retire_half_r[CORR_LATENCY-1];

  // ---------------------------------------------------------------------------
  // Shared inputs of the admission stages
  // ---------------------------------------------------------------------------
  logic [          1:0][        5:0] threshold;
  logic [NUM_BANKS-1:0][LEVEL_W-1:0] queue_level;

  assign threshold[0] = i_row_cfg[0].queue_threshold;
  assign threshold[1] = i_row_cfg[1].queue_threshold;

  // ---------------------------------------------------------------------------
  // Filter settings
  // ---------------------------------------------------------------------------
  logic [1:0]                     coinc_en;
  logic [1:0][               1:0] coinc_min;
  logic [1:0][COINC_WINDOW_W-1:0] coinc_window;
  logic [1:0][ COARSE_BINS_W-1:0] coarse_bins;
  logic [1:0][               1:0] coarse_width;
  logic [1:0]                     half_filtered_r;

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      coinc_en[parity]     = i_row_cfg[parity].coinc_en;
      coinc_min[parity]    = i_row_cfg[parity].coinc_min;
      coinc_window[parity] = i_row_cfg[parity].coinc_window;
      coarse_bins[parity]  = i_row_cfg[parity].coarse_bins;
      coarse_width[parity] = i_row_cfg[parity].coarse_width;
    end
  end

  // row of each half, taken at its pass start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_filtered_r <= '0;
    end else if (i_pass_start) begin
      half_filtered_r[i_pass_start_info.ctx.half] <= coinc_en[i_pass_start_info.ctx.parity];
    end
  end

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  logic       [NUM_PORTS-1:0]              push;
  bevent_t    [NUM_PORTS-1:0]              push_event;
  logic       [NUM_PORTS-1:0]              usable;
  logic       [NUM_PORTS-1:0]              deliver;
  logic       [NUM_PORTS-1:0]              coinc_overrun;
  bevent_t    [NUM_PORTS-1:0]              coinc_overrun_event;
  logic       [NUM_PORTS-1:0]              port_down_lower;
  logic       [NUM_PORTS-1:0]              port_down_upper;
  logic       [NUM_PORTS-1:0]              link_err_lower;
  logic       [NUM_PORTS-1:0]              link_err_upper;
  logic       [NUM_PORTS-1:0][PIXEL_W-1:0] link_err_lower_pixel;
  logic       [NUM_PORTS-1:0][PIXEL_W-1:0] link_err_upper_pixel;
  logic       [NUM_PORTS-1:0]              fifo_full;
  logic       [NUM_PORTS-1:0]              orphan;
  logic       [NUM_PORTS-1:0]              overrun;
  logic       [NUM_PORTS-1:0]              down_shot;
  logic       [NUM_PORTS-1:0][COUNT_W-1:0] discard_count;
  logic       [NUM_PORTS-1:0][        1:0] err_pending;
  err_event_t [NUM_PORTS-1:0][        1:0] port_err;
  logic       [NUM_PORTS-1:0][        1:0] err_taken;

  // link state of the adjacent ports, none beyond the row ends
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_down_lower[port]      = (port > 0) && i_port_down[(port+NUM_PORTS-1)%NUM_PORTS];
      port_down_upper[port]      = (port < NUM_PORTS - 1) && i_port_down[(port+1)%NUM_PORTS];
      link_err_lower[port]       = (port > 0) && i_link_err[(port+NUM_PORTS-1)%NUM_PORTS];
      link_err_upper[port]       = (port < NUM_PORTS - 1) && i_link_err[(port+1)%NUM_PORTS];
      link_err_lower_pixel[port] = i_link_err_pixel[(port+NUM_PORTS-1)%NUM_PORTS];
      link_err_upper_pixel[port] = i_link_err_pixel[(port+1)%NUM_PORTS];
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_admit
    localparam int BASE = port * PIX_PER_PORT;

    mlh_admit #(
        .PORT        (port),
        .PIX_PER_PORT(PIX_PER_PORT),
        .LEVEL_W     (LEVEL_W)
    ) u_admit (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_threshold(threshold),
        .i_tag_live(tag_live),
        .i_tag_half(tag_half),
        .i_tag_parity(tag_parity),
        .i_link_halves(i_link_halves),
        .i_coinc_en(coinc_en),
        .i_half_filtered(half_filtered_r),
        .i_valid(i_valid[port]),
        .i_event(i_event[port]),
        .i_queue_level(queue_level),
        .i_port_down(i_port_down[port]),
        .i_link_err(i_link_err[port]),
        .i_link_err_pixel(i_link_err_pixel[port]),
        .i_port_down_lower(port_down_lower[port]),
        .i_port_down_upper(port_down_upper[port]),
        .i_link_err_lower(link_err_lower[port]),
        .i_link_err_lower_pixel(link_err_lower_pixel[port]),
        .i_link_err_upper(link_err_upper[port]),
        .i_link_err_upper_pixel(link_err_upper_pixel[port]),
        .i_retire(retire),
        .i_retire_tag(retire_tag),
        .i_retire_valid_shot(retire_valid),
        .i_retire_half(retire_half),
        .i_pass_start(i_pass_start),
        .i_pass_half(i_pass_start_info.ctx.half),
        .o_usable(usable[port]),
        .o_deliver(deliver[port]),
        .i_fifo_full(fifo_full[port]),
        .i_coinc_overrun(coinc_overrun[port]),
        .i_coinc_overrun_event(coinc_overrun_event[port]),
        .o_discards({o_discards[1][BASE+:PIX_PER_PORT], o_discards[0][BASE+:PIX_PER_PORT]}),
        .o_pix_overrun({
          o_pix_overrun[1][BASE+:PIX_PER_PORT], o_pix_overrun[0][BASE+:PIX_PER_PORT]
        }),
        .o_pix_link({o_pix_link[1][BASE+:PIX_PER_PORT], o_pix_link[0][BASE+:PIX_PER_PORT]}),
        .o_dec_discard(o_inflight_dec[port]),
        .o_dec_discard_half(o_inflight_dec_half[port]),
        .o_dec_overrun(o_inflight_dec[NUM_PORTS+port]),
        .o_dec_overrun_half(o_inflight_dec_half[NUM_PORTS+port]),
        .o_orphan(orphan[port]),
        .o_overrun(overrun[port]),
        .o_down_shot(down_shot[port]),
        .o_discard_count(discard_count[port]),
        .o_err_pending(err_pending[port]),
        .o_err(port_err[port]),
        .i_err_taken(err_taken[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Coincidence markers, one a port
  // ---------------------------------------------------------------------------
  coinc_probe_t [NUM_PORTS-1:0]                        probe_lower;
  coinc_probe_t [NUM_PORTS-1:0]                        probe_upper;
  logic         [NUM_PORTS-1:0]                        hit_lower;
  logic         [NUM_PORTS-1:0]                        hit_upper;
  logic         [NUM_PORTS-1:0][1:0][REJECT_DEC_W-1:0] port_reject_dec;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_coinc
    localparam int BASE = port * PIX_PER_PORT;
    localparam int LOWER = (port + NUM_PORTS - 1) % NUM_PORTS;
    localparam int UPPER = (port + 1) % NUM_PORTS;

    logic         [1:0][PIX_PER_PORT-1:0][CAL_W-1:0] cal;
    coinc_probe_t                                    from_lower;
    coinc_probe_t                                    from_upper;
    logic                                            hit_from_lower;
    logic                                            hit_from_upper;

    assign cal[0]         = i_cal[0][BASE+:PIX_PER_PORT];
    assign cal[1]         = i_cal[1][BASE+:PIX_PER_PORT];
    assign from_lower     = (port > 0) ? probe_upper[LOWER] : '0;
    assign from_upper     = (port < NUM_PORTS - 1) ? probe_lower[UPPER] : '0;
    assign hit_from_lower = (port > 0) && hit_upper[LOWER];
    assign hit_from_upper = (port < NUM_PORTS - 1) && hit_lower[UPPER];

    mlh_coinc #(
        .PORT        (port),
        .NUM_PORTS   (NUM_PORTS),
        .PIX_PER_PORT(PIX_PER_PORT),
        .DEPTH       (LINE_DEPTH)
    ) u_coinc (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_coinc_en     (coinc_en),
        .i_coinc_min    (coinc_min),
        .i_coinc_window (coinc_window),
        .i_coarse_bins  (coarse_bins),
        .i_coarse_width (coarse_width),
        .i_cal          (cal),
        .i_hold         (i_coinc_hold),
        .i_valid        (i_valid[port]),
        .i_event        (i_event[port]),
        .i_usable       (usable[port]),
        .i_deliver      (deliver[port]),
        .i_retire       (retire),
        .i_retire_tag   (retire_tag),
        .i_retire_half  (retire_half),
        .i_pass_start   (i_pass_start),
        .i_pass_half    (i_pass_start_info.ctx.half),
        .o_push         (push[port]),
        .o_push_event   (push_event[port]),
        .i_fifo_full    (fifo_full[port]),
        .o_probe_lower  (probe_lower[port]),
        .o_probe_upper  (probe_upper[port]),
        .i_probe_lower  (from_lower),
        .i_probe_upper  (from_upper),
        .o_hit_lower    (hit_lower[port]),
        .o_hit_upper    (hit_upper[port]),
        .i_hit_lower    (hit_from_lower),
        .i_hit_upper    (hit_from_upper),
        .o_reject       ({o_reject[1][BASE+:PIX_PER_PORT], o_reject[0][BASE+:PIX_PER_PORT]}),
        .o_reject_dec   (port_reject_dec[port]),
        .o_overrun      (coinc_overrun[port]),
        .o_overrun_event(coinc_overrun_event[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Crossbar and bank queues
  // ---------------------------------------------------------------------------
  mlh_crossbar #(
      .NUM_PORTS      (NUM_PORTS),
      .PORT_FIFO_DEPTH(PORT_FIFO_DEPTH),
      .QUEUE_DEPTH    (QUEUE_DEPTH)
  ) u_crossbar (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (push),
      .i_push_event (push_event),
      .o_fifo_full  (fifo_full),
      .o_queue_level(queue_level),
      .o_bq_valid   (o_bq_valid),
      .o_bq         (o_bq),
      .i_bq_ready   (i_bq_ready)
  );

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  logic [PORT_CNT_W-1:0]                   orphan_sum;
  logic [     SUM_W-1:0]                   discard_sum;
  logic [PORT_CNT_W-1:0]                   orphan_sum_r;
  logic [     SUM_W-1:0]                   discard_sum_r;
  logic [           1:0][REJECT_SUM_W-1:0] reject_sum;
  logic [           1:0][REJECT_SUM_W-1:0] reject_sum_r;
  logic [REJECT_SUM_W:0]                   reject_both;

  always_comb begin
    orphan_sum  = '0;
    discard_sum = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      orphan_sum  = orphan_sum + PORT_CNT_W'(orphan[port]);
      discard_sum = discard_sum + SUM_W'(discard_count[port]);
    end
    for (int half = 0; half < 2; half++) begin
      reject_sum[half] = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        reject_sum[half] = reject_sum[half] + REJECT_SUM_W'(port_reject_dec[port][half]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      orphan_sum_r  <= '0;
      discard_sum_r <= '0;
      reject_sum_r  <= '0;
    end else begin
      orphan_sum_r  <= orphan_sum;
      discard_sum_r <= discard_sum;
      reject_sum_r  <= reject_sum;
    end
  end

  assign o_reject_dec = reject_sum_r;
  assign reject_both  = {1'b0, reject_sum_r[0]} + {1'b0, reject_sum_r[1]};

  mlh_sat_counter #(
      .WIDTH(32),
      .INC_W(REJECT_SUM_W + 1)
  ) u_stat_coinc_rejects (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_stats_clear),
      .i_inc  (reject_both),
      .o_count(o_stat_coinc_rejects)
  );

  mlh_sat_counter #(
      .WIDTH(32),
      .INC_W(PORT_CNT_W)
  ) u_stat_orphans (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_stats_clear),
      .i_inc  (orphan_sum_r),
      .o_count(o_stat_orphans)
  );

  mlh_sat_counter #(
      .WIDTH(32),
      .INC_W(SUM_W)
  ) u_stat_discards (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_stats_clear),
      .i_inc  (discard_sum_r),
      .o_count(o_stat_discards)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_stats
    mlh_sat_counter #(
        .WIDTH(32),
        .INC_W(1)
    ) u_overrun (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_stats_clear),
        .i_inc  (overrun[port]),
        .o_count(o_cnt_overrun[port])
    );

    mlh_sat_counter #(
        .WIDTH(32),
        .INC_W(1)
    ) u_down_shots (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_stats_clear),
        .i_inc  (down_shot[port]),
        .o_count(o_cnt_down_shots[port])
    );
  end

  assign o_irq_overrun = |overrun;

  // ---------------------------------------------------------------------------
  // Error events, lowest port and half first
  // ---------------------------------------------------------------------------
  logic       err_valid_r;
  err_event_t err_r;
  err_event_t err_pick;
  logic       err_any;

  always_comb begin
    err_taken = '0;
    err_pick  = port_err[0][0];
    err_any   = 1'b0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      for (int half = 1; half >= 0; half--) begin
        if (err_pending[port][half]) begin
          err_taken             = '0;
          err_taken[port][half] = 1'b1;
          err_pick              = port_err[port][half];
          err_any               = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= err_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_any) begin
      err_r <= err_pick;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (PIX_PER_PORT == (1 << $clog2(PIX_PER_PORT)) && NUM_PIXELS == NUM_PORTS * PIX_PER_PORT)
    else $fatal(1, "pixels a port must be a power of two");
    assert (CORR_LATENCY >= 1)
    else $fatal(1, "the shot view needs at least one stage");
  end

  a_err_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(err_taken))
  else $error("two error events taken in one cycle");
`endif

endmodule
