// =============================================================================
// mlh_bin_map.sv : calibration, window check and bin address
// =============================================================================

module mlh_bin_map
  import mlh_pkg::*;
  import mlh_accum_pkg::*;
#(
    parameter int BANK         = 0,
    parameter int NUM_PIXELS   = 128,
    parameter int PIX_PER_BANK = NUM_PIXELS / NUM_BANKS
) (
    input logic i_clk,
    input logic i_rst_n,

    input row_cfg_t    [1:0]                              i_row_cfg,
    input logic        [1:0][  NUM_PIXELS-1:0][CAL_W-1:0] i_cal,
    input zoom_pixel_t [1:0][PIX_PER_BANK-1:0]            i_zoom,
    input logic                                           i_pass_start,
    input pass_info_t                                     i_pass_start_info,

    input  logic    i_valid,
    input  bevent_t i_event,
    output logic    o_ready,

    output logic     o_valid,
    output hupdate_t o_update,
    input  logic     i_ready,

    output logic                                    o_oow,
    output logic [1:0][PIX_PER_BANK-1:0][OOW_W-1:0] o_oow_total,
    output logic                                    o_inflight_dec,
    output logic                                    o_inflight_half
);

  localparam int TIME_W = CTIME_W + 1;  // ctime minus calibration
  localparam int DIFF_W = TIME_W + 1;  // time minus window start
  localparam int LIMIT_W = CTIME_W;  // coarse window end, up to 65,536
  localparam int SPAN_W = FINE_BINS_W + 3;  // fine window span, up to 512
  localparam int LPIX_USED_W = (PIX_PER_BANK > 1) ? $clog2(PIX_PER_BANK) : 1;

  // ---------------------------------------------------------------------------
  // Calibration offsets of this bank's pixels
  // ---------------------------------------------------------------------------
  logic [1:0][PIX_PER_BANK-1:0][CAL_W-1:0] bank_cal;

  for (genvar parity = 0; parity < 2; parity++) begin : g_cal_parity
    for (genvar lpix = 0; lpix < PIX_PER_BANK; lpix++) begin : g_cal_pix
      assign bank_cal[parity][lpix] = i_cal[parity][lpix*NUM_BANKS+BANK];
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------
  // All stages move together. An out-of-window event leaves at stage 3 and
  // never waits for the output.
  logic advance;
  logic out_valid_r;

  assign advance = !out_valid_r || i_ready;
  assign o_ready = advance;

  // ---------------------------------------------------------------------------
  // Stage 1: input register
  // ---------------------------------------------------------------------------
  logic                      s1_valid_r;
  bevent_t                   s1_event_r;
  logic    [LPIX_USED_W-1:0] s1_lpix;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r <= i_valid;
    end
  end

  // The calibration offset is picked as the event enters, so the stage-two
  // subtract starts from registers.
  logic signed [CAL_W-1:0] s1_cal_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s1_event_r <= i_event;
      s1_cal_r   <= $signed(bank_cal[i_event.ctx.parity][LPIX_USED_W'(i_event.pixel>>BANK_W)]);
    end
  end

  assign s1_lpix = LPIX_USED_W'(s1_event_r.pixel >> BANK_W);

  // ---------------------------------------------------------------------------
  // Stage 2: calibration
  // ---------------------------------------------------------------------------
  logic                          s2_valid_r;
  logic        [LPIX_USED_W-1:0] s2_lpix_r;
  logic        [      TOT_W-1:0] s2_tot_r;
  pass_ctx_t                     s2_ctx_r;
  logic signed [     TIME_W-1:0] s2_time_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (advance) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s2_lpix_r <= s1_lpix;
      s2_tot_r  <= s1_event_r.tot;
      s2_ctx_r  <= s1_event_r.ctx;
      s2_time_r <= TIME_W'(s1_event_r.ctime) - TIME_W'(s1_cal_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: settings and zoom windows of the event
  // ---------------------------------------------------------------------------
  // The settings and the zoom entry are picked with the calibration, a stage
  // ahead of their use. Neither changes while events of its row parity are in
  // flight, so the early pick reads the same values.
  row_cfg_t    s1_cfg;
  zoom_pixel_t s1_zoom;

  assign s1_cfg  = i_row_cfg[s1_event_r.ctx.parity];
  assign s1_zoom = i_zoom[s1_event_r.ctx.parity][s1_lpix];

  logic [COARSE_BINS_W-1:0] s1_coarse_bins;
  logic [  FINE_BINS_W-1:0] s1_fine_bins;

  // bin counts past the largest layout are taken as the largest
  always_comb begin
    s1_coarse_bins = s1_cfg.coarse_bins;
    if (s1_coarse_bins > COARSE_BINS_W'(COARSE_BINS_MAX)) begin
      s1_coarse_bins = COARSE_BINS_W'(COARSE_BINS_MAX);
    end
    s1_fine_bins = s1_cfg.fine_bins;
    if (s1_fine_bins > FINE_BINS_W'(FINE_BINS_MAX)) begin
      s1_fine_bins = FINE_BINS_W'(FINE_BINS_MAX);
    end
  end

  logic [    LIMIT_W-1:0]              s2_limit_r;
  logic [            1:0]              s2_coarse_width_r;
  logic [            1:0]              s2_fine_width_r;
  logic [     SPAN_W-1:0]              s2_span_r;
  logic [MAX_WINDOWS-1:0]              s2_win_use_r;
  logic [MAX_WINDOWS-1:0][STAMP_W-1:0] s2_win_start_r;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s2_limit_r        <= LIMIT_W'(s1_coarse_bins) << (4 + s1_cfg.coarse_width);
      s2_coarse_width_r <= s1_cfg.coarse_width;
      s2_fine_width_r   <= s1_cfg.fine_width;
      s2_span_r         <= SPAN_W'(s1_fine_bins) << s1_cfg.fine_width;
      for (int win = 0; win < MAX_WINDOWS; win++) begin
        s2_win_use_r[win]   <= s1_zoom.windows[win].valid && (3'(win) < s1_cfg.num_windows);
        s2_win_start_r[win] <= s1_zoom.windows[win].start;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: coarse limit and window offsets
  // ---------------------------------------------------------------------------
  logic                                    s3_valid_r;
  logic      [LPIX_USED_W-1:0]             s3_lpix_r;
  logic      [      TOT_W-1:0]             s3_tot_r;
  pass_ctx_t                               s3_ctx_r;
  logic      [    LIMIT_W-1:0]             s3_time_r;
  logic                                    s3_coarse_hit_r;
  logic      [            1:0]             s3_coarse_width_r;
  logic      [            1:0]             s3_fine_width_r;
  logic      [     SPAN_W-1:0]             s3_span_r;
  logic      [MAX_WINDOWS-1:0]             s3_win_use_r;
  logic      [MAX_WINDOWS-1:0][DIFF_W-1:0] s3_diff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else if (advance) begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s3_lpix_r         <= s2_lpix_r;
      s3_tot_r          <= s2_tot_r;
      s3_ctx_r          <= s2_ctx_r;
      s3_time_r         <= s2_time_r[LIMIT_W-1:0];
      s3_coarse_hit_r   <= !s2_time_r[TIME_W-1] && (s2_time_r[LIMIT_W-1:0] < s2_limit_r);
      s3_coarse_width_r <= s2_coarse_width_r;
      s3_fine_width_r   <= s2_fine_width_r;
      s3_span_r         <= s2_span_r;
      for (int win = 0; win < MAX_WINDOWS; win++) begin
        s3_win_use_r[win] <= s2_win_use_r[win];
        s3_diff_r[win]    <= DIFF_W'(s2_time_r) - DIFF_W'({1'b0, s2_win_start_r[win]});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: window select and word address
  // ---------------------------------------------------------------------------
  logic     [MAX_WINDOWS-1:0] s3_win_hit;
  logic                       s3_fine_hit;
  logic     [      WIN_W-1:0] s3_win;
  logic     [     DIFF_W-1:0] s3_diff;
  logic     [  BIN_IDX_W-1:0] s3_bin;
  logic                       s3_hit;
  hupdate_t                   s3_update;

  always_comb begin
    for (int win = 0; win < MAX_WINDOWS; win++) begin
      s3_win_hit[win] = s3_win_use_r[win] && !s3_diff_r[win][DIFF_W-1] &&
                        (s3_diff_r[win] < DIFF_W'(s3_span_r));
    end

    // lowest window wins, the zoom controller keeps them apart
    s3_win = '0;
    for (int win = MAX_WINDOWS - 1; win >= 0; win--) begin
      if (s3_win_hit[win]) begin
        s3_win = WIN_W'(win);
      end
    end
    s3_fine_hit = |s3_win_hit;
    s3_diff     = s3_diff_r[s3_win];

    if (s3_ctx_r.pass == PASS_FINE) begin
      s3_hit = s3_fine_hit;
      s3_bin = BIN_IDX_W'(s3_diff >> s3_fine_width_r);
    end else begin
      s3_hit = s3_coarse_hit_r;
      s3_bin = BIN_IDX_W'(s3_time_r >> (4 + s3_coarse_width_r));
    end

    s3_update         = '0;
    s3_update.lpix    = LPIX_W'(s3_lpix_r);
    s3_update.bin_odd = s3_bin[0];
    s3_update.tot     = s3_tot_r;
    s3_update.ctx     = s3_ctx_r;
    if (s3_ctx_r.pass == PASS_FINE) begin
      s3_update.window = s3_win;
      s3_update.addr   = WORD_ADDR_W'({s3_update.lpix, s3_win, s3_bin[5:1]});
    end else begin
      s3_update.window = '0;
      s3_update.addr   = WORD_ADDR_W'({s3_update.lpix, s3_bin[8:1]});
    end

    s3_update.addr[SUB_W-1:0] = s3_update.addr[SUB_W-1:0] ^ word_swap(s3_update.lpix);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r <= s3_valid_r && s3_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      o_update <= s3_update;
    end
  end

  assign o_valid = out_valid_r;

  // ---------------------------------------------------------------------------
  // Out-of-window totals and decrements
  // ---------------------------------------------------------------------------
  logic                   s3_refuse;
  logic                   oow_r;
  logic                   oow_half_r;
  logic [LPIX_USED_W-1:0] oow_lpix_r;

  assign s3_refuse = advance && s3_valid_r && !s3_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oow_r      <= 1'b0;
      oow_half_r <= 1'b0;
    end else begin
      oow_r      <= s3_refuse;
      oow_half_r <= s3_ctx_r.half;
    end
  end

  always_ff @(posedge i_clk) begin
    oow_lpix_r <= s3_lpix_r;
  end

  assign o_oow           = oow_r;
  assign o_inflight_dec  = oow_r;
  assign o_inflight_half = oow_half_r;

  // The total is counted from the registered pulse, a cycle after the event
  // leaves, to keep the ready input out of the counters. A pass start clears
  // its half, and an increment of that half in the same cycle cannot occur
  // because the previous pass has ended.
  logic [1:0][PIX_PER_BANK-1:0][OOW_W-1:0] oow_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oow_total_r <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        for (int lpix = 0; lpix < PIX_PER_BANK; lpix++) begin
          if (i_pass_start && (i_pass_start_info.ctx.half == 1'(half))) begin
            oow_total_r[half][lpix] <= '0;
          end else if (oow_r && (oow_half_r == 1'(half)) &&
                       (oow_lpix_r == LPIX_USED_W'(lpix)) && !(&oow_total_r[half][lpix])) begin
            oow_total_r[half][lpix] <= oow_total_r[half][lpix] + 1'b1;
          end
        end
      end
    end
  end

  assign o_oow_total = oow_total_r;

  // ---------------------------------------------------------------------------
  // Fields not used here
  // ---------------------------------------------------------------------------
  logic unused_fields;

  assign unused_fields = ^{i_pass_start_info.row, i_pass_start_info.valid_shots,
                           i_pass_start_info.ctx.pass, i_pass_start_info.ctx.parity,
                           s1_cfg, s1_zoom};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_own_pixel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (32'(i_event.pixel) % NUM_BANKS) == BANK)
  else $error("event of another bank");
  a_local_pixel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (32'(i_event.pixel) / NUM_BANKS) < PIX_PER_BANK)
  else $error("pixel outside the build");
  // A reset released at a clock edge leaves the attempt of that edge enabled,
  // so the antecedent takes i_rst_n to keep the state from before reset out.
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_update
  ))
  else $error("update changed while stalled");
  a_no_clear_with_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pass_start |-> !(oow_r && oow_half_r == i_pass_start_info.ctx.half))
  else $error("out-of-window event at its own pass start");
`endif

endmodule
