// =============================================================================
// mlh_shot_seq.sv : run, row and pass control with laser fire
// =============================================================================

module mlh_shot_seq
  import mlh_pkg::*;
  import mlh_event_pkg::*;
#(
  parameter int NUM_PORTS = 8,
  parameter int NUM_DEC   = 32
) (
  input logic i_clk,
  input logic i_rst_n,

  // configuration and run control
  input row_cfg_t [1:0] i_row_cfg,
  input glb_cfg_t       i_glb_cfg,
  input logic           i_run_start,
  input logic           i_run_interleave,
  input logic           i_run_stop,
  input logic           i_stats_clear,

  // laser and reference
  output logic                o_fire,
  output logic [DITHER_W-1:0] o_fire_dither,
  output logic [        15:0] o_fire_row,
  input  logic                i_ref_valid,
  input  logic [ STAMP_W-1:0] i_ref_time,

  // shot table
  output shot_entry_t [ NUM_TAGS-1:0]              o_shot_table,
  input  logic        [NUM_PORTS-1:0]              i_early,
  input  logic        [NUM_PORTS-1:0][  TAG_W-1:0] i_early_tag,
  output logic                                     o_retire,
  output logic        [    TAG_W-1:0]              o_retire_tag,
  output logic                                     o_retire_valid_shot,
  output pass_ctx_t                                o_retire_ctx,
  output logic        [          1:0][SHOTS_W-1:0] o_valid_shots,

  // in-flight accounting
  input logic [NUM_PORTS-1:0]      i_inflight_inc,
  input logic [NUM_PORTS-1:0]      i_inflight_inc_half,
  input logic [  NUM_DEC-1:0]      i_inflight_dec,
  input logic [  NUM_DEC-1:0]      i_inflight_dec_half,
  input logic [NUM_BANKS-1:0][1:0] i_bank_busy,

  // pass control
  output logic             o_pass_start,
  output pass_info_t       o_pass_start_info,
  output logic             o_pass_end,
  output pass_info_t       o_pass_end_info,
  output logic             o_acc_active,
  output pass_ctx_t        o_acc_ctx,
  input  logic       [1:0] i_half_clear,
  input  logic             i_zoom_done,
  input  logic             i_row_closed,
  input  logic             i_row_closed_parity,

  // row control
  output logic        o_row_start,
  output logic [15:0] o_row_number,
  output logic        o_row_parity,
  output logic        o_run_busy,
  output logic        o_run_interleaved,

  // halves and parities with a live tag
  output logic [1:0] o_live_halves,
  output logic [1:0] o_live_parities,

  // statistics, interrupts and error events
  output logic       [31:0] o_stat_shots,
  output logic       [31:0] o_stat_invalid,
  output logic       [31:0] o_stat_stray,
  output logic       [31:0] o_stat_pass_wait,
  output logic              o_irq_row_done,
  output logic              o_irq_run_done,
  output logic              o_err_valid,
  output err_event_t        o_err,
  output logic [1:0][ERR_LOST_W-1:0] o_err_lost
);

  localparam int INFLIGHT_W = 16;
  localparam int INC_W = $clog2(NUM_PORTS + 1);
  localparam int DEC_W = $clog2(NUM_DEC + 1);
  localparam int DRAIN_W = $clog2(PASS_DRAIN + 1);
  localparam logic [15:0] LFSR_SEED = 16'hACE1;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_ROW_WAIT,
    SEQ_ROW_START,
    SEQ_COARSE_START,
    SEQ_FIRE,
    SEQ_END_WAIT,
    SEQ_ZOOM_WAIT,
    SEQ_RUN_END
  } seq_state_e;

  // ---------------------------------------------------------------------------
  // Run, row and pass state
  // ---------------------------------------------------------------------------
  seq_state_e                state_r;
  logic                      busy_r;
  logic                      stop_r;
  logic       [        15:0] row_next_r;
  logic       [        15:0] row_r;
  logic       [         1:0] row_open_r;
  logic       [         1:0] half_clean_r;
  logic                      zoom_ready_r;
  pass_ctx_t                 ctx_r;
  logic                      acc_active_r;
  logic                      pass_end_r;

  logic                      rows_done;
  logic                      row_go;
  logic                      coarse_go;
  logic                      fine_go;
  logic                      pass_go;
  logic                      pass_done;
  logic                      run_done;
  pass_ctx_t                 go_ctx;

  // pass settings, latched at pass start
  logic       [ SHOTS_W-1:0] shots_r;
  logic       [CYCLES_W-1:0] period_r;
  logic       [CYCLES_W-1:0] retire_time_r;
  logic       [CYCLES_W-1:0] ref_timeout_r;
  logic       [DITHER_W-1:0] dither_mask_r;
  logic       [ STAMP_W-1:0] ref_limit_r;
  row_cfg_t                  go_cfg;

  assign rows_done = stop_r || (i_glb_cfg.row_count != '0 && row_next_r == i_glb_cfg.row_count);
  assign row_go    = state_r == SEQ_ROW_WAIT && !rows_done && half_clean_r[0]
                  && !row_open_r[row_next_r[0]];
  assign coarse_go = state_r == SEQ_COARSE_START;
  assign fine_go = state_r == SEQ_ZOOM_WAIT && zoom_ready_r && half_clean_r[1];
  assign pass_go = coarse_go || fine_go;
  assign run_done = state_r == SEQ_RUN_END && row_open_r == '0;

  always_comb begin
    go_ctx        = ctx_r;
    go_ctx.half   = fine_go;
    go_ctx.pass   = fine_go ? PASS_FINE : PASS_COARSE;
    go_ctx.parity = row_r[0];
  end

  assign go_cfg = i_row_cfg[row_r[0]];

  logic unused_cfg;
  assign unused_cfg = ^{i_glb_cfg.prbs_mode, i_glb_cfg.link_err_limit, i_glb_cfg.link_recover,
                        i_glb_cfg.dma_base, go_cfg.coarse_bins, go_cfg.coarse_width,
                        go_cfg.fine_bins, go_cfg.fine_width, go_cfg.num_windows,
                        go_cfg.coarse_spads_log2, go_cfg.fine_spads_log2,
                        go_cfg.coarse_dead_span, go_cfg.fine_dead_span,
                        go_cfg.ambient_min_bins, go_cfg.min_signal, go_cfg.taps, go_cfg.num_taps,
                        go_cfg.k_thresh, go_cfg.interp_parabola, go_cfg.queue_threshold,
                        go_cfg.dump_coarse, go_cfg.dump_fine};

  // ---------------------------------------------------------------------------
  // Fire timing
  // ---------------------------------------------------------------------------
  logic                fire;
  logic                next_free;
  logic                first_shot_r;
  logic [ SHOTS_W-1:0] fired_r;
  logic [CYCLES_W-1:0] since_fire_r;
  logic [CYCLES_W-1:0] period_last;
  logic                shots_left;

  assign period_last = (period_r == '0) ? '0 : period_r - 1'b1;
  assign shots_left = fired_r != shots_r;
  assign fire        = state_r == SEQ_FIRE && shots_left && next_free
                    && (first_shot_r || since_fire_r >= period_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fired_r      <= '0;
      first_shot_r <= 1'b0;
      since_fire_r <= '0;
    end else begin
      if (pass_go) begin
        fired_r      <= '0;
        first_shot_r <= 1'b1;
      end else if (fire) begin
        fired_r      <= fired_r + 1'b1;
        first_shot_r <= 1'b0;
      end
      if (fire) since_fire_r <= '0;
      else if (since_fire_r != '1) since_fire_r <= since_fire_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Dither LFSR, x^16 + x^14 + x^13 + x^11 + 1
  // ---------------------------------------------------------------------------
  logic [        15:0] lfsr_r;
  logic [        15:0] lfsr_nxt;
  logic                fire_r;
  logic [DITHER_W-1:0] fire_dither_r;
  logic [        15:0] fire_row_r;
  logic [DITHER_W-1:0] dither;

  assign lfsr_nxt = {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
  assign dither   = lfsr_nxt[DITHER_W-1:0] & dither_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r        <= LFSR_SEED;
      fire_r        <= 1'b0;
      fire_dither_r <= '0;
      fire_row_r    <= '0;
    end else begin
      lfsr_r <= lfsr_nxt;
      fire_r <= fire;
      if (fire) begin
        fire_dither_r <= dither;
        fire_row_r    <= row_r;
      end
    end
  end

  // gated by the reset, so a random start value of fire_r never reaches the
  // laser before the first reset edge clears it
  assign o_fire        = fire_r && i_rst_n;
  assign o_fire_dither = fire_dither_r;
  assign o_fire_row    = fire_row_r;

  // ---------------------------------------------------------------------------
  // Shot table
  // ---------------------------------------------------------------------------
  logic                any_live;
  logic                retire;
  logic                retire_valid;
  pass_ctx_t           retire_ctx;
  logic      [TAG_W:0] invalid_inc;
  logic                stray;

  mlh_shot_table #(
    .NUM_PORTS(NUM_PORTS)
  ) u_shot_table (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_fire             (fire),
    .i_fire_ctx         (ctx_r),
    .i_fire_dither      (dither),
    .o_next_free        (next_free),
    .i_retire_time      (retire_time_r),
    .i_ref_timeout      (ref_timeout_r),
    .i_ref_limit        (ref_limit_r),
    .i_row_parity       (row_r[0]),
    .i_ref_valid        (i_ref_valid),
    .i_ref_time         (i_ref_time),
    .i_early            (i_early),
    .i_early_tag        (i_early_tag),
    .o_shot_table       (o_shot_table),
    .o_any_live         (any_live),
    .o_retire           (retire),
    .o_retire_tag       (o_retire_tag),
    .o_retire_valid_shot(retire_valid),
    .o_retire_ctx       (retire_ctx),
    .o_invalid_inc      (invalid_inc),
    .o_stray            (stray),
    .o_err_valid        (o_err_valid),
    .o_err              (o_err),
    .o_err_lost         (o_err_lost)
  );

  assign o_retire            = retire;
  assign o_retire_valid_shot = retire_valid;
  assign o_retire_ctx        = retire_ctx;

  // ---------------------------------------------------------------------------
  // Run mode and live tags
  // ---------------------------------------------------------------------------
  logic       interleaved_r;
  logic [1:0] tag_halves;
  logic [1:0] tag_parities;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) interleaved_r <= 1'b0;
    else if (state_r == SEQ_IDLE && i_run_start) interleaved_r <= i_run_interleave;
  end

  always_comb begin
    tag_halves   = '0;
    tag_parities = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (o_shot_table[t].live) begin
        tag_halves[o_shot_table[t].ctx.half]     = 1'b1;
        tag_parities[o_shot_table[t].ctx.parity] = 1'b1;
      end
    end
  end

  assign o_run_interleaved = interleaved_r;
  assign o_live_halves     = (tag_halves != '0) ? tag_halves : 2'(1) << ctx_r.half;
  assign o_live_parities   = (tag_parities != '0) ? tag_parities : 2'(1) << ctx_r.parity;

  // ---------------------------------------------------------------------------
  // In-flight count per half
  // ---------------------------------------------------------------------------
  // The sums are registered before the counters, so a half is idle only when
  // both its counter and the sums on their way to it are zero.
  logic [1:0][     INC_W-1:0] inc_sum_r;
  logic [1:0][     DEC_W-1:0] dec_sum_r;
  logic [1:0][INFLIGHT_W-1:0] inflight_r;
  logic [1:0]                 half_idle;
  logic [1:0]                 half_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_sum_r  <= '0;
      dec_sum_r  <= '0;
      inflight_r <= '0;
    end else begin
      inc_sum_r[0] <= INC_W'($countones(i_inflight_inc & ~i_inflight_inc_half));
      inc_sum_r[1] <= INC_W'($countones(i_inflight_inc & i_inflight_inc_half));
      dec_sum_r[0] <= DEC_W'($countones(i_inflight_dec & ~i_inflight_dec_half));
      dec_sum_r[1] <= DEC_W'($countones(i_inflight_dec & i_inflight_dec_half));
      for (int h = 0; h < 2; h++) begin
        inflight_r[h] <= inflight_r[h] + INFLIGHT_W'(inc_sum_r[h]) - INFLIGHT_W'(dec_sum_r[h]);
      end
    end
  end

  always_comb begin
    half_busy = '0;
    for (int b = 0; b < NUM_BANKS; b++) half_busy = half_busy | i_bank_busy[b];
    for (int h = 0; h < 2; h++) begin
      half_idle[h] = inflight_r[h] == '0 && inc_sum_r[h] == '0 && dec_sum_r[h] == '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass end
  // ---------------------------------------------------------------------------
  logic [DRAIN_W-1:0]              since_retire_r;
  logic [        1:0][SHOTS_W-1:0] valid_count_r;

  assign pass_done = state_r == SEQ_END_WAIT && !any_live && !retire
                  && since_retire_r == DRAIN_W'(PASS_DRAIN)
                  && half_idle[ctx_r.half] && !half_busy[ctx_r.half];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_retire_r <= '0;
      valid_count_r  <= '0;
    end else begin
      if (retire) since_retire_r <= '0;
      else if (since_retire_r != DRAIN_W'(PASS_DRAIN)) since_retire_r <= since_retire_r + 1'b1;
      for (int h = 0; h < 2; h++) begin
        if (pass_go && go_ctx.half == 1'(h)) begin
          valid_count_r[h] <= '0;
        end else if (retire && retire_valid && retire_ctx.half == 1'(h)) begin
          valid_count_r[h] <= valid_count_r[h] + 1'b1;
        end
      end
    end
  end

  assign o_valid_shots = valid_count_r;

  // ---------------------------------------------------------------------------
  // Sequencer state machine
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= SEQ_IDLE;
      busy_r       <= 1'b0;
      stop_r       <= 1'b0;
      row_next_r   <= '0;
      row_r        <= '0;
      ctx_r        <= '0;
      acc_active_r <= 1'b0;
    end else begin
      if (i_run_stop && busy_r) stop_r <= 1'b1;

      unique case (state_r)
        SEQ_IDLE: begin
          if (i_run_start) begin
            state_r    <= SEQ_ROW_WAIT;
            busy_r     <= 1'b1;
            stop_r     <= 1'b0;
            row_next_r <= '0;
          end
        end

        SEQ_ROW_WAIT: begin
          if (rows_done) begin
            state_r <= SEQ_RUN_END;
          end else if (row_go) begin
            state_r    <= SEQ_ROW_START;
            row_r      <= row_next_r;
            row_next_r <= row_next_r + 1'b1;
          end
        end

        // the active set of the new row is loaded at the end of this cycle
        SEQ_ROW_START: begin
          state_r <= SEQ_COARSE_START;
        end

        SEQ_COARSE_START: begin
          state_r <= SEQ_FIRE;
          ctx_r   <= go_ctx;
        end

        SEQ_FIRE: begin
          if (!shots_left) state_r <= SEQ_END_WAIT;
        end

        SEQ_END_WAIT: begin
          if (pass_done) begin
            state_r <= (ctx_r.pass == PASS_COARSE) ? SEQ_ZOOM_WAIT : SEQ_ROW_WAIT;
          end
        end

        SEQ_ZOOM_WAIT: begin
          if (fine_go) begin
            state_r <= SEQ_FIRE;
            ctx_r   <= go_ctx;
          end
        end

        SEQ_RUN_END: begin
          if (run_done) begin
            state_r <= SEQ_IDLE;
            busy_r  <= 1'b0;
          end
        end

        default: state_r <= SEQ_IDLE;
      endcase

      if (pass_go) acc_active_r <= 1'b1;
      else if (pass_end_r) acc_active_r <= 1'b0;
    end
  end

  // pass settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shots_r       <= '0;
      period_r      <= '0;
      retire_time_r <= '0;
      ref_timeout_r <= '0;
      dither_mask_r <= '0;
      ref_limit_r   <= '0;
    end else if (pass_go) begin
      shots_r       <= fine_go ? go_cfg.fine_shots : go_cfg.coarse_shots;
      period_r      <= go_cfg.shot_period;
      retire_time_r <= go_cfg.retire_time;
      ref_timeout_r <= go_cfg.ref_timeout;
      dither_mask_r <= go_cfg.dither_mask;
      ref_limit_r   <= go_cfg.ref_limit;
    end
  end

  // ---------------------------------------------------------------------------
  // Half, zoom and row gates
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_clean_r <= '0;
      zoom_ready_r <= 1'b0;
      row_open_r   <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (pass_go && go_ctx.half == 1'(h)) half_clean_r[h] <= 1'b0;
        else if (i_half_clear[h]) half_clean_r[h] <= 1'b1;
      end

      if (fine_go || (state_r == SEQ_IDLE && i_run_start)) zoom_ready_r <= 1'b0;
      else if (i_zoom_done) zoom_ready_r <= 1'b1;

      for (int p = 0; p < 2; p++) begin
        if (row_go && row_next_r[0] == 1'(p)) row_open_r[p] <= 1'b1;
        else if (i_row_closed && i_row_closed_parity == 1'(p)) row_open_r[p] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pulses and pass records
  // ---------------------------------------------------------------------------
  logic       row_start_r;
  logic       pass_start_r;
  logic       irq_row_r;
  logic       irq_run_r;
  pass_info_t pass_start_info_r;
  pass_info_t pass_end_info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_start_r  <= 1'b0;
      pass_start_r <= 1'b0;
      pass_end_r   <= 1'b0;
      irq_row_r    <= 1'b0;
      irq_run_r    <= 1'b0;
    end else begin
      row_start_r  <= row_go;
      pass_start_r <= pass_go;
      pass_end_r   <= pass_done;
      irq_row_r    <= i_row_closed;
      irq_run_r    <= run_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pass_go) begin
      pass_start_info_r.row         <= row_r;
      pass_start_info_r.valid_shots <= '0;
      pass_start_info_r.ctx         <= go_ctx;
    end
    if (pass_done) begin
      pass_end_info_r.row         <= row_r;
      pass_end_info_r.valid_shots <= valid_count_r[ctx_r.half];
      pass_end_info_r.ctx         <= ctx_r;
    end
  end

  assign o_row_start       = row_start_r;
  assign o_row_number      = row_r;
  assign o_row_parity      = row_r[0];
  assign o_run_busy        = busy_r;
  assign o_pass_start      = pass_start_r;
  assign o_pass_start_info = pass_start_info_r;
  assign o_pass_end        = pass_end_r;
  assign o_pass_end_info   = pass_end_info_r;
  assign o_acc_active      = acc_active_r;
  assign o_acc_ctx         = ctx_r;
  assign o_irq_row_done    = irq_row_r;
  assign o_irq_run_done    = irq_run_r;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  logic stray_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stray_r <= 1'b0;
    else stray_r <= stray;
  end

  mlh_sat_counter u_cnt_shots (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (fire_r),
    .o_count(o_stat_shots)
  );

  mlh_sat_counter #(
    .INC_W(TAG_W + 1)
  ) u_cnt_invalid (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (invalid_inc),
    .o_count(o_stat_invalid)
  );

  assign o_stat_pass_wait = '0;

  mlh_sat_counter u_cnt_stray (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (stray_r),
    .o_count(o_stat_stray)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inflight_r[0] + INFLIGHT_W'(inc_sum_r[0]) >= INFLIGHT_W'(dec_sum_r[0])
    && inflight_r[1] + INFLIGHT_W'(inc_sum_r[1]) >= INFLIGHT_W'(dec_sum_r[1]));

  a_fire_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> acc_active_r);

  a_pass_start_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_go |-> half_clean_r[go_ctx.half]);

  a_row_not_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_go |-> !row_open_r[row_next_r[0]]);

  a_end_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_done |-> acc_active_r && !shots_left);
`endif

endmodule
