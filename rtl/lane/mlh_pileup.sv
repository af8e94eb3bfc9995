// =============================================================================
// mlh_pileup.sv : Coates pile-up correction, two bins a cycle
// =============================================================================

module mlh_pileup
  import mlh_pkg::*;
  import mlh_lane_pkg::*;
#(
    parameter int PIX_PER_BANK = 16,
    parameter int BANK         = 0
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
    input  logic       i_ready,

    // zero denominator event, one cycle
    output logic       o_err_valid,
    output err_event_t o_err
);

  localparam int NB = BINS_PER_WORD;
  localparam int PIX_W = (PIX_PER_BANK > 1) ? $clog2(PIX_PER_BANK) : 1;  // local pixel bits in use
  localparam int SPAN_W = $clog2(DEAD_MAX + 1);
  localparam int MAX_SPADS = 4;
  localparam int V_W = STAMP_W + 3;  // signed step of the dead-span start
  localparam int E_W = BIN_W + BIN_IDX_W + 1 + SEED_FRAC_W;  // seed, UQ22.8

  // pixel records in flight, at most five with eight items a pixel
  localparam int PIX_RECORDS = 8;
  localparam int RECORD_W = 3;

  // stage of each step, counted from the input buffer
  localparam int ST_DEAD = 1;
  localparam int ST_RHO_P = ST_DEAD + RECIP_LAT + 1;
  localparam int ST_RHO = ST_RHO_P + 1;
  localparam int ST_SEED_P = ST_RHO + 1;
  localparam int ST_SEED_S = ST_SEED_P + 1;
  localparam int ST_SIGMA = ST_SEED_S + 1;
  localparam int ST_LIVE = ST_SIGMA + 1;
  localparam int ST_PQ_P = ST_LIVE + RECIP_LAT + 1;
  localparam int ST_PQ = ST_PQ_P + 1;
  localparam int ST_OUT = ST_PQ + 1;

  // A filtered row takes FRAC_STAGES more for the neighbor fraction. An item
  // of an unfiltered row must not leave the buffer while a filtered one sits
  // in the first HOLD_STAGES, or it would reach the output first.
  localparam int FRAC_STAGES = 4;
  localparam int ST_END = ST_OUT + FRAC_STAGES;
  localparam int HOLD_STAGES = FRAC_STAGES;
  localparam int FINE_SPAN_W = FINE_BINS_W + 3;

  typedef struct packed {
    lane_item_t item;
    pix_ctx_t   ctx;
  } in_entry_t;

  // row settings in the form the lane uses
  typedef struct packed {
    logic [SPAN_W-1:0]        coarse_span;
    logic [SPAN_W-1:0]        fine_span;
    logic [2:0]               coarse_spads_log2;
    logic [2:0]               fine_spads_log2;
    logic [2:0]               shift_cs;           // coarse bin is 2^shift_cs steps
    logic [3:0]               word_shift;         // record word is 2^word_shift steps
    logic signed [V_W-1:0]    dead_steps;
    logic signed [V_W-1:0]    odd_dead_steps;     // dead span less one fine bin
    logic signed [V_W-1:0]    v_step;
    logic                     fine_whole;         // no fine dead span
    logic [1:0]               fine_width;
    logic                     coinc_en;
    logic                     coinc_two;          // two neighbors with a partner
    logic [COARSE_BINS_W-1:0] range_bins;         // B, 128 to 512
  } lane_set_t;

  // fields of one item, carried to the output
  typedef struct packed {
    logic [NB-1:0][BIN_W-1:0] raw;
    logic [NB-1:0]            bin_ok;
    logic [WIN_W-1:0]         window;
    logic [BIN_IDX_W-2:0]     word;
    logic                     first;
    logic                     last;
    logic                     pix_last;
    logic [1:0]               power;     // neighbor fraction power, 0 unfiltered
    logic [RECORD_W-1:0]      slot;      // pixel record
  } carry_t;

  // fields that are constant over a pixel, kept once a pixel
  typedef struct packed {
    logic [LPIX_W-1:0]      lpix;
    pass_ctx_t              pass;
    pix_ctx_t               ctx;
    logic                   no_denom;
    logic [15:0]            spads;     // D << G
    logic                   filtered;
    logic [PIX_TOTAL_W-1:0] reject;    // R, coarse reject total
  } pixel_rec_t;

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
  logic [ST_END:1] valid_r;
  logic [ST_END:1] filtered_r;
  logic            fetch_ok;
  logic            order_hold;
  logic            out_short;
  logic            out_long;
  logic            head_filtered;

  assign out_short  = valid_r[ST_OUT] && !filtered_r[ST_OUT];
  assign out_long   = valid_r[ST_END];
  assign order_hold = !head_filtered && |(valid_r[HOLD_STAGES:1] & filtered_r[HOLD_STAGES:1]);
  assign enable     = !(out_short || out_long) || i_ready;
  assign buf_pop    = enable && !buf_empty && fetch_ok && !order_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      filtered_r <= '0;
    end else if (enable) begin
      valid_r    <= {valid_r[ST_END-1:1], buf_pop};
      filtered_r <= {filtered_r[ST_END-1:1], head_filtered};
      valid_r[ST_OUT+1] <= valid_r[ST_OUT] && filtered_r[ST_OUT];
    end
  end

  // ---------------------------------------------------------------------------
  // Item configuration
  // ---------------------------------------------------------------------------
  lane_item_t               head;
  lane_set_t   [       1:0] set_r;
  lane_set_t                set;
  zoom_pixel_t              zoom;
  logic                     fine;
  logic                     pixel_first;
  logic        [SPAN_W-1:0] span;
  logic        [       2:0] spads_log2;

  assign head        = buf_head.item;
  assign set         = set_r[head.ctx.parity];
  assign zoom        = i_zoom[head.ctx.parity][head.lpix[PIX_W-1:0]];
  assign fine        = (head.ctx.pass == PASS_FINE);
  assign pixel_first = head.first && (!fine || head.window == '0);

  function automatic lane_set_t lane_set(
      input logic [COARSE_BINS_W-1:0] coarse_dead_span,
      input logic [FINE_BINS_W-1:0] fine_dead_span, input logic [SPADS_LOG_W-1:0] coarse_spads_log2,
      input logic [SPADS_LOG_W-1:0] fine_spads_log2, input logic [1:0] coarse_width,
      input logic [1:0] fine_width, input logic coinc_en, input logic [1:0] coinc_min,
      input logic [COARSE_BINS_W-1:0] coarse_bins);
    lane_set_t result;
    logic [3:0] fine_shift;
    fine_shift               = 4'(fine_width);
    result.coarse_span       = SPAN_W'(coarse_dead_span);
    result.fine_span         = SPAN_W'(fine_dead_span);
    result.coarse_spads_log2 = coarse_spads_log2;
    result.fine_spads_log2   = fine_spads_log2;
    result.shift_cs          = 3'd4 + 3'(coarse_width);
    result.word_shift        = 4'd5 + 4'(coarse_width);
    result.dead_steps        = V_W'(fine_dead_span) <<< fine_shift;
    result.odd_dead_steps    = result.dead_steps - (V_W'(1) <<< fine_shift);
    result.v_step            = V_W'(2) <<< fine_shift;
    result.fine_whole        = (fine_dead_span == '0);
    result.fine_width        = fine_width;
    result.coinc_en          = coinc_en;
    result.coinc_two         = (coinc_min >= 2'd2);
    result.range_bins        = coarse_bins;
    if (coarse_bins < COARSE_BINS_W'(COARSE_BINS_MIN)) begin
      result.range_bins = COARSE_BINS_W'(COARSE_BINS_MIN);
    end
    if (coarse_bins > COARSE_BINS_W'(COARSE_BINS_MAX)) begin
      result.range_bins = COARSE_BINS_W'(COARSE_BINS_MAX);
    end
    if (coarse_dead_span > COARSE_BINS_W'(DEAD_MAX)) begin
      result.coarse_span = SPAN_W'(DEAD_MAX);
    end
    if (coarse_spads_log2 > 3'(MAX_SPADS)) begin
      result.coarse_spads_log2 = 3'(MAX_SPADS);
    end
    if (fine_spads_log2 > 3'(MAX_SPADS)) begin
      result.fine_spads_log2 = 3'(MAX_SPADS);
    end
    return result;
  endfunction

  // The row settings are registered, because they come from the register
  // file across the block. A row set changes only at the start of its row,
  // long before the first item of that row reaches the lane.
  always_ff @(posedge i_clk) begin
    for (int parity = 0; parity < 2; parity++) begin
      set_r[parity] <= lane_set(
          i_row_cfg[parity].coarse_dead_span,
          i_row_cfg[parity].fine_dead_span,
          i_row_cfg[parity].coarse_spads_log2,
          i_row_cfg[parity].fine_spads_log2,
          i_row_cfg[parity].coarse_width,
          i_row_cfg[parity].fine_width,
          i_row_cfg[parity].coinc_en,
          i_row_cfg[parity].coinc_min,
          i_row_cfg[parity].coarse_bins
      );
    end
  end

  assign span       = fine ? set.fine_span : set.coarse_span;
  assign spads_log2 = fine ? set.fine_spads_log2 : set.coarse_spads_log2;

  // neighbor fraction power, once more at the row ends
  localparam int LAST_LPIX = PIX_PER_BANK - 1;

  logic       row_end;
  logic [1:0] head_power;

  assign row_end       = (BANK == 0 && head.lpix == '0)
                      || (BANK == NUM_BANKS - 1 && head.lpix == LPIX_W'(LAST_LPIX));
  assign head_filtered = set.coinc_en;
  assign head_power = !set.coinc_en ? 2'd0 : (set.coinc_two && !row_end) ? 2'd2 : 2'd1;

  // ---------------------------------------------------------------------------
  // Reciprocal of B
  // ---------------------------------------------------------------------------
  // One reciprocal serves both row parities on alternate cycles. B changes
  // only at a row start, long before the items of that row arrive. The
  // parity of each operand travels beside it and is not reset, so that a
  // reset in mid-pipeline never files a result under the other parity.
  logic                                bins_phase_r;
  logic [RECIP_LAT-1:0]                bins_phase_pipe_r;
  logic [RECIP_Q_W-1:0]                bins_q;
  logic [RECIP_L_W-1:0]                bins_shift;
  logic [          1:0][RECIP_Q_W-1:0] bins_q_r;
  logic [          1:0][RECIP_L_W-1:0] bins_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bins_phase_r <= 1'b0;
    end else begin
      bins_phase_r <= !bins_phase_r;
    end
  end

  always_ff @(posedge i_clk) begin
    bins_phase_pipe_r <= {bins_phase_pipe_r[RECIP_LAT-2:0], bins_phase_r};
  end

  mlh_recip u_recip_bins (
      .i_clk  (i_clk),
      .i_en   (1'b1),
      .i_x    (RECIP_X_W'(set_r[bins_phase_r].range_bins)),
      .o_q    (bins_q),
      .o_shift(bins_shift)
  );

  always_ff @(posedge i_clk) begin
    bins_q_r[bins_phase_pipe_r[RECIP_LAT-1]]     <= bins_q;
    bins_shift_r[bins_phase_pipe_r[RECIP_LAT-1]] <= bins_shift;
  end

  // ---------------------------------------------------------------------------
  // Dead-span sums
  // ---------------------------------------------------------------------------
  logic [NB-1:0][ BIN_W-1:0] counts;
  logic [NB-1:0][SEED_W-1:0] dead;

  mlh_pileup_dead u_dead (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_pop   (buf_pop),
      .i_first (head.first),
      .i_bin_ok(head.bin_ok),
      .i_counts(head.counts),
      .i_span  (span),
      .o_counts(counts),
      .o_dead  (dead)
  );

  // ---------------------------------------------------------------------------
  // Coarse record, seed fetch and seed pipeline
  // ---------------------------------------------------------------------------
  logic [NB-1:0][E_W-1:0] seed_now;

  mlh_pileup_seed #(
      .PIX_PER_BANK(PIX_PER_BANK)
  ) u_seed (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_en            (enable),
      .i_empty         (buf_empty),
      .i_head          (head),
      .i_zoom          (zoom),
      .i_fine          (fine),
      .i_counts        (counts),
      .i_pop           (buf_pop),
      .o_fetch_ok      (fetch_ok),
      .i_shift_cs      (set.shift_cs),
      .i_word_shift    (set.word_shift),
      .i_dead_steps    (set.dead_steps),
      .i_odd_dead_steps(set.odd_dead_steps),
      .i_v_step        (set.v_step),
      .i_fine_whole    (set.fine_whole),
      .o_seed          (seed_now)
  );

  // ---------------------------------------------------------------------------
  // Pixel records
  // ---------------------------------------------------------------------------
  // A record is written at the first item of a pixel and read by slot at the
  // stages that need it. The first items of two pixels are at least eight
  // items apart, so no record in use is overwritten.
  pixel_rec_t [PIX_RECORDS-1:0] pixel_r;
  pixel_rec_t                   pixel_in;
  logic       [   RECORD_W-1:0] slot_r;
  logic       [   RECORD_W-1:0] slot_now;

  assign slot_now = pixel_first ? slot_r + 1'b1 : slot_r;

  always_comb begin
    pixel_in          = '0;
    pixel_in.lpix     = head.lpix;
    pixel_in.pass     = head.ctx;
    pixel_in.ctx      = buf_head.ctx;
    pixel_in.no_denom = (buf_head.ctx.denom == '0);
    pixel_in.spads    = 16'(buf_head.ctx.denom) << spads_log2;
    pixel_in.filtered = set.coinc_en;
    if (set.coinc_en) begin
      pixel_in.reject = fine ? zoom.coarse_reject : buf_head.ctx.reject;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else if (buf_pop) begin
      slot_r <= slot_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_pop && pixel_first) begin
      pixel_r[slot_now] <= pixel_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Carried fields
  // ---------------------------------------------------------------------------
  carry_t [ST_END:ST_DEAD] carry_r;
  carry_t                  carry_in;

  always_comb begin
    carry_in          = '0;
    carry_in.raw      = counts;
    carry_in.bin_ok   = head.bin_ok;
    carry_in.window   = head.window;
    carry_in.word     = head.word;
    carry_in.first    = head.first;
    carry_in.last     = head.last;
    carry_in.pix_last = head.pix_last;
    carry_in.power    = head_power;
    carry_in.slot     = slot_now;
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      carry_r[ST_DEAD] <= carry_in;
      for (int stage = ST_DEAD + 1; stage <= ST_END; stage++) begin
        carry_r[stage] <= carry_r[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Seed ratio, live count and correction
  // ---------------------------------------------------------------------------
  logic       [     NB-1:0][CBIN_W-1:0] cbin_r;
  logic       [     NB-1:0]             clamp_out_r;
  logic       [     NB-1:0][CBIN_W-1:0] frac_cbin;
  logic       [     NB-1:0]             frac_clamp;
  logic       [     NB-1:0][PROB_W-1:0] prob_r;
  logic       [     NB-1:0]             cap_r;
  logic       [     NB-1:0][PROB_W-1:0] frac_prob;
  logic       [     NB-1:0]             frac_cap;
  pixel_rec_t                           rho_pixel;
  pixel_rec_t                           reject_pixel;
  logic       [SHOTS_W-1:0]             rho_denom;

  // A coarse item takes a ratio of one, so that its reject terms count as
  // they stand.
  assign rho_pixel    = pixel_r[carry_r[ST_RHO_P-1].slot];
  assign rho_denom    = (rho_pixel.pass.pass == PASS_FINE) ? rho_pixel.ctx.denom : SHOTS_W'(1);
  assign reject_pixel = pixel_r[carry_r[ST_DEAD].slot];

  mlh_pileup_live u_live (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_en           (enable),
      .i_fine         (fine),
      .i_coarse_denom (zoom.coarse_denom),
      .i_dead         (dead),
      .i_word         (head.word),
      .i_win_start    (zoom.windows[head.window].start),
      .i_win_valid    (zoom.windows[head.window].valid),
      .i_span         (span),
      .i_fine_steps   (FINE_SPAN_W'(set.dead_steps)),
      .i_fine_width   (set.fine_width),
      .i_shift_cs     (set.shift_cs),
      .i_reject_en    (reject_pixel.filtered),
      .i_reject_total (reject_pixel.reject),
      .i_bins_q       (bins_q_r[reject_pixel.pass.parity]),
      .i_bins_shift   (bins_shift_r[reject_pixel.pass.parity]),
      .i_seed         (seed_now),
      .i_rho_denom    (rho_denom),
      .i_live_valid   (valid_r[ST_LIVE]),
      .i_live_bin_ok  (carry_r[ST_LIVE-1].bin_ok),
      .i_live_no_denom(pixel_r[carry_r[ST_LIVE-1].slot].no_denom),
      .i_live_spads   (pixel_r[carry_r[ST_LIVE-1].slot].spads),
      .i_product_spads(pixel_r[carry_r[ST_PQ_P-3].slot].spads),
      .i_product_raw  (carry_r[ST_PQ_P-2].raw),
      .i_prob_raw     (carry_r[ST_PQ_P-1].raw),
      .i_out_bin_ok   (carry_r[ST_OUT-1].bin_ok),
      .i_out_no_denom (pixel_r[carry_r[ST_OUT-1].slot].no_denom),
      .i_out_power    (carry_r[ST_OUT].power),
      .o_cbins        (cbin_r),
      .o_clamp        (clamp_out_r),
      .o_prob         (prob_r),
      .o_cap          (cap_r),
      .o_frac_cbins   (frac_cbin),
      .o_frac_clamp   (frac_clamp),
      .o_frac_prob    (frac_prob),
      .o_frac_cap     (frac_cap)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  carry_t     at_out;
  pixel_rec_t out_pixel;

  assign at_out    = out_long ? carry_r[ST_END] : carry_r[ST_OUT];
  assign out_pixel = pixel_r[at_out.slot];
  assign o_valid   = out_short || out_long;

  always_comb begin
    o_item            = '0;
    o_item.cbins      = out_long ? frac_cbin : cbin_r;
    o_item.bin_ok     = at_out.bin_ok;
    o_item.raw        = at_out.raw;
    o_item.lpix       = out_pixel.lpix;
    o_item.window     = at_out.window;
    o_item.word       = at_out.word;
    o_item.first      = at_out.first;
    o_item.last       = at_out.last;
    o_item.pix_last   = at_out.pix_last;
    o_item.no_denom   = out_pixel.no_denom;
    o_item.live_clamp = out_long ? |frac_clamp : |clamp_out_r;
    o_item.prob       = out_long ? frac_prob : prob_r;
    o_item.cap        = out_long ? frac_cap : cap_r;
    o_item.ctx        = out_pixel.pass;
    o_ctx             = out_pixel.ctx;
  end

  // ---------------------------------------------------------------------------
  // Zero denominator event
  // ---------------------------------------------------------------------------
  logic       err_valid_r;
  err_event_t err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= buf_pop && pixel_first && (buf_head.ctx.denom == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_pop && pixel_first) begin
      err_r          <= '0;
      err_r.source   <= ERR_SRC_LANE;
      err_r.code     <= 8'd1;
      err_r.parity   <= head.ctx.parity;
      err_r.pixel_ok <= 1'b1;
      err_r.pixel    <= PIXEL_W'({head.lpix, BANK_W'(BANK)});
      err_r.unit     <= 8'(BANK);
      err_r.info     <= 32'(fine);
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // fields that other stages use
  logic unused_bits;

  assign unused_bits = ^{i_row_cfg, set, zoom, at_out, out_pixel, buf_level, rho_pixel, reject_pixel};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // the item at the output leaves in the cycle of the write
  logic slot_busy;

  always_comb begin
    slot_busy = 1'b0;
    for (int stage = ST_DEAD; stage < ST_END; stage++) begin
      if (valid_r[stage] && carry_r[stage].slot == slot_now) begin
        slot_busy = 1'b1;
      end
    end
  end

  // operand of the reciprocal held for each parity, to check it against B
  logic [RECIP_LAT-1:0][COARSE_BINS_W-1:0] bins_operand_pipe;
  logic [          1:0][COARSE_BINS_W-1:0] bins_operand_r;

  always_ff @(posedge i_clk) begin
    bins_operand_pipe <= {bins_operand_pipe[RECIP_LAT-2:0], set_r[bins_phase_r].range_bins};
    bins_operand_r[bins_phase_pipe_r[RECIP_LAT-1]] <= bins_operand_pipe[RECIP_LAT-1];
  end

  // verilog_format: off
  a_bins_settled : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[ST_DEAD] && reject_pixel.filtered |->
      bins_operand_r[reject_pixel.pass.parity] == set_r[reject_pixel.pass.parity].range_bins)
    else $error("filtered item taken before the reciprocal of coarse_bins settled");
  a_push_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> o_ready)
    else $error("item pushed while not ready");
  // A reset released at a clock edge leaves the attempt of that edge enabled,
  // so the antecedent takes i_rst_n to keep the state from before reset out.
  a_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_valid && !i_ready |=> o_valid && $stable(o_item))
    else $error("output changed under backpressure");
  a_slot_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_pop && pixel_first |-> !slot_busy)
    else $error("pixel record overwritten while an item of its pixel is in flight");
  a_one_exit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(out_short && out_long))
    else $error("unfiltered and filtered items reached the output together");
  a_prob_unused : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> ((~o_item.bin_ok | {NB{o_item.no_denom}}) & o_item.cap) == '0
                && (o_item.bin_ok[0] && !o_item.no_denom || o_item.prob[0] == '0)
                && (o_item.bin_ok[1] && !o_item.no_denom || o_item.prob[1] == '0))
    else $error("probability or cap on an unused bin or a pixel of no denominator");
  a_prob_cap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_item.prob[0] != PROB_W'(PROB_MAX) || o_item.cap[0])
                && (o_item.prob[1] != PROB_W'(PROB_MAX) || o_item.cap[1]))
    else $error("saturated probability without the cap");
  a_long_filtered : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[ST_END] |-> filtered_r[ST_END] && carry_r[ST_END].power != 2'd0)
    else $error("unfiltered item in the neighbor fraction stages");
  // verilog_format: on
`endif

endmodule
