// =============================================================================
// mlh_pileup_seed.sv : coarse record and seed fetch of the pile-up lane
// =============================================================================

module mlh_pileup_seed
  import mlh_pkg::*;
  import mlh_lane_pkg::*;
#(
    parameter int PIX_PER_BANK = 16,
    localparam int NB = BINS_PER_WORD,
    localparam int V_W = STAMP_W + 3,  // signed step of the dead-span start
    localparam int E_W = BIN_W + BIN_IDX_W + 1 + SEED_FRAC_W  // seed, UQ22.8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,  // pipeline advances

    // head of the input buffer, its zoom entry, and its pop
    input  logic                            i_empty,
    input  lane_item_t                      i_head,
    input  zoom_pixel_t                     i_zoom,
    input  logic                            i_fine,
    input  logic        [NB-1:0][BIN_W-1:0] i_counts,   // bins in use of the head
    input  logic                            i_pop,
    output logic                            o_fetch_ok, // the head may leave

    // row settings of the head
    input logic        [    2:0] i_shift_cs,        // coarse bin is 2^shift_cs steps
    input logic        [    3:0] i_word_shift,      // record word is 2^word_shift steps
    input logic signed [V_W-1:0] i_dead_steps,
    input logic signed [V_W-1:0] i_odd_dead_steps,  // dead span less one fine bin
    input logic signed [V_W-1:0] i_v_step,
    input logic                  i_fine_whole,      // no fine dead span

    // seed of each bin, three stages after the pop
    output logic [NB-1:0][E_W-1:0] o_seed
);

  localparam int PIX_W = (PIX_PER_BANK > 1) ? $clog2(PIX_PER_BANK) : 1;  // local pixel bits in use
  localparam int R_W = 7;  // step inside a coarse bin
  localparam int SHARE_W = BIN_W + SEED_FRAC_W;  // share of a coarse bin, UQ12.8

  // coarse record, {P_2m, g_2m} a word, one copy for each row parity
  localparam int PREFIX_W = BIN_W + BIN_IDX_W;
  localparam int REC_W = PREFIX_W + BIN_W;
  localparam int REC_WORD_W = BIN_IDX_W - 1;
  localparam int REC_DEPTH = 2 * PIX_PER_BANK * COARSE_WORDS;
  localparam int REC_ADDR_W = $clog2(REC_DEPTH);
  localparam int RAM_DEPTH = (REC_DEPTH > 2048) ? 2048 : REC_DEPTH;
  localparam int NUM_RAMS = REC_DEPTH / RAM_DEPTH;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int SEL_W = (NUM_RAMS > 1) ? $clog2(NUM_RAMS) : 1;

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
  // Coarse record
  // ---------------------------------------------------------------------------
  // A coarse pass writes one word an item and a fine pass reads at most one
  // word a cycle, so the single port never sees both. The parity of the item
  // is the top address bit, so a coarse readout of the other parity leaves
  // the copy that a fine readout still has to read.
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
  logic      [       PIX_W:0]            rec_pixel;  // {parity, lpix}

  assign prefix_now     = i_head.first ? '0 : prefix_r;
  assign rec_write      = i_pop && !i_fine;
  assign rec_pixel      = {i_head.ctx.parity, i_head.lpix[PIX_W-1:0]};
  assign rec_write_addr = {rec_pixel, i_head.word};
  assign rec_wdata      = '{prefix: prefix_now, count: i_counts[0]};
  assign rec_addr       = rec_write ? rec_write_addr : rec_read_addr;

  always_ff @(posedge i_clk) begin
    if (rec_write) begin
      prefix_r <= prefix_now + PREFIX_W'(i_counts[0]) + PREFIX_W'(i_counts[1]);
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

  assign shift_cs   = i_shift_cs;
  assign word_shift = i_word_shift;
  assign win_start  = i_zoom.windows[i_head.window].start;
  assign win_valid  = i_zoom.windows[i_head.window].valid;
  assign win_head   = !i_empty && i_fine && i_head.first;
  assign dead_steps = i_dead_steps;
  assign v_first    = $signed({3'd0, win_start}) - dead_steps;
  assign v_step     = i_v_step;
  assign word_start = REC_WORD_W'(win_start >> word_shift);

  // the head may leave unless it is a used window still being primed
  assign o_fetch_ok = !win_head || !win_valid || prime_done_r;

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

  // share (g_k x r) << (8 - cs) of the bin under the step, exact since cs <= 7
  function automatic logic [SHARE_W-1:0] share_of(input logic [BIN_W-1:0] count,
                                                  input logic [R_W-1:0] step, input logic [2:0] cs);
    logic [SHARE_W-1:0] product;
    product = SHARE_W'(count) * SHARE_W'(step);
    return (step == '0) ? '0 : product << (4'(SEED_FRAC_W) - 4'(cs));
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

  assign u_even      = clip_start(v_even_r, s_r, i_fine_whole);
  assign u_odd       = clip_start(v_odd_r, s_r, i_fine_whole);
  assign m_low       = REC_WORD_W'(u_even >> word_shift);
  assign u_first     = clip_start(v_even_r, s_r, i_fine_whole);
  assign cache_shift = i_pop && i_fine && !zero_r && !i_head.first && (m_low != m_cache_r);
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
      if (i_pop) begin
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
    rec_read_addr = {rec_pixel, word_start};
    if (win_head && win_valid && !prime_busy_r && !prime_done_r) begin
      rec_read = 1'b1;
    end else if (prime_busy_r) begin
      rec_read = 1'b1;
      case (prime_step_r)
        3'd1:    rec_read_addr = {rec_pixel, m_start_r + 1'b1};
        3'd2:    rec_read_addr = {rec_pixel, m_first_r};
        3'd3:    rec_read_addr = {rec_pixel, m_first_r + REC_WORD_W'(1)};
        3'd4:    rec_read_addr = {rec_pixel, m_first_r + REC_WORD_W'(2)};
        default: rec_read = 1'b0;
      endcase
    end else if (cache_shift) begin
      rec_read      = 1'b1;
      rec_read_addr = {rec_pixel, m_cache_r + REC_WORD_W'(3)};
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
      v_odd_r   <= $signed({3'd0, win_start}) - i_odd_dead_steps;
    end
    if (prime_busy_r && prime_step_r == 3'd1) begin
      m_first_r <= REC_WORD_W'(u_first >> word_shift);
      m_cache_r <= REC_WORD_W'(u_first >> word_shift);
    end
    if (i_pop) begin
      zero_r   <= !i_fine || (i_head.first ? !win_valid : zero_r);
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

  // Q'(s) of the window, ready three cycles after its second word
  bin_pos_t                start_pos_r;
  logic     [PREFIX_W-1:0] start_base_r;
  logic     [   BIN_W-1:0] start_count_r;
  logic     [     R_W-1:0] start_step_r;
  logic     [PREFIX_W-1:0] start_base_2_r;
  logic     [ SHARE_W-1:0] start_share_r;
  logic     [     E_W-1:0] start_q_r;

  always_ff @(posedge i_clk) begin
    start_pos_r                   <= position(s_r, m_start_r, shift_cs);
    {start_base_r, start_count_r} <= bin_of(start_word_r[0], start_word_r[1], start_pos_r.pick);
    start_step_r                  <= start_pos_r.step;
    start_base_2_r                <= start_base_r;
    start_share_r                 <= share_of(start_count_r, start_step_r, shift_cs);
    start_q_r                     <= (E_W'(start_base_2_r) << SEED_FRAC_W) + E_W'(start_share_r);
  end

  // ---------------------------------------------------------------------------
  // Seed pipeline, e' = Q'(s) - Q'(u) a bin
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
  logic      [NB-1:0][ SHARE_W-1:0] sd_share_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      sd_pair_r         <= pair_now;
      sd_pos_r          <= pos_now;
      sd_cs_r           <= shift_cs;
      sd_cs_2_r         <= sd_cs_r;
      sd_zero_r[0]      <= !i_fine || (i_head.first ? !win_valid : zero_r);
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
      o_seed[b] = sd_zero_r[2] ? '0
                : sd_q_start_r[2] - (E_W'(sd_base_2_r[b]) << SEED_FRAC_W) - E_W'(sd_share_r[b]);
    end
  end

  // fields that other stages use
  logic unused_bits;

  assign unused_bits = ^{i_head, i_zoom, ram_sel_r};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_cache_step : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop && i_fine && !zero_r && !i_head.first |->
      m_low == m_cache_r || m_low == m_cache_r + 1'b1)
    else $error("dead-span start moved by more than one record word m_low %0d cache %0d u %0d s %0d v %0d first %0d word %0d win %0d lpix %0d", m_low, m_cache_r, u_even, s_r, v_even_r, i_head.first, i_head.word, i_head.window, i_head.lpix);
  a_cache_loaded : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cache_shift |-> load_r != LOAD_C2)
    else $error("record cache moved before its last word arrived");
  a_port_single : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_write && rec_read))
    else $error("coarse record written and read in one cycle");
  a_prime_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    prime_busy_r |-> !i_pop)
    else $error("window start left the buffer while its words were read");
  // verilog_format: on
`endif

endmodule
