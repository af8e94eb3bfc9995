// =============================================================================
// mlh_regs_check.sv : sequenced commit check of the shadow set
// =============================================================================

module mlh_regs_check
  import mlh_pkg::*;
  import mlh_regmap_pkg::*;
#(
    parameter int NUM_PIXELS = 128,
    parameter int NUM_ECHOES = 4
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_start,
    input  row_cfg_t                             i_row_cfg,
    input  logic     [NUM_PIXELS-1:0][CAL_W-1:0] i_cal,
    output logic                                 o_busy,
    output logic                                 o_done,
    output logic     [ NUM_RULES-1:0]            o_rules
);

  localparam int PIX_IDX_W = $clog2(NUM_PIXELS);
  localparam int FINE_SPAN_W = FINE_BINS_W + 4;

  typedef enum logic [2:0] {
    CHK_IDLE,
    CHK_SCAN,
    CHK_DRAIN,
    CHK_SUM,
    CHK_RULES
  } chk_state_e;

  chk_state_e                    state_r;
  logic        [  PIX_IDX_W-1:0] index_r;
  logic                          sample_valid_r;
  logic signed [      CAL_W-1:0] sample_r;
  logic signed [      CAL_W-1:0] cal_max_r;
  logic        [RANGE_SUM_W-1:0] base_r;
  logic        [RANGE_SUM_W-1:0] total_r;
  logic                          done_r;
  logic        [  NUM_RULES-1:0] rules_r;

  logic        [RANGE_SUM_W-1:0] coarse_range;
  logic        [FINE_SPAN_W-1:0] fine_span;
  logic        [FINE_SPAN_W-1:0] coarse_bin;
  logic        [  NUM_RULES-1:0] rules;
  logic                          unused_cfg;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CHK_IDLE;
      index_r <= '0;
    end else begin
      case (state_r)
        CHK_IDLE: begin
          index_r <= '0;
          if (i_start) begin
            state_r <= CHK_SCAN;
          end
        end
        CHK_SCAN: begin
          index_r <= index_r + 1'b1;
          if (index_r == PIX_IDX_W'(NUM_PIXELS - 1)) begin
            state_r <= CHK_DRAIN;
          end
        end
        CHK_DRAIN: state_r <= CHK_SUM;
        CHK_SUM:   state_r <= CHK_RULES;
        default:   state_r <= CHK_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Largest calibration offset, one entry a cycle
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= 1'b0;
    end else begin
      sample_valid_r <= (state_r == CHK_SCAN);
    end
  end

  // The running maximum starts at zero, so a table of negative offsets
  // adds nothing to the range sum.
  always_ff @(posedge i_clk) begin
    sample_r <= i_cal[index_r];
    if (state_r == CHK_IDLE) begin
      cal_max_r <= '0;
    end else if (sample_valid_r && (sample_r > cal_max_r)) begin
      cal_max_r <= sample_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Range sum
  // ---------------------------------------------------------------------------
  assign coarse_range = (RANGE_SUM_W'(i_row_cfg.coarse_bins) << 4) << i_row_cfg.coarse_width;

  always_ff @(posedge i_clk) begin
    base_r  <= coarse_range + RANGE_SUM_W'(i_row_cfg.dither_mask) +
               RANGE_SUM_W'(i_row_cfg.ref_limit);
    total_r <= base_r + RANGE_SUM_W'(unsigned'(cal_max_r));
  end

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------
  assign unused_cfg = ^i_row_cfg;
  assign fine_span  = FINE_SPAN_W'(i_row_cfg.fine_bins) << i_row_cfg.fine_width;
  assign coarse_bin = FINE_SPAN_W'(16) << i_row_cfg.coarse_width;

  always_comb begin
    rules = '0;
    rules[RULE_COARSE_BINS]  = (i_row_cfg.coarse_bins < COARSE_BINS_W'(COARSE_BINS_MIN)) ||
                               (i_row_cfg.coarse_bins > COARSE_BINS_W'(COARSE_BINS_MAX));
    rules[RULE_FINE_BINS]    = (i_row_cfg.fine_bins < FINE_BINS_W'(FINE_BINS_MIN)) ||
                               (i_row_cfg.fine_bins > FINE_BINS_W'(FINE_BINS_MAX));
    rules[RULE_COARSE_SHOTS] = (i_row_cfg.coarse_shots < SHOTS_W'(SHOTS_MIN)) ||
                               (i_row_cfg.coarse_shots > SHOTS_W'(SHOTS_MAX));
    rules[RULE_FINE_SHOTS]   = (i_row_cfg.fine_shots < SHOTS_W'(SHOTS_MIN)) ||
                               (i_row_cfg.fine_shots > SHOTS_W'(SHOTS_MAX));
    rules[RULE_WINDOWS] = (i_row_cfg.num_windows == '0) || (i_row_cfg.num_windows > 3'(NUM_ECHOES));
    rules[RULE_TAPS] = (i_row_cfg.num_taps == '0) || (i_row_cfg.num_taps > 4'(NUM_TAPS));
    rules[RULE_SPADS]        = (i_row_cfg.coarse_spads_log2 > SPADS_LOG_W'(SPADS_LOG2_MAX)) ||
                               (i_row_cfg.fine_spads_log2 > SPADS_LOG_W'(SPADS_LOG2_MAX));
    rules[RULE_RANGE] = (total_r > RANGE_SUM_W'(STEPS_MAX));
    rules[RULE_REF_TIMEOUT] = (i_row_cfg.ref_timeout >= i_row_cfg.shot_period);
    rules[RULE_RETIRE] = (i_row_cfg.retire_time <= i_row_cfg.ref_timeout);
    rules[RULE_FINE_SPAN] = (fine_span < coarse_bin);
    rules[RULE_DEAD_SPAN] = (i_row_cfg.coarse_dead_span > COARSE_BINS_W'(DEAD_SPAN_MAX));
    rules[RULE_MIN_SIGNAL] = (i_row_cfg.min_signal == '0);
    rules[RULE_COINC]        = i_row_cfg.coinc_en &&
                               ((i_row_cfg.coinc_min < COINC_MIN_LO) ||
                                (i_row_cfg.coinc_min > COINC_MIN_HI) ||
                                (i_row_cfg.coarse_dead_span == '0) ||
                                (i_row_cfg.fine_dead_span == '0));
    rules[RULE_GHOST]        = i_row_cfg.ghost_en &&
                               ((i_row_cfg.ghost_span == '0) ||
                                (i_row_cfg.ghost_span > GHOST_SPAN_W'(GHOST_SPAN_MAX)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r  <= 1'b0;
      rules_r <= '0;
    end else begin
      done_r <= (state_r == CHK_RULES);
      if (state_r == CHK_RULES) begin
        rules_r <= rules;
      end
    end
  end

  assign o_busy  = (state_r != CHK_IDLE);
  assign o_done  = done_r;
  assign o_rules = rules_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == CHK_IDLE))
  else $error("commit check started while busy");
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(index_r) < NUM_PIXELS);
`endif

endmodule
