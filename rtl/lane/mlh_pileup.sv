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
  localparam int LIVE_W = SEED_W + 5;
  localparam int PROD_W = BIN_W + 15;
  localparam int PQ_W = PROD_W + RECIP_Q_W;
  localparam int MAX_SPADS = 4;

  // coarse record, {P_2m, g_2m} a word
  localparam int PREFIX_W = BIN_W + BIN_IDX_W;
  localparam int REC_W = PREFIX_W + BIN_W;
  localparam int REC_WORD_W = BIN_IDX_W - 1;
  localparam int REC_DEPTH = PIX_PER_BANK * COARSE_WORDS;
  localparam int REC_ADDR_W = $clog2(REC_DEPTH);
  localparam int RAM_DEPTH = (REC_DEPTH > 2048) ? 2048 : REC_DEPTH;
  localparam int NUM_RAMS = REC_DEPTH / RAM_DEPTH;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int SEL_W = (NUM_RAMS > 1) ? $clog2(NUM_RAMS) : 1;
  localparam int V_W = STAMP_W + 3;  // signed step of the dead-span start
  localparam int R_W = 7;  // step inside a coarse bin
  localparam int E_W = PREFIX_W + 1;
  localparam int KEEP_W = 16;  // dead-span sum as carried to the live count

  // pixel records in flight, at most five with eight items a pixel
  localparam int PIX_RECORDS = 8;
  localparam int RECORD_W = 3;

  // stage of each step, counted from the input buffer
  localparam int ST_DEAD = 1;
  localparam int ST_SEED = 4;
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

  // row settings in the form the lane uses
  typedef struct packed {
    logic [SPAN_W-1:0]     coarse_span;
    logic [SPAN_W-1:0]     fine_span;
    logic [2:0]            coarse_spads_log2;
    logic [2:0]            fine_spads_log2;
    logic [2:0]            shift_cs;           // coarse bin is 2^shift_cs steps
    logic [3:0]            word_shift;         // record word is 2^word_shift steps
    logic signed [V_W-1:0] dead_steps;
    logic signed [V_W-1:0] odd_dead_steps;     // dead span less one fine bin
    logic signed [V_W-1:0] v_step;
    logic                  fine_whole;         // no fine dead span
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
    logic [RECORD_W-1:0]      slot;      // pixel record
  } carry_t;

  // fields that are constant over a pixel, kept once a pixel
  typedef struct packed {
    logic [LPIX_W-1:0] lpix;
    pass_ctx_t         pass;
    pix_ctx_t          ctx;
    logic              no_denom;
    logic [15:0]       spads;     // D << G
  } pixel_rec_t;

  // record word and one bin seen through two words
  typedef struct packed {
    logic [PREFIX_W-1:0] prefix;
    logic [BIN_W-1:0]    count;
  } rec_word_t;

  typedef struct packed {
    logic [1:0]     pick;  // bin 2m + pick of the word pair
    logic [R_W-1:0] step;
  } bin_pos_t;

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

  logic            fetch_ok;

  assign enable  = !valid_r[ST_OUT] || i_ready;
  assign buf_pop = enable && !buf_empty && fetch_ok;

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
      input logic [1:0] fine_width);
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
          i_row_cfg[parity].fine_width
      );
    end
  end

  assign span       = fine ? set.fine_span : set.coarse_span;
  assign spads_log2 = fine ? set.fine_spads_log2 : set.coarse_spads_log2;

  // ---------------------------------------------------------------------------
  // Dead-span sums
  // ---------------------------------------------------------------------------
  // history[k] holds the bin k places before the even bin of the head word.
  // Inside a block the bins that leave the span are picked by the span of
  // the block, registered at its first item, so that the wide select does
  // not wait for the head of the buffer. A first item sees an empty history.
  logic [   DEAD_MAX:1][ BIN_W-1:0] history_r;
  logic [   SEED_W-1:0]             running_r;
  logic [   SPAN_W-1:0]             block_span_r;
  logic [2**SPAN_W-1:0][ BIN_W-1:0] reach;  // zero above the history
  logic [2**SPAN_W-1:0][ BIN_W-1:0] held;  // history, zero above it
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
    held[0]  = '0;
    for (int k = 1; k <= DEAD_MAX; k++) begin
      reach[k] = head.first ? '0 : history_r[k];
      held[k]  = history_r[k];
    end
    for (int k = DEAD_MAX + 1; k < 2 ** SPAN_W; k++) begin
      reach[k] = '0;
      held[k]  = '0;
    end
    running_now = head.first ? '0 : running_r;
    if (head.first) begin
      leave_even = '0;
      leave_odd  = (span == SPAN_W'(1)) ? counts[0] : '0;
    end else if (block_span_r == '0) begin
      leave_even = '0;
      leave_odd  = '0;
    end else begin
      leave_even = held[block_span_r];
      leave_odd  = (block_span_r == SPAN_W'(1)) ? counts[0] : held[block_span_r-1'b1];
    end
    dead[0]     = running_now;
    dead[1]     = running_now + SEED_W'(counts[0]) - SEED_W'(leave_even);
    running_nxt = dead[1] + SEED_W'(counts[1]) - SEED_W'(leave_odd);
  end

  always_ff @(posedge i_clk) begin
    if (buf_pop && head.first) begin
      block_span_r <= span;
    end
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
  // Coarse record
  // ---------------------------------------------------------------------------
  // A coarse pass writes one word an item and a fine pass reads at most one
  // word a cycle, so the single port never sees both.
  logic      [  PREFIX_W-1:0]            prefix_r;
  logic      [  PREFIX_W-1:0]            prefix_now;
  logic                                  rec_write;
  logic                                  rec_read;
  logic      [REC_ADDR_W-1:0]            rec_write_addr;
  logic      [REC_ADDR_W-1:0]            rec_read_addr;
  logic      [REC_ADDR_W-1:0]            rec_addr;
  rec_word_t                             rec_wdata;
  rec_word_t                             rec_rdata;
  logic      [  NUM_RAMS-1:0]            ram_en;
  logic      [  NUM_RAMS-1:0][REC_W-1:0] ram_rdata;
  logic      [     SEL_W-1:0]            ram_sel_r;

  assign prefix_now     = head.first ? '0 : prefix_r;
  assign rec_write      = buf_pop && !fine;
  assign rec_write_addr = {head.lpix[PIX_W-1:0], head.word};
  assign rec_wdata      = '{prefix: prefix_now, count: counts[0]};
  assign rec_addr       = rec_write ? rec_write_addr : rec_read_addr;

  always_ff @(posedge i_clk) begin
    if (rec_write) begin
      prefix_r <= prefix_now + PREFIX_W'(counts[0]) + PREFIX_W'(counts[1]);
    end
  end

  for (genvar ram = 0; ram < NUM_RAMS; ram++) begin : g_rec_ram
    if (NUM_RAMS > 1) begin : g_sel
      assign ram_en[ram] = (rec_write || rec_read)
                         && (rec_addr[REC_ADDR_W-1:RAM_ADDR_W] == SEL_W'(ram));
    end else begin : g_one
      assign ram_en[ram] = rec_write || rec_read;
    end

    mlh_sp_ram #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(REC_W)
    ) u_rec_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[ram]),
        .i_we   (rec_write),
        .i_addr (rec_addr[RAM_ADDR_W-1:0]),
        .i_wdata(rec_wdata),
        .o_rdata(ram_rdata[ram])
    );
  end

  always_ff @(posedge i_clk) begin
    if (rec_read) begin
      ram_sel_r <= (NUM_RAMS > 1) ? SEL_W'(rec_read_addr >> RAM_ADDR_W) : '0;
    end
  end

  if (NUM_RAMS > 1) begin : g_read_sel
    assign rec_rdata = ram_rdata[ram_sel_r];
  end else begin : g_read_one
    assign rec_rdata = ram_rdata[0];
  end

  // ---------------------------------------------------------------------------
  // Seed fetch
  // ---------------------------------------------------------------------------
  // The first item of a used window waits at the head while five record
  // words are read: two around the window start for Q(s) and three from the
  // word under u_0. Later items move the three-word cache by at most one word
  // every two items, and the word that enters it is read at the pop.
  typedef enum logic [2:0] {
    LOAD_NONE,
    LOAD_S0,
    LOAD_S1,
    LOAD_C0,
    LOAD_C1,
    LOAD_C2
  } load_e;

  logic        [           2:0] shift_cs;  // coarse bin is 2^shift_cs steps
  logic        [           3:0] word_shift;  // record word is 2^word_shift steps
  logic        [   STAMP_W-1:0] u_first;
  logic        [   STAMP_W-1:0] win_start;
  logic                         win_valid;
  logic                         win_head;
  logic signed [       V_W-1:0] dead_steps;
  logic signed [       V_W-1:0] v_first;
  logic signed [       V_W-1:0] v_step;
  logic        [REC_WORD_W-1:0] word_start;

  logic                         prime_busy_r;
  logic                         prime_done_r;
  logic        [           2:0] prime_step_r;
  load_e                        load_r;
  logic        [   STAMP_W-1:0] s_r;
  logic                         zero_r;
  logic signed [       V_W-1:0] v_even_r;
  logic signed [       V_W-1:0] v_odd_r;
  logic        [REC_WORD_W-1:0] m_first_r;
  logic        [REC_WORD_W-1:0] m_start_r;
  logic        [REC_WORD_W-1:0] m_cache_r;
  rec_word_t   [           2:0] cache_r;
  rec_word_t   [           1:0] start_word_r;

  logic        [   STAMP_W-1:0] u_even;
  logic        [   STAMP_W-1:0] u_odd;
  logic        [REC_WORD_W-1:0] m_low;
  logic                         cache_shift;
  bin_pos_t    [        NB-1:0] pos_now;
  rec_word_t   [           1:0] pair_now;

  assign shift_cs   = set.shift_cs;
  assign word_shift = set.word_shift;
  assign win_start  = zoom.windows[head.window].start;
  assign win_valid  = zoom.windows[head.window].valid;
  assign win_head   = !buf_empty && fine && head.first;
  assign dead_steps = set.dead_steps;
  assign v_first    = $signed({3'd0, win_start}) - dead_steps;
  assign v_step     = set.v_step;
  assign word_start = REC_WORD_W'(win_start >> word_shift);

  // the head may leave unless it is a used window still being primed
  assign fetch_ok   = !win_head || !win_valid || prime_done_r;

  // dead-span start of a bin, clipped to [0, s], or 0 with the whole window
  function automatic logic [STAMP_W-1:0] clip_start(
      input logic signed [V_W-1:0] v, input logic [STAMP_W-1:0] start, input logic whole);
    if (whole || v < 0) return '0;
    if (v > $signed({3'd0, start})) return start;
    return STAMP_W'(v);
  endfunction

  // P_k and g_k of bin k = 2m + pick, seen from words m and m + 1
  function automatic logic [PREFIX_W+BIN_W-1:0] bin_of(input rec_word_t low, input rec_word_t high,
                                                       input logic [1:0] pick);
    logic [PREFIX_W-1:0] base;
    logic [   BIN_W-1:0] count;
    case (pick)
      2'd0: begin
        base  = low.prefix;
        count = low.count;
      end
      2'd1: begin
        base  = low.prefix + PREFIX_W'(low.count);
        count = BIN_W'(high.prefix - base);
      end
      default: begin
        base  = high.prefix;
        count = high.count;
      end
    endcase
    return {base, count};
  endfunction

  // share (g_k x r) >> cs of the bin under the step
  function automatic logic [BIN_W-1:0] share_of(input logic [BIN_W-1:0] count,
                                                input logic [R_W-1:0] step, input logic [2:0] cs);
    logic [BIN_W+R_W-1:0] product;
    product = (BIN_W + R_W)'(count) * (BIN_W + R_W)'(step);
    return (step == '0) ? '0 : BIN_W'(product >> cs);
  endfunction

  function automatic bin_pos_t position(input logic [STAMP_W-1:0] u, input logic [REC_WORD_W-1:0] m,
                                        input logic [2:0] cs);
    logic [STAMP_W-1:0] k;
    bin_pos_t pos;
    k        = u >> cs;
    pos.pick = 2'(k - (STAMP_W'(m) << 1));
    pos.step = R_W'(u - (k << cs));
    return pos;
  endfunction

  assign u_even      = clip_start(v_even_r, s_r, set.fine_whole);
  assign u_odd       = clip_start(v_odd_r, s_r, set.fine_whole);
  assign m_low       = REC_WORD_W'(u_even >> word_shift);
  assign u_first     = clip_start(v_even_r, s_r, set.fine_whole);
  assign cache_shift = buf_pop && fine && !zero_r && !head.first && (m_low != m_cache_r);
  assign pair_now    = cache_shift ? cache_r[2:1] : cache_r[1:0];
  assign pos_now[0]  = position(u_even, m_low, shift_cs);
  assign pos_now[1]  = position(u_odd, m_low, shift_cs);

  // priming steps: 1 read s0, 2 read s1, 3 read c0, 4 read c1, 5 read c2,
  // 6 last word in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prime_busy_r <= 1'b0;
      prime_done_r <= 1'b0;
      prime_step_r <= '0;
    end else begin
      if (buf_pop) begin
        prime_busy_r <= 1'b0;
        prime_done_r <= 1'b0;
        prime_step_r <= '0;
      end else if (win_head && win_valid && !prime_busy_r && !prime_done_r) begin
        prime_busy_r <= 1'b1;
        prime_step_r <= 3'd1;
      end else if (prime_busy_r) begin
        prime_step_r <= prime_step_r + 1'b1;
        if (prime_step_r == 3'd5) begin
          prime_busy_r <= 1'b0;
          prime_done_r <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    rec_read      = 1'b0;
    rec_read_addr = {head.lpix[PIX_W-1:0], word_start};
    if (win_head && win_valid && !prime_busy_r && !prime_done_r) begin
      rec_read = 1'b1;
    end else if (prime_busy_r) begin
      rec_read = 1'b1;
      case (prime_step_r)
        3'd1:    rec_read_addr = {head.lpix[PIX_W-1:0], m_start_r + 1'b1};
        3'd2:    rec_read_addr = {head.lpix[PIX_W-1:0], m_first_r};
        3'd3:    rec_read_addr = {head.lpix[PIX_W-1:0], m_first_r + REC_WORD_W'(1)};
        3'd4:    rec_read_addr = {head.lpix[PIX_W-1:0], m_first_r + REC_WORD_W'(2)};
        default: rec_read = 1'b0;
      endcase
    end else if (cache_shift) begin
      rec_read      = 1'b1;
      rec_read_addr = {head.lpix[PIX_W-1:0], m_cache_r + REC_WORD_W'(3)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= LOAD_NONE;
    end else if (win_head && win_valid && !prime_busy_r && !prime_done_r) begin
      load_r <= LOAD_S0;
    end else if (prime_busy_r) begin
      case (prime_step_r)
        3'd1:    load_r <= LOAD_S1;
        3'd2:    load_r <= LOAD_C0;
        3'd3:    load_r <= LOAD_C1;
        3'd4:    load_r <= LOAD_C2;
        default: load_r <= LOAD_NONE;
      endcase
    end else if (cache_shift) begin
      load_r <= LOAD_C2;
    end else begin
      load_r <= LOAD_NONE;
    end
  end

  // window registers and cache
  always_ff @(posedge i_clk) begin
    if (win_head && !prime_busy_r && !prime_done_r) begin
      s_r       <= win_start;
      m_start_r <= word_start;
      v_even_r  <= v_first;
      v_odd_r   <= $signed({3'd0, win_start}) - set.odd_dead_steps;
    end
    if (prime_busy_r && prime_step_r == 3'd1) begin
      m_first_r <= REC_WORD_W'(u_first >> word_shift);
      m_cache_r <= REC_WORD_W'(u_first >> word_shift);
    end
    if (buf_pop) begin
      zero_r   <= !fine || (head.first ? !win_valid : zero_r);
      v_even_r <= v_even_r + v_step;
      v_odd_r  <= v_odd_r + v_step;
    end
    if (cache_shift) begin
      m_cache_r  <= m_cache_r + 1'b1;
      cache_r[0] <= cache_r[1];
      cache_r[1] <= cache_r[2];
    end
    case (load_r)
      LOAD_S0: start_word_r[0] <= rec_rdata;
      LOAD_S1: start_word_r[1] <= rec_rdata;
      LOAD_C0: cache_r[0] <= rec_rdata;
      LOAD_C1: cache_r[1] <= rec_rdata;
      LOAD_C2: cache_r[2] <= rec_rdata;
      default: ;
    endcase
  end

  // Q(s) of the window, ready three cycles after its second word
  bin_pos_t                start_pos_r;
  logic     [PREFIX_W-1:0] start_base_r;
  logic     [   BIN_W-1:0] start_count_r;
  logic     [     R_W-1:0] start_step_r;
  logic     [PREFIX_W-1:0] start_base_2_r;
  logic     [   BIN_W-1:0] start_share_r;
  logic     [     E_W-1:0] start_q_r;

  always_ff @(posedge i_clk) begin
    start_pos_r                   <= position(s_r, m_start_r, shift_cs);
    {start_base_r, start_count_r} <= bin_of(start_word_r[0], start_word_r[1], start_pos_r.pick);
    start_step_r                  <= start_pos_r.step;
    start_base_2_r                <= start_base_r;
    start_share_r                 <= share_of(start_count_r, start_step_r, shift_cs);
    start_q_r                     <= E_W'(start_base_2_r) + E_W'(start_share_r);
  end

  // ---------------------------------------------------------------------------
  // Seed pipeline, e = Q(s) - Q(u) a bin
  // ---------------------------------------------------------------------------
  rec_word_t [   1:0]               sd_pair_r;
  bin_pos_t  [NB-1:0]               sd_pos_r;
  logic      [   2:0]               sd_cs_r;
  logic      [   2:0]               sd_cs_2_r;
  logic      [   2:0]               sd_zero_r;
  logic      [   2:0][     E_W-1:0] sd_q_start_r;
  logic      [NB-1:0][PREFIX_W-1:0] sd_base_r;
  logic      [NB-1:0][   BIN_W-1:0] sd_count_r;
  logic      [NB-1:0][     R_W-1:0] sd_step_r;
  logic      [NB-1:0][PREFIX_W-1:0] sd_base_2_r;
  logic      [NB-1:0][   BIN_W-1:0] sd_share_r;
  logic      [NB-1:0][     E_W-1:0] seed_now;

  always_ff @(posedge i_clk) begin
    if (enable) begin
      sd_pair_r         <= pair_now;
      sd_pos_r          <= pos_now;
      sd_cs_r           <= shift_cs;
      sd_cs_2_r         <= sd_cs_r;
      sd_zero_r[0]      <= !fine || (head.first ? !win_valid : zero_r);
      sd_q_start_r[0]   <= start_q_r;
      sd_zero_r[2:1]    <= sd_zero_r[1:0];
      sd_q_start_r[2:1] <= sd_q_start_r[1:0];

      for (int b = 0; b < NB; b++) begin
        {sd_base_r[b], sd_count_r[b]} <= bin_of(sd_pair_r[0], sd_pair_r[1], sd_pos_r[b].pick);
        sd_step_r[b] <= sd_pos_r[b].step;
        sd_base_2_r[b] <= sd_base_r[b];
        sd_share_r[b] <= share_of(sd_count_r[b], sd_step_r[b], sd_cs_2_r);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      seed_now[b] = sd_zero_r[2] ? '0
                  : sd_q_start_r[2] - E_W'(sd_base_2_r[b]) - E_W'(sd_share_r[b]);
    end
  end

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
  // A dead-span sum past the largest S clamps the live count whatever its
  // value, so the sum is carried saturated to KEEP_W bits.
  carry_t [     ST_OUT:ST_DEAD]                         carry_r;
  carry_t                                               carry_in;
  logic   [  ST_LIVE-1:ST_DEAD][    NB-1:0][KEEP_W-1:0] dead_r;
  logic   [ST_SEED_P-1:ST_SEED][    NB-1:0][   E_W-1:0] seed_r;
  logic   [             NB-1:0][KEEP_W-1:0]             dead_keep;

  always_comb begin
    carry_in          = '0;
    carry_in.raw      = counts;
    carry_in.bin_ok   = head.bin_ok;
    carry_in.window   = head.window;
    carry_in.word     = head.word;
    carry_in.first    = head.first;
    carry_in.last     = head.last;
    carry_in.pix_last = head.pix_last;
    carry_in.slot     = slot_now;
    for (int b = 0; b < NB; b++) begin
      dead_keep[b] = (dead[b] > SEED_W'({KEEP_W{1'b1}})) ? '1 : KEEP_W'(dead[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      carry_r[ST_DEAD] <= carry_in;
      dead_r[ST_DEAD]  <= dead_keep;
      for (int stage = ST_DEAD + 1; stage <= ST_OUT; stage++) begin
        carry_r[stage] <= carry_r[stage-1];
      end
      for (int stage = ST_DEAD + 1; stage < ST_LIVE; stage++) begin
        dead_r[stage] <= dead_r[stage-1];
      end
      seed_r[ST_SEED] <= seed_now;
      for (int stage = ST_SEED + 1; stage < ST_SEED_P; stage++) begin
        seed_r[stage] <= seed_r[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Seed ratio, fine over coarse denominator
  // ---------------------------------------------------------------------------
  logic [  SHOTS_W-1:0] coarse_denom_r;
  logic [RECIP_Q_W-1:0] coarse_q;
  logic [RECIP_L_W-1:0] coarse_shift;

  // The zoom entry of a row is unwritten until its zoom decision, so a coarse
  // item takes a denominator of one. Its seeds are zero, but an unknown
  // denominator would still reach the seed products at gate level.
  always_ff @(posedge i_clk) begin
    if (enable) begin
      coarse_denom_r <= (!fine || zoom.coarse_denom == '0) ? SHOTS_W'(1) : zoom.coarse_denom;
    end
  end

  mlh_recip u_recip_coarse (
      .i_clk  (i_clk),
      .i_en   (enable),
      .i_x    (RECIP_X_W'(coarse_denom_r)),
      .o_q    (coarse_q),
      .o_shift(coarse_shift)
  );

  logic [   SHOTS_W+RECIP_Q_W-1:0]                  rho_prod_r;
  logic [           RECIP_L_W-1:0]                  rho_shift_r;
  logic [             RATIO_W-1:0]                  rho_r;
  logic [SHOTS_W+RECIP_Q_W+15-1:0]                  rho_wide;
  logic [                  NB-1:0][     E_W+14-1:0] seed_low_r;
  logic [                  NB-1:0][     E_W+13-1:0] seed_high_r;
  logic [                  NB-1:0][E_W+RATIO_W-1:0] seed_round;
  logic [                  NB-1:0][    SIGMA_W-1:0] sigma_r;

  assign rho_wide = (SHOTS_W + RECIP_Q_W + 15)'(rho_prod_r) << rho_shift_r;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      seed_round[b] = (E_W + RATIO_W)'(seed_low_r[b]) + {seed_high_r[b], 14'd0}
                    + (E_W + RATIO_W)'(1 << (RATIO_FRAC_W - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      rho_prod_r  <= pixel_r[carry_r[ST_RHO_P-1].slot].ctx.denom * coarse_q;
      rho_shift_r <= coarse_shift;

      // D x q >> (21 - l) is D / C in UQ11.16
      rho_r       <= rho_wide[21+RATIO_W-1:21];

      for (int b = 0; b < NB; b++) begin
        seed_low_r[b]  <= seed_r[ST_SEED_P-1][b] * rho_r[13:0];
        seed_high_r[b] <= seed_r[ST_SEED_P-1][b] * rho_r[RATIO_W-1:14];

        if (seed_round[b][E_W+RATIO_W-1:RATIO_FRAC_W+SIGMA_W] != '0) begin
          sigma_r[b] <= '1;
        end else begin
          sigma_r[b] <= seed_round[b][RATIO_FRAC_W+SIGMA_W-1:RATIO_FRAC_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Live count
  // ---------------------------------------------------------------------------
  carry_t                                  at_live;
  pixel_rec_t                              live_pixel;
  logic signed [LIVE_W-1:0]                live_full  [NB];
  logic        [    NB-1:0][RECIP_X_W-1:0] live_r;
  logic        [    NB-1:0]                clamp_r;

  assign at_live    = carry_r[ST_LIVE-1];
  assign live_pixel = pixel_r[at_live.slot];

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      live_full[b] = LIVE_W'(live_pixel.spads) - LIVE_W'(dead_r[ST_LIVE-1][b]) - LIVE_W'(sigma_r[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable) begin
      for (int b = 0; b < NB; b++) begin
        if (live_full[b] <= 0) begin
          live_r[b]  <= RECIP_X_W'(1);
          clamp_r[b] <= at_live.bin_ok[b] && !live_pixel.no_denom;
        end else begin
          live_r[b]  <= RECIP_X_W'(live_full[b]);
          clamp_r[b] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Correction, c = h x S x q >> (29 - l)
  // ---------------------------------------------------------------------------
  logic [NB-1:0][RECIP_Q_W-1:0] live_q;
  logic [NB-1:0][RECIP_L_W-1:0] live_shift;
  logic [NB-1:0][   PROD_W-1:0] product_r;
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

  // The clamp flag waits for the reciprocal. The product h x S is formed
  // from the carried bin in the stage before it is used, and S is read from
  // the pixel record one stage earlier, to keep the record select out of the
  // multiply.
  logic   [RECIP_LAT-1:0][NB-1:0] clamp_pipe_r;
  carry_t                         at_product;
  logic   [         15:0]         product_spads_r;

  assign at_product = carry_r[ST_PQ_P-2];

  always_ff @(posedge i_clk) begin
    if (enable) begin
      clamp_pipe_r    <= {clamp_pipe_r[RECIP_LAT-2:0], clamp_r};
      product_spads_r <= pixel_r[carry_r[ST_PQ_P-3].slot].spads;
      for (int b = 0; b < NB; b++) begin
        product_r[b] <= at_product.raw[b] * product_spads_r[14:0];
      end
    end
  end

  assign clamp_d = clamp_pipe_r[RECIP_LAT-1];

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
        pq_low_r[b]    <= product_r[b] * live_q[b][11:0];
        pq_high_r[b]   <= product_r[b] * live_q[b][RECIP_Q_W-1:12];
        pq_shift_r[b]  <= live_shift[b];
        pq_clamp_r[b]  <= clamp_d[b];

        pq_r[b]        <= PQ_W'(pq_low_r[b]) + {pq_high_r[b], 12'd0};
        out_shift_r[b] <= pq_shift_r[b];
        out_clamp_r[b] <= pq_clamp_r[b];

        if (!carry_r[ST_OUT-1].bin_ok[b] || pixel_r[carry_r[ST_OUT-1].slot].no_denom) begin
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
  carry_t     at_out;
  pixel_rec_t out_pixel;

  assign at_out    = carry_r[ST_OUT];
  assign out_pixel = pixel_r[at_out.slot];
  assign o_valid = valid_r[ST_OUT];

  always_comb begin
    o_item            = '0;
    o_item.cbins      = cbin_r;
    o_item.bin_ok     = at_out.bin_ok;
    o_item.raw        = at_out.raw;
    o_item.lpix       = out_pixel.lpix;
    o_item.window     = at_out.window;
    o_item.word       = at_out.word;
    o_item.first      = at_out.first;
    o_item.last       = at_out.last;
    o_item.pix_last   = at_out.pix_last;
    o_item.no_denom   = out_pixel.no_denom;
    o_item.live_clamp = |clamp_out_r;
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

  assign unused_bits = ^{
    i_row_cfg, set, zoom, at_live, at_out, at_product, live_pixel, out_pixel, product_spads_r, rho_wide, seed_round,
    buf_level, ram_sel_r
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // the item at the output leaves in the cycle of the write
  logic slot_busy;

  always_comb begin
    slot_busy = 1'b0;
    for (int stage = ST_DEAD; stage < ST_OUT; stage++) begin
      if (valid_r[stage] && carry_r[stage].slot == slot_now) begin
        slot_busy = 1'b1;
      end
    end
  end

  // verilog_format: off
  a_push_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> o_ready)
    else $error("item pushed while not ready");
  a_block_span : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_pop && !head.first |-> span == block_span_r)
    else $error("dead span changed inside a block");
  a_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_item))
    else $error("output changed under backpressure");
  a_live_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[ST_LIVE] |-> live_r[0] != '0 && live_r[1] != '0)
    else $error("zero live count reached the reciprocal");
  a_cache_step : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_pop && fine && !zero_r && !head.first |->
      m_low == m_cache_r || m_low == m_cache_r + 1'b1)
    else $error("dead-span start moved by more than one record word m_low %0d cache %0d u %0d s %0d v %0d first %0d word %0d win %0d lpix %0d", m_low, m_cache_r, u_even, s_r, v_even_r, head.first, head.word, head.window, head.lpix);
  a_cache_loaded : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cache_shift |-> load_r != LOAD_C2)
    else $error("record cache moved before its last word arrived");
  a_port_single : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_write && rec_read))
    else $error("coarse record written and read in one cycle");
  a_prime_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prime_busy_r |-> !buf_pop)
    else $error("window start left the buffer while its words were read");
  a_coarse_denom : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enable && !fine |=> coarse_denom_r == SHOTS_W'(1))
    else $error("coarse item took a denominator from the zoom table");
  a_slot_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_pop && pixel_first |-> !slot_busy)
    else $error("pixel record overwritten while an item of its pixel is in flight");
  // verilog_format: on
`endif

endmodule
