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
  input logic [1:0][INFLIGHT_REJECT_W-1:0] i_reject_dec,
  input logic [NUM_BANKS-1:0][1:0] i_bank_busy,

  // pass control
  output logic             o_pass_start,
  output pass_info_t       o_pass_start_info,
  output logic             o_pass_end,
  output pass_info_t       o_pass_end_info,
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

  // pass of the current pair that is started next, or fires
  typedef enum logic [1:0] {
    STEP_FIRST_COARSE,
    STEP_SECOND_COARSE,
    STEP_FIRST_FINE,
    STEP_SECOND_FINE
  } pair_step_e;

  // ---------------------------------------------------------------------------
  // Run, row and pass state
  // ---------------------------------------------------------------------------
  seq_state_e                state_r;
  pair_step_e                step_r;
  logic                      busy_r;
  logic                      stop_r;
  logic                      interleaved_r;
  logic       [        15:0] row_next_r;
  logic       [        15:0] row_r;
  logic       [        15:0] first_row_r;
  logic       [        15:0] second_row_r;
  logic                      paired_r;
  logic                      deferred_r;
  logic                      after_dump_r;
  logic       [         1:0] row_open_r;
  logic       [         1:0] half_clean_r;
  logic       [         1:0] zoom_credit_r;
  pass_ctx_t                 ctx_r;

  logic                      rows_done;
  logic                      row_go;
  logic                      coarse_go;
  logic                      fine_go;
  logic                      pass_go;
  logic                      pass_done;
  logic                      run_done;
  logic                      run_begin;
  logic                      fire_done;
  logic                      second_step;
  logic                      go_dump;
  logic                      defer_go;
  logic                      none_open;
  logic       [        15:0] go_row;
  pass_ctx_t                 go_ctx;
  logic                      next_half;
  logic       [         1:0] pass_open;
  pass_ctx_t                 end_ctx;

  // settings of each half's pass, from the pass records
  logic       [         1:0][CYCLES_W-1:0] retire_last;
  logic       [         1:0][CYCLES_W-1:0] timeout_last;
  logic       [         1:0][ STAMP_W-1:0] ref_limit;

  row_cfg_t                  go_cfg;
  logic       [ SHOTS_W-1:0] go_shots;

  assign rows_done   = stop_r || (i_glb_cfg.row_count != '0 && row_next_r == i_glb_cfg.row_count);
  assign run_begin   = state_r == SEQ_IDLE && i_run_start;
  assign second_step = step_r == STEP_SECOND_COARSE || step_r == STEP_SECOND_FINE;
  assign go_row      = second_step ? second_row_r : first_row_r;
  assign go_cfg      = i_row_cfg[go_row[0]];
  assign go_dump     = go_cfg.dump_coarse;
  assign go_shots    = fine_go ? go_cfg.fine_shots : go_cfg.coarse_shots;
  assign none_open   = pass_open == '0;

  // The active set of a row is loaded in the cycle of its row start, so the
  // dump bit of a second row is read first in the cycle after it.
  assign defer_go    = interleaved_r && state_r == SEQ_COARSE_START
                    && step_r == STEP_SECOND_COARSE && !deferred_r && go_dump;

  always_comb begin
    if (!interleaved_r) begin
      row_go    = state_r == SEQ_ROW_WAIT && !rows_done && half_clean_r[0]
               && !row_open_r[row_next_r[0]];
      coarse_go = state_r == SEQ_COARSE_START;
    end else begin
      row_go    = state_r == SEQ_ROW_WAIT && !rows_done && !row_open_r[row_next_r[0]]
               && (step_r == STEP_SECOND_COARSE || !after_dump_r || none_open);
      coarse_go = state_r == SEQ_COARSE_START && !defer_go && half_clean_r[next_half]
               && (!go_dump || none_open);
    end
  end

  assign fine_go   = state_r == SEQ_ZOOM_WAIT && zoom_credit_r[go_row[0]]
                  && half_clean_r[next_half];
  assign pass_go   = coarse_go || fine_go;
  assign run_done  = state_r == SEQ_RUN_END && row_open_r == '0;

  always_comb begin
    go_ctx        = ctx_r;
    go_ctx.half   = next_half;
    go_ctx.pass   = fine_go ? PASS_FINE : PASS_COARSE;
    go_ctx.parity = go_row[0];
  end

  logic unused_cfg;
  assign unused_cfg = ^{i_glb_cfg.prbs_mode, i_glb_cfg.link_err_limit, i_glb_cfg.link_recover,
                        i_glb_cfg.dma_base, i_glb_cfg.coinc_hold, go_cfg.coarse_bins,
                        go_cfg.coarse_width,
                        go_cfg.fine_bins, go_cfg.fine_width, go_cfg.num_windows,
                        go_cfg.coarse_spads_log2, go_cfg.fine_spads_log2,
                        go_cfg.coarse_dead_span, go_cfg.fine_dead_span,
                        go_cfg.ambient_min_bins, go_cfg.min_signal, go_cfg.taps, go_cfg.num_taps,
                        go_cfg.k_thresh, go_cfg.interp_parabola, go_cfg.queue_threshold,
                        go_cfg.dump_fine, go_cfg.coinc_en, go_cfg.coinc_min,
                        go_cfg.coinc_window, go_cfg.totals_beat, go_cfg.ghost_en,
                        go_cfg.ghost_thresh, go_cfg.ghost_ratio, go_cfg.ghost_span,
                        go_cfg.ghost_tol};

  // ---------------------------------------------------------------------------
  // Fire timing, dither and pass wait
  // ---------------------------------------------------------------------------
  logic                firing;
  logic                fire;
  logic [DITHER_W-1:0] dither;
  logic                next_free;
  logic                shots_left;

  assign firing    = state_r == SEQ_FIRE;
  assign fire_done = firing && !shots_left;

  mlh_shot_fire u_shot_fire (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_run_begin     (run_begin),
    .i_interleaved   (interleaved_r),
    .i_pass_go       (pass_go),
    .i_pass_shots    (go_shots),
    .i_shot_period   (go_cfg.shot_period),
    .i_dither_mask   (go_cfg.dither_mask),
    .i_pass_row      (go_row),
    .i_firing        (firing),
    .i_next_free     (next_free),
    .o_shot          (fire),
    .o_shot_dither   (dither),
    .o_shots_left    (shots_left),
    .o_fire          (o_fire),
    .o_fire_dither   (o_fire_dither),
    .o_fire_row      (o_fire_row),
    .i_stats_clear   (i_stats_clear),
    .o_stat_shots    (o_stat_shots),
    .o_stat_pass_wait(o_stat_pass_wait)
  );

  // ---------------------------------------------------------------------------
  // Shot table
  // ---------------------------------------------------------------------------
  logic                retire;
  logic                retire_valid;
  pass_ctx_t           retire_ctx;
  logic      [TAG_W:0] invalid_inc;
  logic                stray;
  logic                stray_parity;
  logic      [    1:0] tag_halves;
  logic      [    1:0] tag_parities;

  // a stray strobe goes to the pass that fires in an interleaved run
  assign stray_parity = interleaved_r ? ctx_r.parity : row_r[0];

  mlh_shot_table #(
    .NUM_PORTS(NUM_PORTS)
  ) u_shot_table (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_fire             (fire),
    .i_fire_ctx         (ctx_r),
    .i_fire_dither      (dither),
    .o_next_free        (next_free),
    .i_retire_last      (retire_last),
    .i_timeout_last     (timeout_last),
    .i_ref_limit        (ref_limit),
    .i_stray_parity     (stray_parity),
    .i_ref_valid        (i_ref_valid),
    .i_ref_time         (i_ref_time),
    .i_early            (i_early),
    .i_early_tag        (i_early_tag),
    .o_shot_table       (o_shot_table),
    .o_live_halves      (tag_halves),
    .o_live_parities    (tag_parities),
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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) interleaved_r <= 1'b0;
    else if (run_begin) interleaved_r <= i_run_interleave;
  end

  assign o_run_interleaved = interleaved_r;
  assign o_live_halves     = (tag_halves != '0) ? tag_halves : 2'(1) << ctx_r.half;
  assign o_live_parities   = (tag_parities != '0) ? tag_parities : 2'(1) << ctx_r.parity;

  // ---------------------------------------------------------------------------
  // Pass records, in-flight counts and pass end
  // ---------------------------------------------------------------------------
  mlh_pass_track #(
    .NUM_PORTS(NUM_PORTS),
    .NUM_DEC  (NUM_DEC)
  ) u_pass_track (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_run_begin        (run_begin),
    .i_pass_go          (pass_go),
    .i_pass_ctx         (go_ctx),
    .i_pass_row         (go_row),
    .i_retire_time      (go_cfg.retire_time),
    .i_ref_timeout      (go_cfg.ref_timeout),
    .i_ref_limit        (go_cfg.ref_limit),
    .i_fire             (fire),
    .i_fire_done        (fire_done),
    .i_fire_half        (ctx_r.half),
    .o_next_half        (next_half),
    .o_open             (pass_open),
    .i_live_halves      (tag_halves),
    .i_retire           (retire),
    .i_retire_valid     (retire_valid),
    .i_retire_half      (retire_ctx.half),
    .o_retire_last      (retire_last),
    .o_timeout_last     (timeout_last),
    .o_ref_limit        (ref_limit),
    .o_valid_shots      (o_valid_shots),
    .i_inflight_inc     (i_inflight_inc),
    .i_inflight_inc_half(i_inflight_inc_half),
    .i_inflight_dec     (i_inflight_dec),
    .i_inflight_dec_half(i_inflight_dec_half),
    .i_reject_dec       (i_reject_dec),
    .i_bank_busy        (i_bank_busy),
    .o_pass_done        (pass_done),
    .o_end_ctx          (end_ctx),
    .o_pass_end         (o_pass_end),
    .o_pass_end_info    (o_pass_end_info)
  );

  // ---------------------------------------------------------------------------
  // Sequencer state machine
  // ---------------------------------------------------------------------------
  // Without interleaving a pass is chosen after the one before it has ended.
  // An interleaved run chooses it in the cycle after the last shot of the one
  // before it, and steps through the pair C(r), C(r+1), F(r), F(r+1).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= SEQ_IDLE;
      step_r       <= STEP_FIRST_COARSE;
      busy_r       <= 1'b0;
      stop_r       <= 1'b0;
      row_next_r   <= '0;
      row_r        <= '0;
      first_row_r  <= '0;
      second_row_r <= '0;
      paired_r     <= 1'b0;
      deferred_r   <= 1'b0;
      after_dump_r <= 1'b0;
      ctx_r        <= '0;
    end else begin
      if (i_run_stop && busy_r) stop_r <= 1'b1;

      unique case (state_r)
        SEQ_IDLE: begin
          if (i_run_start) begin
            state_r      <= SEQ_ROW_WAIT;
            step_r       <= STEP_FIRST_COARSE;
            busy_r       <= 1'b1;
            stop_r       <= 1'b0;
            row_next_r   <= '0;
            paired_r     <= 1'b0;
            deferred_r   <= 1'b0;
            after_dump_r <= 1'b0;
          end
        end

        // a second row that can't start leaves the first row alone
        SEQ_ROW_WAIT: begin
          if (rows_done) begin
            if (step_r == STEP_SECOND_COARSE) begin
              state_r <= SEQ_ZOOM_WAIT;
              step_r  <= STEP_FIRST_FINE;
            end else begin
              state_r <= SEQ_RUN_END;
            end
          end else if (row_go) begin
            state_r    <= SEQ_ROW_START;
            row_r      <= row_next_r;
            row_next_r <= row_next_r + 1'b1;
            if (step_r == STEP_SECOND_COARSE) begin
              second_row_r <= row_next_r;
              paired_r     <= 1'b1;
            end else begin
              first_row_r  <= row_next_r;
              after_dump_r <= 1'b0;
            end
          end
        end

        // the active set of the new row is loaded at the end of this cycle
        SEQ_ROW_START: begin
          state_r <= SEQ_COARSE_START;
        end

        // a second row with a coarse dump waits until the first has fired
        SEQ_COARSE_START: begin
          if (defer_go) begin
            state_r    <= SEQ_ZOOM_WAIT;
            step_r     <= STEP_FIRST_FINE;
            deferred_r <= 1'b1;
          end else if (coarse_go) begin
            state_r <= SEQ_FIRE;
          end
        end

        SEQ_FIRE: begin
          if (!shots_left) begin
            if (!interleaved_r) begin
              state_r <= SEQ_END_WAIT;
            end else begin
              unique case (step_r)
                STEP_FIRST_COARSE: begin
                  if (go_dump || rows_done) begin
                    state_r <= SEQ_ZOOM_WAIT;
                    step_r  <= STEP_FIRST_FINE;
                  end else begin
                    state_r <= SEQ_ROW_WAIT;
                    step_r  <= STEP_SECOND_COARSE;
                  end
                end
                STEP_SECOND_COARSE: begin
                  state_r <= SEQ_ZOOM_WAIT;
                  step_r  <= deferred_r ? STEP_SECOND_FINE : STEP_FIRST_FINE;
                end
                STEP_FIRST_FINE: begin
                  if (deferred_r) begin
                    state_r <= SEQ_COARSE_START;
                    step_r  <= STEP_SECOND_COARSE;
                  end else if (paired_r) begin
                    state_r <= SEQ_ZOOM_WAIT;
                    step_r  <= STEP_SECOND_FINE;
                  end else begin
                    state_r      <= SEQ_ROW_WAIT;
                    step_r       <= STEP_FIRST_COARSE;
                    after_dump_r <= go_dump;
                  end
                end
                default: begin
                  state_r      <= SEQ_ROW_WAIT;
                  step_r       <= STEP_FIRST_COARSE;
                  after_dump_r <= deferred_r;
                  paired_r     <= 1'b0;
                  deferred_r   <= 1'b0;
                end
              endcase
            end
          end
        end

        SEQ_END_WAIT: begin
          if (pass_done) begin
            if (ctx_r.pass == PASS_COARSE) begin
              state_r <= SEQ_ZOOM_WAIT;
              step_r  <= STEP_FIRST_FINE;
            end else begin
              state_r <= SEQ_ROW_WAIT;
              step_r  <= STEP_FIRST_COARSE;
            end
          end
        end

        SEQ_ZOOM_WAIT: begin
          if (fine_go) state_r <= SEQ_FIRE;
        end

        SEQ_RUN_END: begin
          if (run_done) begin
            state_r <= SEQ_IDLE;
            busy_r  <= 1'b0;
          end
        end

        default: state_r <= SEQ_IDLE;
      endcase

      if (pass_go) ctx_r <= go_ctx;
    end
  end

  // ---------------------------------------------------------------------------
  // Half, zoom and row gates
  // ---------------------------------------------------------------------------
  // Zoom dones come in the order of the coarse pass ends. In an interleaved
  // run each one is credited to the parity of the oldest ended coarse pass
  // still without one, and without interleaving to any fine pass.
  logic [1:0] zoom_queue_r;
  logic [1:0] zoom_waiting_r;
  logic [1:0] queue_shift;
  logic [1:0] waiting_shift;
  logic       zoom_push;
  logic       zoom_pop;
  logic [1:0] credit_set;
  logic [1:0] credit_clear;

  assign zoom_push = interleaved_r && pass_done && end_ctx.pass == PASS_COARSE;
  assign zoom_pop  = interleaved_r && i_zoom_done && zoom_waiting_r[0];

  always_comb begin
    credit_set   = '0;
    credit_clear = '0;
    if (!interleaved_r) begin
      if (i_zoom_done) credit_set = 2'b11;
      if (fine_go) credit_clear = 2'b11;
    end else begin
      if (zoom_pop) credit_set[zoom_queue_r[0]] = 1'b1;
      if (fine_go) credit_clear[go_row[0]] = 1'b1;
    end
    if (run_begin) credit_clear = 2'b11;
  end

  // two-entry queue of ended coarse passes, entry 0 the oldest
  always_comb begin
    queue_shift   = zoom_queue_r;
    waiting_shift = zoom_waiting_r;
    if (zoom_pop) begin
      queue_shift[0] = zoom_queue_r[1];
      waiting_shift  = {1'b0, zoom_waiting_r[1]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_clean_r   <= '0;
      zoom_credit_r  <= '0;
      zoom_queue_r   <= '0;
      zoom_waiting_r <= '0;
      row_open_r     <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (pass_go && go_ctx.half == 1'(h)) half_clean_r[h] <= 1'b0;
        else if (i_half_clear[h]) half_clean_r[h] <= 1'b1;
      end

      for (int p = 0; p < 2; p++) begin
        if (credit_clear[p]) zoom_credit_r[p] <= 1'b0;
        else if (credit_set[p]) zoom_credit_r[p] <= 1'b1;
      end

      if (run_begin) begin
        zoom_waiting_r <= '0;
      end else begin
        zoom_waiting_r <= waiting_shift;
        zoom_queue_r   <= queue_shift;
        if (zoom_push && !waiting_shift[0]) begin
          zoom_waiting_r[0] <= 1'b1;
          zoom_queue_r[0]   <= end_ctx.parity;
        end else if (zoom_push) begin
          zoom_waiting_r[1] <= 1'b1;
          zoom_queue_r[1]   <= end_ctx.parity;
        end
      end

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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_start_r  <= 1'b0;
      pass_start_r <= 1'b0;
      irq_row_r    <= 1'b0;
      irq_run_r    <= 1'b0;
    end else begin
      row_start_r  <= row_go;
      pass_start_r <= pass_go;
      irq_row_r    <= i_row_closed;
      irq_run_r    <= run_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pass_go) begin
      pass_start_info_r.row         <= go_row;
      pass_start_info_r.valid_shots <= '0;
      pass_start_info_r.ctx         <= go_ctx;
    end
  end

  assign o_row_start       = row_start_r;
  assign o_row_number      = row_r;
  assign o_row_parity      = row_r[0];
  assign o_run_busy        = busy_r;
  assign o_pass_start      = pass_start_r;
  assign o_pass_start_info = pass_start_info_r;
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

  mlh_sat_counter #(
    .INC_W(TAG_W + 1)
  ) u_cnt_invalid (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (invalid_inc),
    .o_count(o_stat_invalid)
  );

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
  a_pass_start_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_go |-> half_clean_r[go_ctx.half]);

  a_row_not_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_go |-> !row_open_r[row_next_r[0]]);

  a_release_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_go && !interleaved_r |-> go_ctx.half == fine_go && none_open);

  a_zoom_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zoom_push |-> !waiting_shift[1]);
`endif

endmodule
