// =============================================================================
// mlh_pileup_live.sv : live count and correction of the pile-up lane
// =============================================================================

module mlh_pileup_live
  import mlh_pkg::*;
  import mlh_lane_pkg::*;
#(
    localparam int NB          = BINS_PER_WORD,
    localparam int E_W         = BIN_W + BIN_IDX_W + 1 + SEED_FRAC_W,  // seed, UQ22.8
    localparam int SPAN_W      = $clog2(DEAD_MAX + 1),
    localparam int FINE_SPAN_W = FINE_BINS_W + 3                       // fine dead span in steps
) (
    input logic i_clk,
    input logic i_rst_n,  // assertions only
    input logic i_en,     // pipeline advances

    // head of the input buffer, at its pop
    input logic                               i_fine,
    input logic [    SHOTS_W-1:0]             i_coarse_denom,  // of the head's zoom entry
    input logic [         NB-1:0][SEED_W-1:0] i_dead,
    input logic [  BIN_IDX_W-2:0]             i_word,
    input logic [    STAMP_W-1:0]             i_win_start,     // of the head's window
    input logic                               i_win_valid,
    input logic [     SPAN_W-1:0]             i_span,          // L of the head's pass
    input logic [FINE_SPAN_W-1:0]             i_fine_steps,    // X, fine dead span in steps
    input logic [            1:0]             i_fine_width,
    input logic [            2:0]             i_shift_cs,      // coarse bin is 2^shift_cs steps

    // reject total and reciprocal of B of the item one stage after the pop
    input logic                   i_reject_en,     // the row is filtered
    input logic [PIX_TOTAL_W-1:0] i_reject_total,  // R
    input logic [  RECIP_Q_W-1:0] i_bins_q,
    input logic [  RECIP_L_W-1:0] i_bins_shift,

    // seed of each bin, from the seed pipeline at its stage
    input logic [NB-1:0][E_W-1:0] i_seed,

    // pixel record and carried fields of the items at the stages that read them
    input logic [SHOTS_W-1:0]            i_rho_denom,      // pass denominator D
    input logic                          i_live_valid,     // assertions only
    input logic [     NB-1:0]            i_live_bin_ok,
    input logic                          i_live_no_denom,
    input logic [       15:0]            i_live_spads,     // S = D << G
    input logic [       15:0]            i_product_spads,
    input logic [     NB-1:0][BIN_W-1:0] i_product_raw,
    input logic [     NB-1:0][BIN_W-1:0] i_prob_raw,       // at the reciprocal output
    input logic [     NB-1:0]            i_out_bin_ok,
    input logic                          i_out_no_denom,
    input logic [        1:0]            i_out_power,      // neighbor fraction power M

    // corrected bins and live clamp flags of the item at the output stage
    output logic [NB-1:0][CBIN_W-1:0] o_cbins,
    output logic [NB-1:0]             o_clamp,
    output logic [NB-1:0][PROB_W-1:0] o_prob,
    output logic [NB-1:0]             o_cap,

    // the same after the neighbor fraction, four stages later
    output logic [NB-1:0][CBIN_W-1:0] o_frac_cbins,
    output logic [NB-1:0]             o_frac_clamp,
    output logic [NB-1:0][PROB_W-1:0] o_frac_prob,
    output logic [NB-1:0]             o_frac_cap
);

  localparam int KEEP_W = 16;  // dead-span sum as carried to the live count
  localparam int LIVE_W = KEEP_W + SEED_FRAC_W + 2;  // signed live count before the clamp
  localparam int LIVE_L_W = $clog2(LIVE_X_W);
  localparam int PROD_W = BIN_W + 15;
  localparam int PQ_W = PROD_W + RECIP_Q_W;

  // 1 / live = q x 2^(l - LIVE_DROP), with live' = live x 256 normalized in
  // 23 bits and truncated to the 16-bit mantissa
  localparam int LIVE_DROP = 37 + LIVE_X_W - RECIP_X_W - SEED_FRAC_W;
  localparam int CBIN_DROP = LIVE_DROP - CBIN_FRAC_W;  // c, Q20.8
  localparam int PROB_DROP = LIVE_DROP - PROB_W;  // prob, UQ0.16
  localparam int RATIO_DROP = LIVE_DROP - 16;  // r, UQ8.16

  // stage of each step, counted from the input buffer
  localparam int ST_DEAD = 1;
  localparam int ST_SEED = 4;
  localparam int ST_REJECT = 6;
  localparam int ST_RHO_P = ST_DEAD + RECIP_LAT + 1;
  localparam int ST_RHO = ST_RHO_P + 1;
  localparam int ST_SEED_P = ST_RHO + 1;
  localparam int ST_SEED_S = ST_SEED_P + 1;
  localparam int ST_SIGMA = ST_SEED_S + 1;
  localparam int ST_LIVE = ST_SIGMA + 1;

  // pixel fields of the live count
  typedef struct packed {
    logic        no_denom;
    logic [15:0] spads;     // D << G
  } live_pixel_t;

  // ---------------------------------------------------------------------------
  // Reject terms of a filtered row
  // ---------------------------------------------------------------------------
  localparam int M_W = FINE_SPAN_W;  // dead-span steps in the range, coarse as bins
  localparam int DENS_W = 25;  // rejects per coarse bin, UQ9.16
  localparam int DENS_WIDE_W = PIX_TOTAL_W + RECIP_Q_W + 15;
  localparam int A_PROD_W = DENS_W + M_W;
  localparam int A_W = PIX_TOTAL_W + 1 + SEED_FRAC_W;  // rejects in the span, UQ17.8

  // head fields, stage 1
  logic [  BIN_IDX_W-2:0] rj_word_r;
  logic [    STAMP_W-1:0] rj_start_r;
  logic                   rj_valid_r;
  logic [     SPAN_W-1:0] rj_span_r;
  logic [FINE_SPAN_W-1:0] rj_steps_r;
  logic [            1:0] rj_fine_width_r;
  logic [            2:0] rj_cs_r;
  logic                   rj_fine_r;

  // density and span steps, stages 2 to 6
  localparam int DENS_SUM_W = PIX_TOTAL_W + RECIP_Q_W;

  logic [NB-1:0][M_W-1:0] span_steps;
  logic [4:2][NB-1:0][M_W-1:0] span_steps_r;
  logic [5:2][2:0] round_shift_r;  // cs in a fine pass, 0 in a coarse one
  logic [PIX_TOTAL_W+12-1:0] dens_low_r;
  logic [PIX_TOTAL_W+11-1:0] dens_high_r;
  logic [DENS_SUM_W-1:0] dens_sum_r;
  logic [3:2][RECIP_L_W-1:0] dens_shift_r;
  logic [3:2] dens_en_r;
  logic [DENS_WIDE_W-1:0] dens_wide;
  logic [DENS_W-1:0] dens_r;
  logic [NB-1:0][A_PROD_W-1:0] reject_prod_r;
  logic [NB-1:0][A_PROD_W+8-1:0] reject_round;
  logic [NB-1:0][A_W-1:0] reject_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      rj_word_r       <= i_word;
      rj_start_r      <= i_win_start;
      rj_valid_r      <= i_win_valid;
      rj_span_r       <= i_span;
      rj_steps_r      <= i_fine_steps;
      rj_fine_width_r <= i_fine_width;
      rj_cs_r         <= i_shift_cs;
      rj_fine_r       <= i_fine;
    end
  end

  // steps of the dead span inside the range, min(i, L) in a coarse pass and
  // min(X, t_i) in a used fine window
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      logic [BIN_IDX_W-1:0] bin;
      logic [  STAMP_W+1:0] start_step;
      bin = {rj_word_r, 1'(b)};
      start_step = (STAMP_W + 2)'(rj_start_r) + ((STAMP_W + 2)'(bin) << rj_fine_width_r);
      if (rj_fine_r && !rj_valid_r) begin
        span_steps[b] = '0;
      end else if (rj_fine_r) begin
        span_steps[b] = (start_step < (STAMP_W + 2)'(rj_steps_r)) ? M_W'(start_step) : rj_steps_r;
      end else begin
        span_steps[b] = (bin < BIN_IDX_W'(rj_span_r)) ? M_W'(bin) : M_W'(rj_span_r);
      end
    end
  end

  assign dens_wide = DENS_WIDE_W'(dens_sum_r) << dens_shift_r[3];

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      reject_round[b] = (A_PROD_W + 8)'(reject_prod_r[b])
                      + ((A_PROD_W + 8)'(1) << (5'd7 + 5'(round_shift_r[5])));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      span_steps_r[2]    <= span_steps;
      span_steps_r[4:3]  <= span_steps_r[3:2];
      round_shift_r[2]   <= rj_fine_r ? rj_cs_r : 3'd0;
      round_shift_r[5:3] <= round_shift_r[4:2];
      dens_shift_r[2]    <= i_bins_shift;
      dens_shift_r[3]    <= dens_shift_r[2];
      dens_en_r[2]       <= i_reject_en;
      dens_en_r[3]       <= dens_en_r[2];

      // stage 2, R x q_B in two parts
      dens_low_r         <= i_reject_total * i_bins_q[11:0];
      dens_high_r        <= i_reject_total * i_bins_q[RECIP_Q_W-1:12];

      // stage 3, sum of the parts
      dens_sum_r         <= DENS_SUM_W'(dens_low_r) + {dens_high_r, 12'd0};

      // stage 4, d = (R x q_B) >> (21 - l_B)
      dens_r             <= dens_en_r[3] ? dens_wide[21+DENS_W-1:21] : '0;

      // stage 5, d x m
      for (int b = 0; b < NB; b++) begin
        reject_prod_r[b] <= dens_r * span_steps_r[4][b];
      end

      // stage 6, a' = (d x m + 2^(7 + cs)) >> (8 + cs)
      for (int b = 0; b < NB; b++) begin
        reject_r[b] <= A_W'(reject_round[b] >> (5'd8 + 5'(round_shift_r[5])));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Carried sums
  // ---------------------------------------------------------------------------
  // A dead-span sum past the largest S clamps the live count whatever its
  // value, so the sum is carried saturated to KEEP_W bits.
  logic [  ST_LIVE-1:ST_DEAD][    NB-1:0][KEEP_W-1:0] dead_r;
  logic [ST_SEED_P-1:ST_SEED][    NB-1:0][   E_W-1:0] seed_r;
  logic [             NB-1:0][KEEP_W-1:0]             dead_keep;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      dead_keep[b] = (i_dead[b] > SEED_W'({KEEP_W{1'b1}})) ? '1 : KEEP_W'(i_dead[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      dead_r[ST_DEAD] <= dead_keep;
      for (int stage = ST_DEAD + 1; stage < ST_LIVE; stage++) begin
        dead_r[stage] <= dead_r[stage-1];
      end
      seed_r[ST_SEED] <= i_seed;
      for (int stage = ST_SEED + 1; stage < ST_SEED_P; stage++) begin
        if (stage == ST_REJECT + 1) begin
          for (int b = 0; b < NB; b++) begin
            seed_r[stage][b] <= seed_r[stage-1][b] + E_W'(reject_r[b]);
          end
        end else begin
          seed_r[stage] <= seed_r[stage-1];
        end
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
    if (i_en) begin
      coarse_denom_r <= (!i_fine || i_coarse_denom == '0) ? SHOTS_W'(1) : i_coarse_denom;
    end
  end

  mlh_recip u_recip_coarse (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_x    (RECIP_X_W'(coarse_denom_r)),
      .o_q    (coarse_q),
      .o_shift(coarse_shift)
  );

  localparam int SEED_SUM_W = E_W + RATIO_W - RATIO_FRAC_W;  // scaled seed before saturation

  logic [   SHOTS_W+RECIP_Q_W-1:0]                  rho_prod_r;
  logic [           RECIP_L_W-1:0]                  rho_shift_r;
  logic [             RATIO_W-1:0]                  rho_r;
  logic [SHOTS_W+RECIP_Q_W+15-1:0]                  rho_wide;
  logic [                  NB-1:0][     E_W+14-1:0] seed_low_r;
  logic [                  NB-1:0][     E_W+13-1:0] seed_high_r;
  logic [                  NB-1:0][E_W+RATIO_W-1:0] seed_round;
  logic [                  NB-1:0][ SEED_SUM_W-1:0] seed_sum_r;
  logic [                  NB-1:0][    SIGMA_W-1:0] sigma_r;

  assign rho_wide = (SHOTS_W + RECIP_Q_W + 15)'(rho_prod_r) << rho_shift_r;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      seed_round[b] = (E_W + RATIO_W)'(seed_low_r[b]) + {seed_high_r[b], 14'd0}
                    + (E_W + RATIO_W)'(1 << (RATIO_FRAC_W - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      rho_prod_r  <= i_rho_denom * coarse_q;
      rho_shift_r <= coarse_shift;

      // D x q >> (21 - l) is D / C in UQ11.16
      rho_r       <= rho_wide[21+RATIO_W-1:21];

      // (e' + a') x rho, rounded to 1/256 and saturated to UQ16.8
      for (int b = 0; b < NB; b++) begin
        seed_low_r[b]  <= seed_r[ST_SEED_P-1][b] * rho_r[13:0];
        seed_high_r[b] <= seed_r[ST_SEED_P-1][b] * rho_r[RATIO_W-1:14];

        seed_sum_r[b]  <= seed_round[b][E_W+RATIO_W-1:RATIO_FRAC_W];

        if (seed_sum_r[b][SEED_SUM_W-1:SIGMA_W] != '0) begin
          sigma_r[b] <= '1;
        end else begin
          sigma_r[b] <= seed_sum_r[b][SIGMA_W-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Live count, live' = (S << 8) - (E << 8) - sigma', at least one count
  // ---------------------------------------------------------------------------
  localparam logic signed [LIVE_W-1:0] LIVE_ONE = LIVE_W'(1) << SEED_FRAC_W;

  live_pixel_t                            live_pixel;
  logic signed [LIVE_W-1:0]               live_full  [NB];
  logic        [    NB-1:0][LIVE_X_W-1:0] live_r;
  logic        [    NB-1:0]               clamp_r;

  assign live_pixel = '{no_denom: i_live_no_denom, spads: i_live_spads};

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      live_full[b] = (LIVE_W'(live_pixel.spads) << SEED_FRAC_W)
                   - (LIVE_W'(dead_r[ST_LIVE-1][b]) << SEED_FRAC_W) - LIVE_W'(sigma_r[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int b = 0; b < NB; b++) begin
        if (live_full[b] < LIVE_ONE) begin
          live_r[b]  <= LIVE_X_W'(LIVE_ONE);
          clamp_r[b] <= i_live_bin_ok[b] && !live_pixel.no_denom;
        end else begin
          live_r[b]  <= LIVE_X_W'(live_full[b]);
          clamp_r[b] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Correction, c = h x S x q >> (28 - l)
  // ---------------------------------------------------------------------------
  // A live count of at least 256 in 23 bits has l <= 14, so the top bit of
  // the shift is never set and is dropped.
  logic [NB-1:0][RECIP_Q_W-1:0] live_q;
  logic [NB-1:0][ LIVE_L_W-1:0] live_shift_wide;
  logic [NB-1:0][RECIP_L_W-1:0] live_shift;
  logic [NB-1:0][   PROD_W-1:0] product_r;
  logic [NB-1:0]                clamp_d;

  for (genvar b = 0; b < NB; b++) begin : g_bin
    mlh_recip #(
        .X_W(LIVE_X_W)
    ) u_recip_live (
        .i_clk  (i_clk),
        .i_en   (i_en),
        .i_x    (live_r[b]),
        .o_q    (live_q[b]),
        .o_shift(live_shift_wide[b])
    );

    assign live_shift[b] = live_shift_wide[b][RECIP_L_W-1:0];
  end

  // The clamp flag waits for the reciprocal. The product h x S is formed
  // from the carried bin in the stage before it is used, and S is read from
  // the pixel record one stage earlier, to keep the record select out of the
  // multiply.
  logic [RECIP_LAT-1:0][NB-1:0] clamp_pipe_r;
  logic [         15:0]         product_spads_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      clamp_pipe_r    <= {clamp_pipe_r[RECIP_LAT-2:0], clamp_r};
      product_spads_r <= i_product_spads;
      for (int b = 0; b < NB; b++) begin
        product_r[b] <= i_product_raw[b] * product_spads_r[14:0];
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
    if (i_en) begin
      for (int b = 0; b < NB; b++) begin
        pq_low_r[b]    <= product_r[b] * live_q[b][11:0];
        pq_high_r[b]   <= product_r[b] * live_q[b][RECIP_Q_W-1:12];
        pq_shift_r[b]  <= live_shift[b];
        pq_clamp_r[b]  <= clamp_d[b];

        pq_r[b]        <= PQ_W'(pq_low_r[b]) + {pq_high_r[b], 12'd0};
        out_shift_r[b] <= pq_shift_r[b];
        out_clamp_r[b] <= pq_clamp_r[b];

        if (!i_out_bin_ok[b] || i_out_no_denom) begin
          cbin_r[b] <= '0;
        end else if (pq_wide[b][PQ_W+15-1:CBIN_DROP+CBIN_W] != '0) begin
          cbin_r[b] <= '1;
        end else begin
          cbin_r[b] <= pq_wide[b][CBIN_DROP+CBIN_W-1:CBIN_DROP];
        end
        clamp_out_r[b] <= out_clamp_r[b];
      end
    end
  end

  assign o_cbins = cbin_r;
  assign o_clamp = clamp_out_r;

  // ---------------------------------------------------------------------------
  // Detection probability, p = h x q >> (20 - l), UQ0.16
  // ---------------------------------------------------------------------------
  localparam int HQ_W = BIN_W + RECIP_Q_W;
  localparam int HQ_WIDE_W = HQ_W + 15;

  logic [NB-1:0][ BIN_W+12-1:0] hq_low_r;
  logic [NB-1:0][  HQ_W-12-1:0] hq_high_r;
  logic [NB-1:0]                hq_full_r;  // bin saturated at 4,095
  logic [NB-1:0][     HQ_W-1:0] hq_r;
  logic [NB-1:0]                hq_full_2_r;
  logic [NB-1:0][HQ_WIDE_W-1:0] hq_wide;
  logic [NB-1:0][   PROB_W-1:0] prob_value;
  logic [NB-1:0][   PROB_W-1:0] prob_r;
  logic [NB-1:0]                cap_r;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      hq_wide[b] = HQ_WIDE_W'(hq_r[b]) << out_shift_r[b];
      if (hq_wide[b][HQ_WIDE_W-1:PROB_DROP+PROB_W] != '0) begin
        prob_value[b] = '1;
      end else begin
        prob_value[b] = hq_wide[b][PROB_DROP+PROB_W-1:PROB_DROP];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int b = 0; b < NB; b++) begin
        hq_low_r[b]    <= i_prob_raw[b] * live_q[b][11:0];
        hq_high_r[b]   <= i_prob_raw[b] * live_q[b][RECIP_Q_W-1:12];
        hq_full_r[b]   <= (i_prob_raw[b] == BIN_W'(BIN_MAX));

        hq_r[b]        <= HQ_W'(hq_low_r[b]) + {hq_high_r[b], 12'd0};
        hq_full_2_r[b] <= hq_full_r[b];

        if (!i_out_bin_ok[b] || i_out_no_denom) begin
          prob_r[b] <= '0;
          cap_r[b]  <= 1'b0;
        end else begin
          prob_r[b] <= prob_value[b];
          cap_r[b]  <= hq_full_2_r[b] || out_clamp_r[b] || (prob_value[b] == PROB_W'(PROB_MAX));
        end
      end
    end
  end

  assign o_prob = prob_r;
  assign o_cap  = cap_r;

  // ---------------------------------------------------------------------------
  // Ratio r = S / live, (S x q) >> (20 - l), UQ8.16
  // ---------------------------------------------------------------------------
  localparam int RATIO_SUM_W = 15 + RECIP_Q_W;
  localparam int RATIO_WIDE_W = RATIO_SUM_W + 15;
  localparam int FRAC_R_W = 24;

  logic [  14:0]                   ratio_spads_r;
  logic [NB-1:0][       15+12-1:0] ratio_low_r;
  logic [NB-1:0][       15+11-1:0] ratio_high_r;
  logic [NB-1:0][ RATIO_SUM_W-1:0] ratio_sum_r;
  logic [NB-1:0][RATIO_WIDE_W-1:0] ratio_wide;
  logic [NB-1:0][    FRAC_R_W-1:0] ratio_r;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      ratio_wide[b] = RATIO_WIDE_W'(ratio_sum_r[b]) << out_shift_r[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      ratio_spads_r <= product_spads_r[14:0];
      for (int b = 0; b < NB; b++) begin
        ratio_low_r[b]  <= ratio_spads_r * live_q[b][11:0];
        ratio_high_r[b] <= ratio_spads_r * live_q[b][RECIP_Q_W-1:12];
        ratio_sum_r[b]  <= RATIO_SUM_W'(ratio_low_r[b]) + {ratio_high_r[b], 12'd0};
        if (ratio_wide[b][RATIO_WIDE_W-1:RATIO_DROP+FRAC_R_W] != '0) begin
          ratio_r[b] <= '1;
        end else begin
          ratio_r[b] <= ratio_wide[b][RATIO_DROP+FRAC_R_W-1:RATIO_DROP];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbor fraction, c x r >> 16 once or twice
  // ---------------------------------------------------------------------------
  // A row with M = 1 runs the second product by one (2^16), so that every
  // filtered item takes the same four stages.
  localparam int FRAC_SUM_W = CBIN_W + FRAC_R_W;

  logic [NB-1:0][  FRAC_R_W-1:0] frac_ratio_r;
  logic [NB-1:0][  FRAC_R_W-1:0] frac_ratio_2_r;
  logic                          frac_two_r;
  logic [NB-1:0][ CBIN_W+12-1:0] frac_low_r;
  logic [NB-1:0][ CBIN_W+12-1:0] frac_high_r;
  logic [NB-1:0][ CBIN_W+12-1:0] frac_low_2_r;
  logic [NB-1:0][ CBIN_W+12-1:0] frac_high_2_r;
  logic [NB-1:0][FRAC_SUM_W-1:0] frac_sum;
  logic [NB-1:0][FRAC_SUM_W-1:0] frac_sum_2;
  logic [NB-1:0][    CBIN_W-1:0] frac_c1_r;
  logic [NB-1:0][    CBIN_W-1:0] frac_c2_r;
  logic [   3:0][        NB-1:0] frac_clamp_r;

  // product >> 16, saturated
  function automatic logic [CBIN_W-1:0] frac_saturate(input logic [FRAC_SUM_W-16-1:0] upper);
    if (upper[FRAC_SUM_W-16-1:CBIN_W] != '0) return '1;
    return upper[CBIN_W-1:0];
  endfunction

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      frac_sum[b]   = FRAC_SUM_W'(frac_low_r[b]) + (FRAC_SUM_W'(frac_high_r[b]) << 12);
      frac_sum_2[b] = FRAC_SUM_W'(frac_low_2_r[b]) + (FRAC_SUM_W'(frac_high_2_r[b]) << 12);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      frac_two_r   <= (i_out_power == 2'd2);
      frac_clamp_r <= {frac_clamp_r[2:0], clamp_out_r};
      for (int b = 0; b < NB; b++) begin
        // first product
        frac_low_r[b]     <= cbin_r[b] * ratio_r[b][11:0];
        frac_high_r[b]    <= cbin_r[b] * ratio_r[b][FRAC_R_W-1:12];
        frac_ratio_r[b]   <= ratio_r[b];
        frac_c1_r[b]      <= frac_saturate(frac_sum[b][FRAC_SUM_W-1:16]);
        frac_ratio_2_r[b] <= frac_two_r ? frac_ratio_r[b] : FRAC_R_W'(1 << 16);

        // second product, by r or by one
        frac_low_2_r[b]   <= frac_c1_r[b] * frac_ratio_2_r[b][11:0];
        frac_high_2_r[b]  <= frac_c1_r[b] * frac_ratio_2_r[b][FRAC_R_W-1:12];
        frac_c2_r[b]      <= frac_saturate(frac_sum_2[b][FRAC_SUM_W-1:16]);
      end
    end
  end

  assign o_frac_cbins = frac_c2_r;
  assign o_frac_clamp = frac_clamp_r[3];

  // probability and cap wait for the neighbor fraction, which they skip
  logic [3:0][NB-1:0][PROB_W-1:0] frac_prob_r;
  logic [3:0][NB-1:0]             frac_cap_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      frac_prob_r <= {frac_prob_r[2:0], prob_r};
      frac_cap_r  <= {frac_cap_r[2:0], cap_r};
    end
  end

  assign o_frac_prob = frac_prob_r[3];
  assign o_frac_cap  = frac_cap_r[3];

  // fields that other stages use
  logic unused_bits;

  assign unused_bits = ^{i_rst_n, i_live_valid, product_spads_r, rho_wide, seed_round, dens_wide,
                         reject_round, ratio_wide, frac_sum, frac_sum_2, hq_wide, live_shift_wide};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_live_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_live_valid |-> live_r[0] >= LIVE_X_W'(LIVE_ONE) && live_r[1] >= LIVE_X_W'(LIVE_ONE))
    else $error("live count below one reached the reciprocal");
  a_coarse_denom : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_en && !i_fine |=> coarse_denom_r == SHOTS_W'(1))
    else $error("coarse item took a denominator from the zoom table");
  // verilog_format: on
`endif

endmodule
