// =============================================================================
// tb_accum.sv : eight banks and readout against a count model
// =============================================================================

module tb_accum;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;
  import mlh_accum_pkg::*;

  // ---------------------------------------------------------------------------
  // Scenario, chosen by the test list at run time (+scenario=N)
  // ---------------------------------------------------------------------------
`ifndef PIXB
  `define PIXB 16
`endif
  localparam int SC_HITS = 1;  // back-to-back hits, runs on one word and one sub-bank
  localparam int SC_RANDOM = 2;  // random streams, overlapping passes, random readiness
  localparam int SC_SATURATE = 3;  // one bin saturating mid-pass
  localparam int SC_BURST = 4;  // 64 events on one pixel
  localparam int SC_RATE = 5;  // measured update rates
  localparam int SC_ORDER = 6;  // readout order, flags, odd sizes, second pass
  localparam int SC_RESET = 7;  // reset under traffic, first passes after the clear
  localparam int SC_INTERLEAVE = 8;  // passes and readouts in the order of interleaved row pairs
  int scenario = 0;

  localparam int PPB = `PIXB;
  localparam int NUM_PIXELS = PPB * NUM_BANKS;
  localparam int HALF_WORDS = PPB * COARSE_WORDS;
  localparam int WATCHDOG = 400000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  logic                                                                         pass_start;
  pass_info_t                                                                   pass_start_info;
  logic                                                                         pass_end;
  pass_info_t                                                                   pass_end_info;
  row_cfg_t    [            1:0]                                                row_cfg;
  logic        [            1:0][   SHOTS_W-1:0]                                valid_shots;
  logic        [            1:0][NUM_PIXELS-1:0][    SHOTS_W-1:0]               discards;
  logic        [            1:0][NUM_PIXELS-1:0]                                pix_overrun;
  logic        [            1:0][NUM_PIXELS-1:0]                                pix_link;
  logic        [            1:0][NUM_PIXELS-1:0][PIX_TOTAL_W-1:0]               reject;
  logic        [  NUM_BANKS-1:0][1:0][PPB-1:0][PIX_TOTAL_W-1:0]                 oow_total;
  zoom_pixel_t [            1:0][ NUM_BANKS-1:0][        PPB-1:0]               zoom;

  logic        [  NUM_BANKS-1:0]                                                upd_valid;
  logic        [  NUM_BANKS-1:0]                                                upd_ready;
  hupdate_t    [  NUM_BANKS-1:0]                                                upd;
  logic        [  NUM_BANKS-1:0][           1:0][        PPB-1:0]               saturated;
  logic        [  NUM_BANKS-1:0][1:0][PPB-1:0][MAX_WINDOWS-1:0][TOTSUM_W-1:0] tot_sum;
  logic        [  NUM_BANKS-1:0][           1:0]                                busy;
  logic        [  NUM_BANKS-1:0]                                                binned;
  logic        [  NUM_BANKS-1:0][ SAT_CNT_W-1:0]                                sat;
  logic        [  NUM_BANKS-1:0]                                                dec;
  logic        [  NUM_BANKS-1:0]                                                dec_half;

  logic                                                                         rd_valid;
  logic                                                                         rd_clear;
  logic                                                                         rd_half;
  logic        [WORD_ADDR_W-1:0]                                                rd_addr;
  lane_item_t                                                                   rd_meta;
  logic        [  NUM_BANKS-1:0]                                                item_valid;
  lane_item_t  [  NUM_BANKS-1:0]                                                item;
  pix_ctx_t    [  NUM_BANKS-1:0]                                                item_ctx;
  logic                                                                         lanes_ready;
  logic        [            1:0]                                                half_clear;
  logic                                                                         readout_busy;

  logic                                                                         stats_clear;
  logic        [  NUM_BANKS-1:0]                                                oow_pulse;
  longint                                                                       oow_sent = 0;
  bit                                                                           oow_on = 1'b0;
  logic        [           31:0]                                                stat_oow;
  logic        [           31:0]                                                stat_binned;
  logic        [           31:0]                                                stat_sat;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    mlh_hist_bank #(
        .PIX_PER_BANK(PPB)
    ) u_hist_bank (
        .i_clk            (clk),
        .i_rst_n          (rst_n),
        .i_pass_start     (pass_start),
        .i_pass_start_info(pass_start_info),
        .i_valid          (upd_valid[bank]),
        .i_update         (upd[bank]),
        .o_ready          (upd_ready[bank]),
        .i_rd_valid       (rd_valid),
        .i_rd_clear       (rd_clear),
        .i_rd_half        (rd_half),
        .i_rd_addr        (rd_addr),
        .i_rd_meta        (rd_meta),
        .o_item_valid     (item_valid[bank]),
        .o_item           (item[bank]),
        .i_item_ready     (lanes_ready),
        .o_saturated      (saturated[bank]),
        .o_tot_sum        (tot_sum[bank]),
        .o_busy           (busy[bank]),
        .o_binned         (binned[bank]),
        .o_sat            (sat[bank]),
        .o_inflight_dec   (dec[bank]),
        .o_inflight_half  (dec_half[bank])
    );
  end

  mlh_readout_seq #(
      .NUM_PIXELS  (NUM_PIXELS),
      .PIX_PER_BANK(PPB)
  ) u_readout_seq (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_row_cfg      (row_cfg),
      .i_pass_end     (pass_end),
      .i_pass_end_info(pass_end_info),
      .i_valid_shots  (valid_shots),
      .i_discards     (discards),
      .i_pix_overrun  (pix_overrun),
      .i_pix_link     (pix_link),
      .i_saturated    (saturated),
      .i_oow_total    (oow_total),
      .i_reject       (reject),
      .i_zoom         (zoom),
      .o_rd_valid     (rd_valid),
      .o_rd_clear     (rd_clear),
      .o_rd_half      (rd_half),
      .o_rd_addr      (rd_addr),
      .o_rd_meta      (rd_meta),
      .i_item_valid   (item_valid),
      .i_item         (item),
      .i_lanes_ready  (lanes_ready),
      .o_item_ctx     (item_ctx),
      .o_half_clear   (half_clear),
      .o_busy         (readout_busy)
  );

  mlh_bank_stats u_bank_stats (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_stats_clear(stats_clear),
      .i_oow        (oow_pulse),
      .i_binned     (binned),
      .i_sat        (sat),
      .o_stat_oow   (stat_oow),
      .o_stat_binned(stat_binned),
      .o_stat_sat   (stat_sat)
  );

  // ---------------------------------------------------------------------------
  // Count model
  // ---------------------------------------------------------------------------
  int unsigned model             [        2][NUM_BANKS][ HALF_WORDS] [2];
  bit          sat_model         [        2][NUM_BANKS][        PPB];
  longint      tot_model         [        2][NUM_BANKS][        PPB][MAX_WINDOWS];
  int          errors = 0;
  longint      accepted = 0;
  longint      lost = 0;
  longint      items_checked = 0;
  longint      tot_checks = 0;
  longint      cycle = 0;
  int          decs = 0;

  function automatic void apply(int bank, hupdate_t u);
    int half = int'(u.ctx.half);
    int bin = int'(u.bin_odd);
    if (model[half][bank][u.addr][bin] == BIN_MAX) begin
      lost++;
      sat_model[half][bank][u.lpix] = 1'b1;
    end else begin
      model[half][bank][u.addr][bin]++;
    end
    if (u.ctx.pass == PASS_FINE) begin
      tot_model[half][bank][u.lpix][u.window] += longint'(u.tot);
    end
    accepted++;
  endfunction

  // a reset drops every update in flight, and the clear after it zeroes both halves
  function automatic void clear_model();
    for (int half = 0; half < 2; half++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int addr = 0; addr < HALF_WORDS; addr++) begin
          model[half][bank][addr][0] = 0;
          model[half][bank][addr][1] = 0;
        end
        for (int lpix = 0; lpix < PPB; lpix++) sat_model[half][bank][lpix] = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Update drivers, one queue a bank
  // ---------------------------------------------------------------------------
  hupdate_t upd_q               [NUM_BANKS] [$];
  int       gap_pct = 0;
  int       ready_pct = 100;
  longint   first_accept = -1;
  longint   last_accept = 0;
  longint   window_accepts = 0;
  longint   sub_accepts         [        4];
  bit       direct_bank0 = 1'b0;
  longint   accept_log          [        $];
  longint   sat_log             [        $];

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      upd_valid   <= '0;
      lanes_ready <= 1'b0;
      oow_pulse   <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (upd_valid[bank] && upd_ready[bank]) begin
          apply(bank, upd[bank]);
          if (first_accept < 0) first_accept = cycle;
          last_accept = cycle;
          window_accepts++;
          if (bank == 0) sub_accepts[upd[bank].addr[1:0]]++;
          if (bank == 0 && direct_bank0) accept_log.push_back(cycle);
        end
        if (bank == 0 && direct_bank0) begin
          // driven by the directed task
        end else if (!upd_valid[bank] || upd_ready[bank]) begin
          if (upd_q[bank].size() > 0 && $urandom_range(99) >= gap_pct) begin
            upd_valid[bank] <= 1'b1;
            upd[bank]       <= upd_q[bank].pop_front();
          end else begin
            upd_valid[bank] <= 1'b0;
          end
        end
      end
      lanes_ready <= ($urandom_range(99) < ready_pct);
      for (int unit = 0; unit < int'(sat[0]); unit++) begin
        if (direct_bank0) sat_log.push_back(cycle);
      end
      // out-of-window pulses of several banks in one cycle
      oow_sent += $countones(oow_pulse);
      oow_pulse <= (oow_on && $urandom_range(3) == 0) ? NUM_BANKS'($urandom) : '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        decs += int'(dec[bank]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected readout items
  // ---------------------------------------------------------------------------
  typedef struct packed {
    lane_item_t [NUM_BANKS-1:0] items;
    pix_ctx_t [NUM_BANKS-1:0]   ctxs;
  } exp_t;

  exp_t exp_q[$];
  bit init_clear_done = 1'b0;
  bit clear_ok[2];

  always @(posedge clk) begin
    if (rst_n && item_valid[0] && lanes_ready) begin
      if (!clear_ok[1] && !init_clear_done) begin
        $error("item while the clear after reset runs");
        errors++;
      end
      if (exp_q.size() == 0) begin
        $error("item with none expected, bank 0 lpix %0d word %0d", item[0].lpix, item[0].word);
        errors++;
      end else begin
        exp_t expect_now;
        expect_now = exp_q.pop_front();
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (item[bank] !== expect_now.items[bank]) begin
            $error("bank %0d item %h, expected %h (lpix %0d win %0d word %0d)", bank, item[bank],
                   expect_now.items[bank], expect_now.items[bank].lpix,
                   expect_now.items[bank].window, expect_now.items[bank].word);
            errors++;
          end
          if (item_ctx[bank] !== expect_now.ctxs[bank]) begin
            $error("bank %0d context %h, expected %h", bank, item_ctx[bank], expect_now.ctxs[bank]);
            errors++;
          end
        end
        items_checked++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass control
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      for (int half = 0; half < 2; half++) begin
        if (half_clear[half]) clear_ok[half] = 1'b1;
        if (half_clear[1]) init_clear_done = 1'b1;
      end
    end
  end

  function automatic int coarse_bins_of(row_cfg_t cfg);
    return (cfg.coarse_bins > COARSE_BINS_MAX) ? COARSE_BINS_MAX : int'(cfg.coarse_bins);
  endfunction

  function automatic int fine_bins_of(row_cfg_t cfg);
    return (cfg.fine_bins > FINE_BINS_MAX) ? FINE_BINS_MAX : int'(cfg.fine_bins);
  endfunction

  function automatic int windows_of(row_cfg_t cfg);
    return (cfg.num_windows > MAX_WINDOWS) ? MAX_WINDOWS : int'(cfg.num_windows);
  endfunction

  task automatic start_pass(input bit half, input pass_e pass, input bit parity);
    while (!clear_ok[half]) @(posedge clk);
    pass_start_info            <= '0;
    pass_start_info.ctx.half   <= half;
    pass_start_info.ctx.pass   <= pass;
    pass_start_info.ctx.parity <= parity;
    pass_start                 <= 1'b1;
    valid_shots[half]          <= SHOTS_W'($urandom_range(16, 1024));
    for (int pixel = 0; pixel < NUM_PIXELS; pixel++) begin
      discards[half][pixel]    <= ($urandom_range(3) == 0) ? SHOTS_W'($urandom_range(0, 15)) : '0;
      pix_overrun[half][pixel] <= ($urandom_range(15) == 0);
      pix_link[half][pixel]    <= ($urandom_range(15) == 0);
      reject[half][pixel]      <= PIX_TOTAL_W'($urandom);
      oow_total[pixel%NUM_BANKS][half][pixel/NUM_BANKS] <= PIX_TOTAL_W'($urandom);
    end
    @(posedge clk);
    pass_start <= 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int lpix = 0; lpix < PPB; lpix++) begin
        sat_model[half][bank][lpix] = 1'b0;
        for (int win = 0; win < MAX_WINDOWS; win++) tot_model[half][bank][lpix][win] = 0;
      end
    end
  endtask

  // ToT sums of one half against the model, saturating at 22 bits. The loop
  // bounds are variables so that Verilator keeps the loops: unrolled at each
  // of the task's call sites they made a 120 MB C++ file.
  int tot_banks = NUM_BANKS;
  int tot_pixels = PPB;
  int tot_windows = MAX_WINDOWS;

  task automatic check_tot(input bit half, input string when);
    for (int bank = 0; bank < tot_banks; bank++) begin
      for (int lpix = 0; lpix < tot_pixels; lpix++) begin
        for (int win = 0; win < tot_windows; win++) begin
          longint expect_sum = (tot_model[half][bank][lpix][win] > 4194303) ? 4194303 :
                               tot_model[half][bank][lpix][win];
          if (longint'(tot_sum[bank][half][lpix][win]) != expect_sum) begin
            $error("%s: ToT sum half %0d bank %0d lpix %0d win %0d is %0d, expected %0d", when,
                   half, bank, lpix, win, tot_sum[bank][half][lpix][win], expect_sum);
            errors++;
          end
          tot_checks++;
        end
      end
    end
  endtask

  function automatic pix_ctx_t expect_ctx(int half, pass_e pass, int parity, int bank, int lpix);
    pix_ctx_t ctx;
    int       pixel = lpix * NUM_BANKS + bank;
    ctx.denom        = valid_shots[half] - discards[half][pixel];
    ctx.coarse_denom = (pass == PASS_FINE) ? zoom[parity][bank][lpix].coarse_denom : ctx.denom;
    ctx.saturated    = sat_model[half][bank][lpix];
    ctx.overrun      = pix_overrun[half][pixel];
    ctx.link_err     = pix_link[half][pixel];
    ctx.discarded    = (discards[half][pixel] != 0);
    ctx.reject       = reject[half][pixel];
    ctx.oow          = oow_total[bank][half][lpix];
    return ctx;
  endfunction

  // wait for the updates to land, end the pass and queue its expected items
  task automatic end_pass(input bit half, input pass_e pass, input bit parity);
    row_cfg_t cfg = row_cfg[parity];
    int       bin_count;
    int       words;
    int       wins;
    bit       pending;

    do begin
      @(posedge clk);
      pending = 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (upd_q[bank].size() != 0 || upd_valid[bank] || busy[bank][half]) pending = 1'b1;
      end
    end while (pending);

    check_tot(half, "pass end");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int lpix = 0; lpix < PPB; lpix++) begin
        if (saturated[bank][half][lpix] != sat_model[half][bank][lpix]) begin
          $error("saturation flag bank %0d half %0d lpix %0d is %0b", bank, half, lpix,
                 saturated[bank][half][lpix]);
          errors++;
        end
      end
    end

    if (pass == PASS_FINE) begin
      bin_count = fine_bins_of(cfg);
      wins = windows_of(cfg);
    end else begin
      bin_count = coarse_bins_of(cfg);
      wins = 1;
    end
    words = (bin_count + 1) / 2;
    if (words == 0) wins = 0;

    for (int lpix = 0; lpix < PPB; lpix++) begin
      for (int win = 0; win < wins; win++) begin
        for (int word = 0; word < words; word++) begin
          exp_t entry;
          int   addr = (pass == PASS_FINE) ? lpix * FINE_WORDS + win * WINDOW_WORDS + word :
                                             lpix * COARSE_WORDS + word;
          addr = addr ^ (lpix & 3);
          for (int bank = 0; bank < NUM_BANKS; bank++) begin
            lane_item_t it = '0;
            it.counts[0]      = BIN_W'(model[half][bank][addr][0]);
            it.counts[1]      = BIN_W'(model[half][bank][addr][1]);
            it.bin_ok[0]      = (2 * word < bin_count);
            it.bin_ok[1]      = (2 * word + 1 < bin_count);
            it.lpix           = LPIX_W'(lpix);
            it.window         = WIN_W'(win);
            it.word           = 8'(word);
            it.first          = (word == 0);
            it.last           = (word == words - 1);
            it.pix_last       = (word == words - 1) && (win == wins - 1);
            it.ctx.half       = half;
            it.ctx.pass       = pass;
            it.ctx.parity     = parity;
            entry.items[bank] = it;
            entry.ctxs[bank]  = expect_ctx(half, pass, parity, bank, lpix);
          end
          exp_q.push_back(entry);
        end
      end
    end

    // the readout clears the half
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int addr = 0; addr < HALF_WORDS; addr++) begin
        model[half][bank][addr][0] = 0;
        model[half][bank][addr][1] = 0;
      end
    end

    // The sequencer ends a pass only while at most one readout waits or
    // runs, so the random traffic of a short pass waits here for that.
    while ((32'(u_readout_seq.queue_level) + 32'(u_readout_seq.readout_running)) > 1)
      @(posedge clk);

    clear_ok[half] = 1'b0;
    pass_end_info             <= '0;
    pass_end_info.ctx.half    <= half;
    pass_end_info.ctx.pass    <= pass;
    pass_end_info.ctx.parity  <= parity;
    pass_end_info.valid_shots <= valid_shots[half];
    pass_end                  <= 1'b1;
    @(posedge clk);
    pass_end <= 1'b0;
  endtask

  task automatic wait_readout_done();
    repeat (2) @(posedge clk);
    while (exp_q.size() != 0 || readout_busy) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  function automatic hupdate_t make_update(int lpix, int bin, int win, bit half, pass_e pass,
                                           bit parity);
    hupdate_t u = '0;
    u.lpix       = LPIX_W'(lpix);
    u.bin_odd    = bin[0];
    u.window     = (pass == PASS_FINE) ? WIN_W'(win) : '0;
    u.tot        = TOT_W'($urandom);
    u.ctx.half   = half;
    u.ctx.pass   = pass;
    u.ctx.parity = parity;
    if (pass == PASS_FINE) u.addr = WORD_ADDR_W'(lpix * FINE_WORDS + win * WINDOW_WORDS + bin / 2);
    else u.addr = WORD_ADDR_W'(lpix * COARSE_WORDS + bin / 2);
    u.addr[1:0] = u.addr[1:0] ^ 2'(lpix & 3);
    return u;
  endfunction

  function automatic hupdate_t random_update(bit half, pass_e pass, bit parity);
    row_cfg_t cfg = row_cfg[parity];
    int lpix = $urandom_range(PPB - 1);
    int bin_count = (pass == PASS_FINE) ? fine_bins_of(cfg) : coarse_bins_of(cfg);
    int win = (pass == PASS_FINE) ? $urandom_range(windows_of(cfg) - 1) : 0;
    // half of the hits fall near a few peaks, so words repeat
    int bin = ($urandom_range(
        1
    ) == 0) ? $urandom_range(
        bin_count - 1
    ) : ((bin_count / 3 + $urandom_range(
        3
    )) % bin_count);
    return make_update(lpix, bin, win, half, pass, parity);
  endfunction

  task automatic random_traffic(input bit half, input pass_e pass, input bit parity,
                                input int count);
    for (int idx = 0; idx < count; idx++) begin
      upd_q[$urandom_range(NUM_BANKS-1)].push_back(random_update(half, pass, parity));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Rate measurement over one traffic burst
  // ---------------------------------------------------------------------------
  task automatic measure(input string label, input real target, input int count);
    real rate;
    first_accept   = -1;
    window_accepts = 0;
    for (int sub = 0; sub < 4; sub++) sub_accepts[sub] = 0;
    while (upd_q[0].size() != 0 || upd_valid[0]) @(posedge clk);
    rate = real'(window_accepts) / real'(last_accept - first_accept + 1);
    $display("rate %s: %0d updates in %0d cycles, %5.3f a cycle (target %4.2f)", label,
             window_accepts, last_accept - first_accept + 1, rate, target);
    if (window_accepts != count) begin
      $error("rate %s: %0d updates accepted, expected %0d", label, window_accepts, count);
      errors++;
    end
    if (rate < target) begin
      $error("rate %s below target", label);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic set_cfg(input int parity, input int coarse_bins, input int coarse_width,
                         input int fine_bins, input int fine_width, input int wins);
    row_cfg[parity].coarse_bins  <= COARSE_BINS_W'(coarse_bins);
    row_cfg[parity].coarse_width <= 2'(coarse_width);
    row_cfg[parity].fine_bins    <= FINE_BINS_W'(fine_bins);
    row_cfg[parity].fine_width   <= 2'(fine_width);
    row_cfg[parity].num_windows  <= 3'(wins);
    @(posedge clk);
  endtask

  task automatic run_hits();
    // back-to-back hits on one bin, a run on one word, alternating words of a sub-bank
    start_pass(0, PASS_COARSE, 0);
    gap_pct = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      upd_q[bank].push_back(make_update(1, 40, 0, 0, PASS_COARSE, 0));
      upd_q[bank].push_back(make_update(1, 40, 0, 0, PASS_COARSE, 0));
      for (int idx = 0; idx < 30; idx++) begin
        upd_q[bank].push_back(make_update(2, 100 + idx % 2, 0, 0, PASS_COARSE, 0));
      end
      for (int idx = 0; idx < 40; idx++) begin
        upd_q[bank].push_back(make_update(3, 8 + 8 * (idx % 2) + (idx / 2) % 2, 0, 0, PASS_COARSE, 0
                              ));
      end
      for (int idx = 0; idx < 40; idx++) begin
        upd_q[bank].push_back(make_update(4, 60 + 2 * (idx % 2), 0, 0, PASS_COARSE, 0));
      end
      for (int idx = 0; idx < 40; idx++) begin
        upd_q[bank].push_back(make_update(5, 200 + 8 * (idx % 3), 0, 0, PASS_COARSE, 0));
      end
    end
    end_pass(0, PASS_COARSE, 0);
    wait_readout_done();

    start_pass(1, PASS_FINE, 0);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int idx = 0; idx < 20; idx++) begin
        upd_q[bank].push_back(make_update(bank % PPB, 0, 0, 1, PASS_FINE, 0));
        upd_q[bank].push_back(make_update(bank % PPB, 63, 3, 1, PASS_FINE, 0));
      end
    end
    end_pass(1, PASS_FINE, 0);
    wait_readout_done();

    // both halves accumulate at once, on the same word address of each half:
    // coarse lpix 2 bin 20 and fine lpix 4 window 0 bin 16 are both word 520
    start_pass(0, PASS_COARSE, 1);
    start_pass(1, PASS_FINE, 1);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int idx = 0; idx < 60; idx++) begin
        if (idx % 3 != 2) upd_q[bank].push_back(make_update(2, 20, 0, 0, PASS_COARSE, 1));
        upd_q[bank].push_back(make_update(4, 16 + (idx % 2), 0, 1, PASS_FINE, 1));
      end
    end
    end_pass(0, PASS_COARSE, 1);
    end_pass(1, PASS_FINE, 1);
    wait_readout_done();
  endtask

  task automatic run_random();
    gap_pct   = 30;
    ready_pct = 70;
    for (int round = 0; round < 3; round++) begin
      bit parity = round[0];
      start_pass(0, PASS_COARSE, parity);
      random_traffic(0, PASS_COARSE, parity, 4000);
      end_pass(0, PASS_COARSE, parity);
      // the fine pass runs while the coarse half is read out
      start_pass(1, PASS_FINE, parity);
      random_traffic(1, PASS_FINE, parity, 3000);
      end_pass(1, PASS_FINE, parity);
    end
    wait_readout_done();
  endtask

  task automatic run_saturate();
    // slow lanes, so the coarse bin saturates before the fine readout reaches its pixel
    gap_pct   = 10;
    ready_pct = 10;
    // the fine half is read out while the coarse pass saturates, its flags stay clear
    start_pass(1, PASS_FINE, 0);
    random_traffic(1, PASS_FINE, 0, 2000);
    end_pass(1, PASS_FINE, 0);
    start_pass(0, PASS_COARSE, 0);
    for (int idx = 0; idx < 4200; idx++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        upd_q[bank].push_back(make_update(6 % PPB, 21, 0, 0, PASS_COARSE, 0));
        if (idx % 5 == 0) upd_q[bank].push_back(make_update(6 % PPB, 20, 0, 0, PASS_COARSE, 0));
        if (idx % 7 == 0) upd_q[bank].push_back(make_update(6 % PPB, 22, 0, 0, PASS_COARSE, 0));
        if (idx % 11 == 0) upd_q[bank].push_back(make_update(7 % PPB, 21, 0, 0, PASS_COARSE, 0));
      end
    end
    // even bin at 4,094 and odd bin at 4,095, then the two bins of the word
    // back to back, so merges take one bin to the limit and hold the other
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int idx = 0; idx < BIN_MAX; idx++) begin
        if (idx > 0) upd_q[bank].push_back(make_update(10 % PPB, 40, 0, 0, PASS_COARSE, 0));
        upd_q[bank].push_back(make_update(10 % PPB, 41, 0, 0, PASS_COARSE, 0));
      end
      for (int idx = 0; idx < 200; idx++) begin
        upd_q[bank].push_back(make_update(10 % PPB, 40 + idx % 2, 0, 0, PASS_COARSE, 0));
      end
    end
    end_pass(0, PASS_COARSE, 0);
    wait_readout_done();
    if (lost != NUM_BANKS * (4200 - BIN_MAX + 199)) begin
      $error("%0d updates lost to saturation, expected %0d", lost,
             NUM_BANKS * (4200 - BIN_MAX + 199));
      errors++;
    end
    // the flag belongs to its half and pass, a new pass starts clean
    start_pass(0, PASS_COARSE, 0);
    random_traffic(0, PASS_COARSE, 0, 500);
    for (int idx = 0; idx <= BIN_MAX; idx++) begin
      upd_q[0].push_back(make_update(12 % PPB, 70, 0, 0, PASS_COARSE, 0));
    end
    while (upd_q[0].size() != 0 || upd_valid[0] || busy[0][0]) @(posedge clk);
    sat_timing();
    end_pass(0, PASS_COARSE, 0);
    wait_readout_done();
  endtask

  // Cycles of o_sat against acceptance on a saturated word of an idle bank: a
  // lone update reads (three cycles), an update right behind it merges into the
  // sum stage (two cycles), one two cycles behind merges into the buffer.
  localparam int SAT_OFFSETS[5] = '{0, 20, 21, 40, 42};  // acceptance cycles
  localparam int SAT_DELAYS[5] = '{3, 3, 2, 3, 2};  // acceptance to o_sat
  localparam int SAT_SPAN = 43;

  // The valid is written once a cycle and counted by the task's own edges.
  // Two writes of it at one edge (low, then high for the update right behind)
  // kept the first in Verilator, so the back-to-back update was never sent.
  task automatic sat_timing();
    hupdate_t u = make_update(12 % PPB, 70, 0, 0, PASS_COARSE, 0);
    longint   start;
    int       next;
    direct_bank0 = 1'b1;
    accept_log.delete();
    sat_log.delete();
    upd[0] <= u;
    @(posedge clk);
    start = cycle;
    next  = 0;
    for (int step = 0; step <= SAT_SPAN; step++) begin
      if (next < $size(SAT_OFFSETS) && step == SAT_OFFSETS[next]) begin
        upd_valid[0] <= 1'b1;
        next++;
      end else begin
        upd_valid[0] <= 1'b0;
      end
      @(posedge clk);
    end
    repeat (11) @(posedge clk);
    direct_bank0 = 1'b0;
    if (accept_log.size() != 5 || sat_log.size() != 5) begin
      $error("saturation timing: %0d accepted, %0d losses reported", accept_log.size(),
             sat_log.size());
      errors++;
    end else begin
      // losses arrive in acceptance order once sorted by their report cycle
      longint reported[$];
      foreach (accept_log[idx]) reported.push_back(accept_log[idx] + SAT_DELAYS[idx]);
      reported.sort();
      foreach (sat_log[idx]) begin
        if (sat_log[idx] != reported[idx]) begin
          $error("saturation loss reported in cycle %0d, expected %0d", sat_log[idx] - start,
                 reported[idx] - start);
          errors++;
        end
      end
    end
  endtask

  task automatic run_burst();
    longint start;
    gap_pct = 0;
    start_pass(1, PASS_FINE, 1);
    for (int idx = 0; idx < 64; idx++) begin
      upd_q[3].push_back(make_update(5, 20 + $urandom_range(5), 1, 1, PASS_FINE, 1));
    end
    start = cycle;
    while (upd_q[3].size() != 0 || upd_valid[3]) @(posedge clk);
    $display("burst of 64 events on one pixel taken in %0d cycles", cycle - start);
    if (cycle - start > 128) begin
      $error("burst took more than 128 cycles");
      errors++;
    end
    random_traffic(1, PASS_FINE, 1, 500);
    end_pass(1, PASS_FINE, 1);
    wait_readout_done();
  endtask

  task automatic run_rate();
    int lpix;
    int word;
    gap_pct = 0;
    start_pass(0, PASS_COARSE, 0);
    // uniform random words of the half
    for (int idx = 0; idx < 100000; idx++) begin
      upd_q[0].push_back(make_update(
                         $urandom_range(PPB - 1), $urandom_range(511), 0, 0, PASS_COARSE, 0));
    end
    measure("uniform random words", 0.99, 100000);
    // flat return, every pixel of the bank on one bin in random order
    for (int idx = 0; idx < 20000; idx++) begin
      upd_q[0].push_back(make_update($urandom_range(PPB - 1), 301, 0, 0, PASS_COARSE, 0));
    end
    measure("flat return", 0.99, 20000);
    // the swap spreads the one bin over all four sub-banks
    for (int sub = 0; sub < 4; sub++) begin
      $display("flat return: %0d updates in sub-bank %0d", sub_accepts[sub], sub);
      if (sub_accepts[sub] < 4000) begin
        $error("flat return: sub-bank %0d took %0d of 20000 updates", sub, sub_accepts[sub]);
        errors++;
      end
    end
    // distinct words in address order
    for (int idx = 0; idx < 2000; idx++) begin
      upd_q[0].push_back(make_update((idx / 256) % PPB, idx % 512, 0, 0, PASS_COARSE, 0));
    end
    measure("words in order", 0.99, 2000);
    // one word
    for (int idx = 0; idx < 1000; idx++) begin
      upd_q[0].push_back(make_update(9 % PPB, 77, 0, 0, PASS_COARSE, 0));
    end
    measure("one word", 1.0, 1000);
    // two words of one sub-bank, alternating
    for (int idx = 0; idx < 1000; idx++) begin
      upd_q[0].push_back(make_update(2, 40 + 8 * (idx % 2), 0, 0, PASS_COARSE, 0));
    end
    measure("two words of one sub-bank", 1.0, 1000);
    // two words of neighbouring sub-banks, alternating
    for (int idx = 0; idx < 1000; idx++) begin
      upd_q[0].push_back(make_update(3, 41 + 2 * (idx % 2), 0, 0, PASS_COARSE, 0));
    end
    measure("two words of two sub-banks", 1.0, 1000);
    // distinct words, all in sub-bank 1 after the swap
    for (int idx = 0; idx < 1000; idx++) begin
      lpix = (idx / 64) % PPB;
      word = 4 * (idx % 64) + (1 ^ (lpix % 4));
      upd_q[0].push_back(make_update(lpix, 2 * word + idx % 2, 0, 0, PASS_COARSE, 0));
    end
    measure("distinct words of one sub-bank", 0.5, 1000);
    end_pass(0, PASS_COARSE, 0);
    wait_readout_done();
  endtask

  task automatic run_reset();
    gap_pct   = 20;
    ready_pct = 60;
    // coarse traffic while the fine half is read out, then reset in mid traffic
    start_pass(1, PASS_FINE, 0);
    random_traffic(1, PASS_FINE, 0, 1500);
    end_pass(1, PASS_FINE, 0);
    start_pass(0, PASS_COARSE, 0);
    random_traffic(0, PASS_COARSE, 0, 3000);
    repeat (300) @(posedge clk);
    if (!readout_busy || upd_q[0].size() == 0) begin
      $error("reset did not land in mid traffic and readout");
      errors++;
    end
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int bank = 0; bank < NUM_BANKS; bank++) upd_q[bank].delete();
    exp_q.delete();
    clear_model();
    clear_ok[0] = 1'b0;
    clear_ok[1] = 1'b0;
    init_clear_done = 1'b0;
    accepted = 0;
    lost = 0;
    decs = 0;
    oow_sent = 0;
    rst_n <= 1'b1;
    // the first coarse pass starts in the cycle after its half is cleared, and
    // its pass end arrives while the other half is still being cleared
    start_pass(0, PASS_COARSE, 1);
    random_traffic(0, PASS_COARSE, 1, 400);
    end_pass(0, PASS_COARSE, 1);
    if (init_clear_done) begin
      $error("pass end did not arrive during the clear after reset");
      errors++;
    end
    start_pass(1, PASS_FINE, 1);
    random_traffic(1, PASS_FINE, 1, 1500);
    end_pass(1, PASS_FINE, 1);
    wait_readout_done();
  endtask

  task automatic run_order();
    gap_pct   = 20;
    ready_pct = 50;
    // odd bin counts leave the last bin of a word outside and put reads of one
    // sub-bank back to back
    set_cfg(0, 131, 1, 17, 2, 3);
    set_cfg(1, 512, 0, 64, 0, 4);
    start_pass(0, PASS_COARSE, 0);
    random_traffic(0, PASS_COARSE, 0, 1500);
    end_pass(0, PASS_COARSE, 0);
    // lanes stalled for a long stretch in mid readout, no item may be lost
    repeat (40) @(posedge clk);
    ready_pct = 0;
    repeat (300) @(posedge clk);
    ready_pct = 50;
    start_pass(1, PASS_FINE, 0);
    random_traffic(1, PASS_FINE, 0, 1500);
    end_pass(1, PASS_FINE, 0);
    wait_readout_done();
    // second pass on each half starts from zero
    start_pass(0, PASS_COARSE, 1);
    random_traffic(0, PASS_COARSE, 1, 800);
    end_pass(0, PASS_COARSE, 1);
    start_pass(1, PASS_FINE, 1);
    random_traffic(1, PASS_FINE, 1, 800);
    end_pass(1, PASS_FINE, 1);
    wait_readout_done();
    // no windows configured: nothing read, half still cleared
    set_cfg(0, 131, 1, 17, 2, 0);
    start_pass(1, PASS_FINE, 0);
    end_pass(1, PASS_FINE, 0);
    wait_readout_done();
    repeat (4) @(posedge clk);
    if (!clear_ok[1]) begin
      $error("fine half not cleared after a pass without windows");
      errors++;
    end
  endtask

  // Two row pairs in the interleaved order: C(r) half 0, C(r+1) half 1, F(r)
  // half 0, F(r+1) half 1, each pass ending while the readout of the pass
  // before it runs, so the readouts come Z(r), Z(r+1), R(r), R(r+1). The ToT
  // sums of F(r) must hold while F(r+1) accumulates into the other half, and
  // the next coarse pass of half 0 clears half 0 only.
  task automatic run_interleave();
    gap_pct   = 20;
    ready_pct = 60;
    set_cfg(0, 203, 1, 33, 1, 3);
    set_cfg(1, 128, 2, 64, 0, 4);
    for (int pair = 0; pair < 2; pair++) begin
      start_pass(0, PASS_COARSE, 0);
      random_traffic(0, PASS_COARSE, 0, 1500);
      end_pass(0, PASS_COARSE, 0);
      start_pass(1, PASS_COARSE, 1);
      @(posedge clk);
      if (pair > 0) check_tot(1, "half 1 after the clear by its coarse pass");
      random_traffic(1, PASS_COARSE, 1, 1500);
      end_pass(1, PASS_COARSE, 1);
      start_pass(0, PASS_FINE, 0);
      random_traffic(0, PASS_FINE, 0, 2000);
      end_pass(0, PASS_FINE, 0);
      start_pass(1, PASS_FINE, 1);
      random_traffic(1, PASS_FINE, 1, 2000);
      // the fine sums of half 0 stay while half 1 accumulates
      for (int probe = 0; probe < 4; probe++) begin
        repeat (100) @(posedge clk);
        check_tot(0, "half 0 while half 1 accumulates");
      end
      end_pass(1, PASS_FINE, 1);
      check_tot(0, "half 0 after the fine pass of half 1");
    end
    // a pass start of half 0 clears half 0 and leaves half 1
    start_pass(0, PASS_COARSE, 0);
    @(posedge clk);
    check_tot(0, "half 0 after its pass start");
    check_tot(1, "half 1 after a pass start of half 0");
    end_pass(0, PASS_COARSE, 0);
    wait_readout_done();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    rst_n           = 1'b0;
    pass_start      = 1'b0;
    pass_end        = 1'b0;
    pass_start_info = '0;
    pass_end_info   = '0;
    stats_clear     = 1'b0;
    valid_shots     = '0;
    discards        = '0;
    pix_overrun     = '0;
    pix_link        = '0;
    reject          = '0;
    oow_total       = '0;
    row_cfg         = '0;
    for (int parity = 0; parity < 2; parity++) begin
      row_cfg[parity].coarse_bins  = 10'(512);
      row_cfg[parity].coarse_width = 2'(parity);
      row_cfg[parity].fine_bins    = 7'(64);
      row_cfg[parity].fine_width   = 2'(parity);
      row_cfg[parity].num_windows  = 3'(4);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int lpix = 0; lpix < PPB; lpix++) begin
          zoom[parity][bank][lpix] = '0;
          zoom[parity][bank][lpix].coarse_denom = SHOTS_W'($urandom);
        end
      end
    end
    for (int half = 0; half < 2; half++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int addr = 0; addr < HALF_WORDS; addr++) begin
          model[half][bank][addr][0] = 0;
          model[half][bank][addr][1] = 0;
        end
        for (int lpix = 0; lpix < PPB; lpix++) sat_model[half][bank][lpix] = 1'b0;
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    stats_clear <= 1'b1;
    @(posedge clk);
    stats_clear <= 1'b0;

    oow_on = 1'b1;

    if (!$value$plusargs("scenario=%d", scenario)) $fatal(1, "no scenario, +scenario=N expected");
    case (scenario)
      SC_HITS:     run_hits();
      SC_RANDOM:   run_random();
      SC_SATURATE: run_saturate();
      SC_BURST:    run_burst();
      SC_RATE:     run_rate();
      SC_ORDER:    run_order();
      SC_RESET:    run_reset();
      SC_INTERLEAVE: run_interleave();
      default: begin
        $error("unknown scenario %0d", scenario);
        errors++;
      end
    endcase

    oow_on = 1'b0;
    repeat (8) @(posedge clk);
    if (stat_oow != 32'(oow_sent)) begin
      $error("out-of-window statistic %0d, pulses %0d", stat_oow, oow_sent);
      errors++;
    end
    if (stat_binned != 32'(accepted) || stat_sat != 32'(lost) || decs != int'(accepted)) begin
      $error("statistics binned %0d sat %0d decrements %0d, model %0d %0d", stat_binned, stat_sat,
             decs, accepted, lost);
      errors++;
    end
    $display("%0d updates, %0d lost to saturation, %0d items checked, %0d ToT sums checked",
             accepted, lost, items_checked, tot_checks);
    if (errors == 0 && items_checked > 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: no finish in %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
