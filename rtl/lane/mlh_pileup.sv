// =============================================================================
// mlh_pileup.sv : Coates pile-up correction, two bins a cycle
// =============================================================================

module mlh_pileup
  import mlh_pkg::*;
  import mlh_lane_pkg::*;
#(
    parameter int PIX_PER_BANK = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input row_cfg_t    [1:0]                   i_row_cfg,
    input zoom_pixel_t [1:0][PIX_PER_BANK-1:0] i_zoom,

    input  logic       i_valid,
    input  lane_item_t i_item,
    input  pix_ctx_t   i_ctx,
    output logic       o_ready,

    output logic       o_valid,
    output cbin_item_t o_item,
    output pix_ctx_t   o_ctx,
    input  logic       i_ready
);

  localparam int NB = BINS_PER_WORD;
  localparam int PIX_W = (PIX_PER_BANK > 1) ? $clog2(PIX_PER_BANK) : 1;  // local pixel bits in use
  localparam int SPAN_W = $clog2(DEAD_MAX + 1);
  localparam int LIVE_W = SEED_W + 5;
  localparam int PROD_W = BIN_W + 15;
  localparam int PQ_W = PROD_W + RECIP_Q_W;
  localparam int MAX_SPADS = 4;

  // stage of each step, counted from the input buffer
  localparam int ST_DEAD = 1;
  localparam int ST_RHO_P = ST_DEAD + RECIP_LAT + 1;
  localparam int ST_RHO = ST_RHO_P + 1;
  localparam int ST_SEED_P = ST_RHO + 1;
  localparam int ST_SIGMA = ST_SEED_P + 1;
  localparam int ST_LIVE = ST_SIGMA + 1;
  localparam int ST_PQ_P = ST_LIVE + RECIP_LAT + 1;
  localparam int ST_PQ = ST_PQ_P + 1;
  localparam int ST_OUT = ST_PQ + 1;

  typedef struct packed {
    lane_item_t item;
    pix_ctx_t   ctx;
  } in_entry_t;

  typedef struct packed {
    logic [NB-1:0][BIN_W-1:0]  raw;
    logic [NB-1:0][SEED_W-1:0] dead;
    logic [NB-1:0]             bin_ok;
    logic [LPIX_W-1:0]         lpix;
    logic [WIN_W-1:0]          window;
    logic [BIN_IDX_W-2:0]      word;
    logic                      first;
    logic                      last;
    logic                      pix_last;
    pass_ctx_t                 pass;
    pix_ctx_t                  ctx;
    logic                      no_denom;
    logic [15:0]               spads;     // D << G
    logic [SEED_W-1:0]         seed;
  } carry_t;

  // ---------------------------------------------------------------------------
  // Input buffer
  // ---------------------------------------------------------------------------
  logic            buf_full;
  logic            buf_empty;
  logic            buf_pop;
  in_entry_t       buf_head;
  logic      [1:0] buf_level;
  logic            enable;

  mlh_fifo #(
      .WIDTH($bits(in_entry_t)),
      .DEPTH(2)
  ) u_in_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_valid && o_ready),
      .i_data ({i_item, i_ctx}),
      .o_full (buf_full),
      .i_pop  (buf_pop),
      .o_data (buf_head),
      .o_empty(buf_empty),
      .o_level(buf_level)
  );

  assign o_ready = i_rst_n && !buf_full;

  // ---------------------------------------------------------------------------
  // Stall control
  // ---------------------------------------------------------------------------
  logic [ST_OUT:1] valid_r;

  assign enable  = !valid_r[ST_OUT] || i_ready;
  assign buf_pop = enable && !buf_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (enable) begin
      valid_r <= {valid_r[ST_OUT-1:1], buf_pop};
    end
  end

  // ---------------------------------------------------------------------------
  // Item configuration
  // ---------------------------------------------------------------------------
  lane_item_t               head;
  row_cfg_t                 cfg;
  zoom_pixel_t              zoom;
  logic                     fine;
  logic                     pixel_first;
  pix_ctx_t                 ctx_hold_r;
  pix_ctx_t                 ctx_now;
  logic        [SPAN_W-1:0] span;
  logic        [       2:0] spads_log2;

  assign head        = buf_head.item;
  assign cfg         = i_row_cfg[head.ctx.parity];
  assign zoom        = i_zoom[head.ctx.parity][head.lpix[PIX_W-1:0]];
  assign fine        = (head.ctx.pass == PASS_FINE);
  assign pixel_first = head.first && (!fine || head.window == '0);
  assign ctx_now     = pixel_first ? buf_head.ctx : ctx_hold_r;

  always_comb begin
    if (fine) begin
      span       = SPAN_W'(cfg.fine_dead_span);
      spads_log2 = cfg.fine_spads_log2;
    end else begin
      span       = (cfg.coarse_dead_span > COARSE_BINS_W'(DEAD_MAX)) ? SPAN_W'(DEAD_MAX)
                                                                      : SPAN_W'(cfg.coarse_dead_span);
      spads_log2 = cfg.coarse_spads_log2;
    end
    if (spads_log2 > 3'(MAX_SPADS)) begin
      spads_log2 = 3'(MAX_SPADS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_pop) begin
      ctx_hold_r <= ctx_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Dead-span sums
  // ---------------------------------------------------------------------------
  // history[k] holds the bin k places before the even bin of the head word.
  logic [   DEAD_MAX:1][ BIN_W-1:0] history_r;
  logic [   SEED_W-1:0]             running_r;
  logic [2**SPAN_W-1:0][ BIN_W-1:0] reach;  // zero above the history
  logic [       NB-1:0][ BIN_W-1:0] counts;
  logic [    BIN_W-1:0]             leave_even;
  logic [    BIN_W-1:0]             leave_odd;
  logic [   SEED_W-1:0]             running_now;
  logic [       NB-1:0][SEED_W-1:0] dead;
  logic [   SEED_W-1:0]             running_nxt;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      counts[b] = head.bin_ok[b] ? head.counts[b] : '0;
    end
    reach[0] = counts[0];
    for (int k = 1; k <= DEAD_MAX; k++) begin
      reach[k] = head.first ? '0 : history_r[k];
    end
    for (int k = DEAD_MAX + 1; k < 2 ** SPAN_W; k++) begin
      reach[k] = '0;
    end
    running_now = head.first ? '0 : running_r;
    if (span == '0) begin
      leave_even = '0;
      leave_odd  = '0;
    end else begin
      leave_even = reach[span];
      leave_odd  = reach[span-1'b1];
    end
    dead[0]     = running_now;
    dead[1]     = running_now + SEED_W'(counts[0]) - SEED_W'(leave_even);
    running_nxt = dead[1] + SEED_W'(counts[1]) - SEED_W'(leave_odd);
  end

  always_ff @(posedge i_clk) begin
    if (buf_pop) begin
      running_r    <= running_nxt;
      history_r[1] <= counts[1];
      history_r[2] <= counts[0];
      for (int k = 3; k <= DEAD_MAX; k++) begin
        history_r[k] <= reach[k-2];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Carried fields
  // ---------------------------------------------------------------------------
  carry_t [ST_OUT:ST_DEAD] carry_r;
  carry_t                  carry_in;

  always_comb begin
    carry_in          = '0;
    carry_in.raw      = counts;
    carry_in.dead     = dead;
    carry_in.bin_ok   = head.bin_ok;
    carry_in.lpix     = head.lpix;
    carry_in.window   = head.window;
    carry_in.word     = head.word;
    carry_in.first    = head.first;
    carry_in.last     = head.last;
    carry_in.pix_last = head.pix_last;
    carry_in.pass     = head.ctx;
    carry_in.ctx      = ctx_now;
    carry_in.no_denom = (ctx_now.denom == '0);
    carry_in.spads    = 16'(ctx_now.denom) << spads_log2;
    carry_in.seed     = fine ? zoom.windows[head.window].seed : '0;
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      carry_r[ST_DEAD] <= carry_in;
      for (int stage = ST_DEAD + 1; stage <= ST_OUT; stage++) begin
        carry_r[stage] <= carry_r[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Seed ratio, fine over coarse denominator
  // ---------------------------------------------------------------------------
  logic [  SHOTS_W-1:0] coarse_denom_r;
  logic [RECIP_Q_W-1:0] coarse_q;
  logic [RECIP_L_W-1:0] coarse_shift;

  always_ff @(posedge i_clk) begin
    if (enable) begin
      coarse_denom_r <= (zoom.coarse_denom == '0) ? SHOTS_W'(1) : zoom.coarse_denom;
    end
  end

  mlh_recip u_recip_coarse (
      .i_clk  (i_clk),
      .i_en   (enable),
      .i_x    (RECIP_X_W'(coarse_denom_r)),
      .o_q    (coarse_q),
      .o_shift(coarse_shift)
  );

  logic [   SHOTS_W+RECIP_Q_W-1:0] rho_prod_r;
  logic [           RECIP_L_W-1:0] rho_shift_r;
  logic [             RATIO_W-1:0] rho_r;
  logic [SHOTS_W+RECIP_Q_W+15-1:0] rho_wide;
  logic [           SEED_W+14-1:0] seed_low_r;
  logic [           SEED_W+13-1:0] seed_high_r;
  logic [      SEED_W+RATIO_W-1:0] seed_full;
  logic [      SEED_W+RATIO_W-1:0] seed_round;
  logic [             SIGMA_W-1:0] sigma_r;

  assign rho_wide   = (SHOTS_W + RECIP_Q_W + 15)'(rho_prod_r) << rho_shift_r;
  assign seed_full  = (SEED_W + RATIO_W)'(seed_low_r) + {seed_high_r, 14'd0};
  assign seed_round = seed_full + (SEED_W + RATIO_W)'(1 << (RATIO_FRAC_W - 1));

  always_ff @(posedge i_clk) begin
    if (enable) begin
      rho_prod_r  <= carry_r[ST_RHO_P-1].ctx.denom * coarse_q;
      rho_shift_r <= coarse_shift;

      // D x q >> (21 - l) is D / C in UQ11.16
      rho_r       <= rho_wide[21+RATIO_W-1:21];

      seed_low_r  <= carry_r[ST_SEED_P-1].seed * rho_r[13:0];
      seed_high_r <= carry_r[ST_SEED_P-1].seed * rho_r[RATIO_W-1:14];

      if (seed_round[SEED_W+RATIO_W-1:RATIO_FRAC_W+SIGMA_W] != '0) begin
        sigma_r <= '1;
      end else begin
        sigma_r <= seed_round[RATIO_FRAC_W+SIGMA_W-1:RATIO_FRAC_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Live count
  // ---------------------------------------------------------------------------
  carry_t                                  at_live;
  logic signed [LIVE_W-1:0]                live_full [NB];
  logic        [    NB-1:0][RECIP_X_W-1:0] live_r;
  logic        [    NB-1:0]                clamp_r;
  logic        [    NB-1:0][   PROD_W-1:0] product_r;

  assign at_live = carry_r[ST_LIVE-1];

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      live_full[b] = LIVE_W'(at_live.spads) - LIVE_W'(at_live.dead[b]) - LIVE_W'(sigma_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int b = 0; b < NB; b++) begin
        if (live_full[b] <= 0) begin
          live_r[b]  <= RECIP_X_W'(1);
          clamp_r[b] <= at_live.bin_ok[b] && !at_live.no_denom;
        end else begin
          live_r[b]  <= RECIP_X_W'(live_full[b]);
          clamp_r[b] <= 1'b0;
        end
        product_r[b] <= at_live.raw[b] * at_live.spads[14:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Correction, c = h x S x q >> (29 - l)
  // ---------------------------------------------------------------------------
  logic [NB-1:0][RECIP_Q_W-1:0] live_q;
  logic [NB-1:0][RECIP_L_W-1:0] live_shift;
  logic [NB-1:0][   PROD_W-1:0] product_d;
  logic [NB-1:0]                clamp_d;

  for (genvar b = 0; b < NB; b++) begin : g_bin
    mlh_recip u_recip_live (
        .i_clk  (i_clk),
        .i_en   (enable),
        .i_x    (live_r[b]),
        .o_q    (live_q[b]),
        .o_shift(live_shift[b])
    );
  end

  // product and clamp flag wait for the reciprocal
  logic [RECIP_LAT-1:0][NB-1:0][PROD_W-1:0] product_pipe_r;
  logic [RECIP_LAT-1:0][NB-1:0]             clamp_pipe_r;

  always_ff @(posedge i_clk) begin
    if (enable) begin
      product_pipe_r <= {product_pipe_r[RECIP_LAT-2:0], product_r};
      clamp_pipe_r   <= {clamp_pipe_r[RECIP_LAT-2:0], clamp_r};
    end
  end

  assign product_d = product_pipe_r[RECIP_LAT-1];
  assign clamp_d   = clamp_pipe_r[RECIP_LAT-1];

  logic [NB-1:0][PROD_W+12-1:0] pq_low_r;
  logic [NB-1:0][PROD_W+11-1:0] pq_high_r;
  logic [NB-1:0][RECIP_L_W-1:0] pq_shift_r;
  logic [NB-1:0]                pq_clamp_r;
  logic [NB-1:0][     PQ_W-1:0] pq_r;
  logic [NB-1:0][RECIP_L_W-1:0] out_shift_r;
  logic [NB-1:0]                out_clamp_r;
  logic [NB-1:0][  PQ_W+15-1:0] pq_wide;
  logic [NB-1:0][   CBIN_W-1:0] cbin_r;
  logic [NB-1:0]                clamp_out_r;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      pq_wide[b] = (PQ_W + 15)'(pq_r[b]) << out_shift_r[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int b = 0; b < NB; b++) begin
        pq_low_r[b]    <= product_d[b] * live_q[b][11:0];
        pq_high_r[b]   <= product_d[b] * live_q[b][RECIP_Q_W-1:12];
        pq_shift_r[b]  <= live_shift[b];
        pq_clamp_r[b]  <= clamp_d[b];

        pq_r[b]        <= PQ_W'(pq_low_r[b]) + {pq_high_r[b], 12'd0};
        out_shift_r[b] <= pq_shift_r[b];
        out_clamp_r[b] <= pq_clamp_r[b];

        if (!carry_r[ST_OUT-1].bin_ok[b] || carry_r[ST_OUT-1].no_denom) begin
          cbin_r[b] <= '0;
        end else if (pq_wide[b][PQ_W+15-1:29+CBIN_W] != '0) begin
          cbin_r[b] <= '1;
        end else begin
          cbin_r[b] <= pq_wide[b][29+CBIN_W-1:29];
        end
        clamp_out_r[b] <= out_clamp_r[b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  carry_t at_out;

  assign at_out  = carry_r[ST_OUT];
  assign o_valid = valid_r[ST_OUT];

  always_comb begin
    o_item            = '0;
    o_item.cbins      = cbin_r;
    o_item.bin_ok     = at_out.bin_ok;
    o_item.raw        = at_out.raw;
    o_item.dead       = at_out.dead;
    o_item.lpix       = at_out.lpix;
    o_item.window     = at_out.window;
    o_item.word       = at_out.word;
    o_item.first      = at_out.first;
    o_item.last       = at_out.last;
    o_item.pix_last   = at_out.pix_last;
    o_item.no_denom   = at_out.no_denom;
    o_item.live_clamp = |clamp_out_r;
    o_item.ctx        = at_out.pass;
    o_ctx             = at_out.ctx;
  end

  // fields that other stages use
  logic unused_bits;

  assign unused_bits = ^{cfg, zoom, at_live, at_out, rho_wide, seed_round, buf_level};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_push_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> o_ready)
    else $error("item pushed while not ready");
  a_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_item))
    else $error("output changed under backpressure");
  a_live_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[ST_LIVE] |-> live_r[0] != '0 && live_r[1] != '0)
    else $error("zero live count reached the reciprocal");
  // verilog_format: on
`endif

endmodule
