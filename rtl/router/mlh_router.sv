// =============================================================================
// mlh_router.sv : event router, admission, crossbar and bank queues
// =============================================================================

module mlh_router
  import mlh_pkg::*;
#(
    parameter int NUM_PIXELS      = 128,
    parameter int NUM_PORTS       = 8,
    parameter int PORT_FIFO_DEPTH = 16,
    parameter int QUEUE_DEPTH     = 96
) (
    input logic i_clk,
    input logic i_rst_n,

    // configuration and shot state
    input row_cfg_t    [         1:0] i_row_cfg,
    input logic                       i_stats_clear,
    input shot_entry_t [NUM_TAGS-1:0] i_shot_table,
    input logic [1:0]                 i_link_halves,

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
    output logic [1:0][NUM_PIXELS-1:0][DISCARD_W-1:0] o_discards,
    output logic [1:0][NUM_PIXELS-1:0]                o_pix_overrun,
    output logic [1:0][NUM_PIXELS-1:0]                o_pix_link,

    // in-flight decrements, port for discards and NUM_PORTS + port for overruns
    output logic [2*NUM_PORTS-1:0] o_inflight_dec,
    output logic [2*NUM_PORTS-1:0] o_inflight_dec_half,

    // statistics, interrupt and error events
    output logic       [NUM_PORTS-1:0][31:0] o_cnt_overrun,
    output logic       [NUM_PORTS-1:0][31:0] o_cnt_down_shots,
    output logic       [         31:0]       o_stat_orphans,
    output logic       [         31:0]       o_stat_discards,
    output logic                             o_irq_overrun,
    output logic                             o_err_valid,
    output err_event_t                       o_err
);

  localparam int PIX_PER_PORT = NUM_PIXELS / NUM_PORTS;
  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int COUNT_W = $clog2(PIX_PER_PORT + 1);
  localparam int PORT_CNT_W = $clog2(NUM_PORTS + 1);
  localparam int SUM_W = $clog2(NUM_PIXELS + 1);

  // ---------------------------------------------------------------------------
  // Shared inputs of the admission stages
  // ---------------------------------------------------------------------------
  logic [          1:0][        5:0] threshold;
  logic [ NUM_TAGS-1:0]              tag_live;
  logic [ NUM_TAGS-1:0]              tag_half;
  logic [NUM_BANKS-1:0][LEVEL_W-1:0] queue_level;

  assign threshold[0] = i_row_cfg[0].queue_threshold;
  assign threshold[1] = i_row_cfg[1].queue_threshold;

  always_comb begin
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      tag_live[tag] = i_shot_table[tag].live;
      tag_half[tag] = i_shot_table[tag].ctx.half;
    end
  end

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  logic       [NUM_PORTS-1:0]              push;
  bevent_t    [NUM_PORTS-1:0]              push_event;
  logic       [NUM_PORTS-1:0]              fifo_full;
  logic       [NUM_PORTS-1:0]              orphan;
  logic       [NUM_PORTS-1:0]              overrun;
  logic       [NUM_PORTS-1:0]              down_shot;
  logic       [NUM_PORTS-1:0][COUNT_W-1:0] discard_count;
  logic       [NUM_PORTS-1:0][        1:0] err_pending;
  err_event_t [NUM_PORTS-1:0][        1:0] port_err;
  logic       [NUM_PORTS-1:0][        1:0] err_taken;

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
        .i_link_halves(i_link_halves),
        .i_valid(i_valid[port]),
        .i_event(i_event[port]),
        .i_queue_level(queue_level),
        .i_port_down(i_port_down[port]),
        .i_link_err(i_link_err[port]),
        .i_link_err_pixel(i_link_err_pixel[port]),
        .i_retire(i_retire),
        .i_retire_tag(i_retire_tag),
        .i_retire_valid_shot(i_retire_valid_shot),
        .i_retire_half(i_retire_ctx.half),
        .i_pass_start(i_pass_start),
        .i_pass_half(i_pass_start_info.ctx.half),
        .o_push(push[port]),
        .o_push_event(push_event[port]),
        .i_fifo_full(fifo_full[port]),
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
  logic [PORT_CNT_W-1:0] orphan_sum;
  logic [     SUM_W-1:0] discard_sum;
  logic [PORT_CNT_W-1:0] orphan_sum_r;
  logic [     SUM_W-1:0] discard_sum_r;

  always_comb begin
    orphan_sum  = '0;
    discard_sum = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      orphan_sum  = orphan_sum + PORT_CNT_W'(orphan[port]);
      discard_sum = discard_sum + SUM_W'(discard_count[port]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      orphan_sum_r  <= '0;
      discard_sum_r <= '0;
    end else begin
      orphan_sum_r  <= orphan_sum;
      discard_sum_r <= discard_sum;
    end
  end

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
  end

  a_err_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(err_taken))
  else $error("two error events taken in one cycle");
`endif

endmodule
