// =============================================================================
// mlh_pileup_live.sv : live count and correction of the pile-up lane
// =============================================================================

module mlh_pileup_live
  import mlh_pkg::*;
  import mlh_lane_pkg::*;
#(
    localparam int NB  = BINS_PER_WORD,
    localparam int E_W = BIN_W + BIN_IDX_W + 1  // seed
) (
    input logic i_clk,
    input logic i_rst_n,  // assertions only
    input logic i_en,     // pipeline advances

    // head of the input buffer, at its pop
    input logic                           i_fine,
    input logic [SHOTS_W-1:0]             i_coarse_denom,  // of the head's zoom entry
    input logic [     NB-1:0][SEED_W-1:0] i_dead,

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
    input logic [     NB-1:0]            i_out_bin_ok,
    input logic                          i_out_no_denom,

    // corrected bins and live clamp flags of the item at the output stage
    output logic [NB-1:0][CBIN_W-1:0] o_cbins,
    output logic [NB-1:0]             o_clamp
);

  localparam int LIVE_W = SEED_W + 5;
  localparam int PROD_W = BIN_W + 15;
  localparam int PQ_W = PROD_W + RECIP_Q_W;
  localparam int KEEP_W = 16;  // dead-span sum as carried to the live count

  // stage of each step, counted from the input buffer
  localparam int ST_DEAD = 1;
  localparam int ST_SEED = 4;
  localparam int ST_RHO_P = ST_DEAD + RECIP_LAT + 1;
  localparam int ST_RHO = ST_RHO_P + 1;
  localparam int ST_SEED_P = ST_RHO + 1;
  localparam int ST_SIGMA = ST_SEED_P + 1;
  localparam int ST_LIVE = ST_SIGMA + 1;

  // pixel fields of the live count
  typedef struct packed {
    logic        no_denom;
    logic [15:0] spads;     // D << G
  } live_pixel_t;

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
    if (i_en) begin
      rho_prod_r  <= i_rho_denom * coarse_q;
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
  live_pixel_t                             live_pixel;
  logic signed [LIVE_W-1:0]                live_full  [NB];
  logic        [    NB-1:0][RECIP_X_W-1:0] live_r;
  logic        [    NB-1:0]                clamp_r;

  assign live_pixel = '{no_denom: i_live_no_denom, spads: i_live_spads};

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      live_full[b] = LIVE_W'(live_pixel.spads) - LIVE_W'(dead_r[ST_LIVE-1][b]) - LIVE_W'(sigma_r[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int b = 0; b < NB; b++) begin
        if (live_full[b] <= 0) begin
          live_r[b]  <= RECIP_X_W'(1);
          clamp_r[b] <= i_live_bin_ok[b] && !live_pixel.no_denom;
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
        .i_en   (i_en),
        .i_x    (live_r[b]),
        .o_q    (live_q[b]),
        .o_shift(live_shift[b])
    );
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
        end else if (pq_wide[b][PQ_W+15-1:29+CBIN_W] != '0) begin
          cbin_r[b] <= '1;
        end else begin
          cbin_r[b] <= pq_wide[b][29+CBIN_W-1:29];
        end
        clamp_out_r[b] <= out_clamp_r[b];
      end
    end
  end

  assign o_cbins = cbin_r;
  assign o_clamp = clamp_out_r;

  // fields that other stages use
  logic unused_bits;

  assign unused_bits = ^{i_rst_n, i_live_valid, product_spads_r, rho_wide, seed_round};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_live_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_live_valid |-> live_r[0] != '0 && live_r[1] != '0)
    else $error("zero live count reached the reciprocal");
  a_coarse_denom : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_en && !i_fine |=> coarse_denom_r == SHOTS_W'(1))
    else $error("coarse item took a denominator from the zoom table");
  // verilog_format: on
`endif

endmodule
