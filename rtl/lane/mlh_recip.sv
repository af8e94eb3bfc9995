// =============================================================================
// mlh_recip.sv : pipelined reciprocal, seed and Newton-Raphson
// =============================================================================

module mlh_recip
  import mlh_lane_pkg::*;
#(
    parameter  int X_W = RECIP_X_W,   // input, truncated to RECIP_X_W bits once normalized
    localparam int L_W = $clog2(X_W)
) (
    input  logic                 i_clk,
    input  logic                 i_en,
    input  logic [      X_W-1:0] i_x,
    output logic [RECIP_Q_W-1:0] o_q,
    output logic [      L_W-1:0] o_shift
);

  // ---------------------------------------------------------------------------
  // Fixed-point formats
  // ---------------------------------------------------------------------------
  localparam int XN_FRAC = RECIP_X_W - 1;  // normalized input, UQ1.15
  localparam int SEED_W = 10;  // seed, UQ0.10
  localparam int SEED_INDEX_W = 6;  // fraction bits that index the table
  localparam int E1_W = 18;  // first error term, UQ1.17
  localparam int Y1_W = 18;  // first estimate, UQ0.18
  localparam int E2_W = RECIP_X_W + Y1_W;  // second error term, exact, UQ1.33
  localparam int Q_FRAC = RECIP_Q_W - 1;  // second estimate and result, UQ1.22
  localparam int SPLIT_W = E2_W / 2;  // factor split of the last product
  localparam int BACK_W = RECIP_Q_W + RECIP_X_W;
  localparam int RESIDUE_W = BACK_W + 2;

  // numerator of the result, q = ceil(2^37 / xn)
  localparam logic [RESIDUE_W-1:0] RECIP_NUM = RESIDUE_W'(1) << (XN_FRAC + Q_FRAC);

  // ---------------------------------------------------------------------------
  // Normalize
  // ---------------------------------------------------------------------------
  logic [X_W-1:0] x_safe;
  logic [L_W-1:0] lead_zeros;
  logic [X_W-1:0] x_norm;

  assign x_safe = (i_x == '0) ? X_W'(1) : i_x;
  assign x_norm = x_safe << lead_zeros;

  always_comb begin
    lead_zeros = '0;
    for (int bit_index = 0; bit_index < X_W; bit_index++) begin
      if (x_safe[bit_index]) begin
        lead_zeros = L_W'(X_W - 1 - bit_index);
      end
    end
  end

  logic [RECIP_X_W-1:0] norm_xn_r;
  logic [      L_W-1:0] norm_shift_r;

  // a wide input keeps only its top RECIP_X_W bits
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      norm_xn_r    <= x_norm[X_W-1-:RECIP_X_W];
      norm_shift_r <= lead_zeros;
    end
  end

  // ---------------------------------------------------------------------------
  // Seed
  // ---------------------------------------------------------------------------
  logic [   SEED_W-1:0] seed;
  logic [RECIP_X_W-1:0] seed_xn_r;
  logic [      L_W-1:0] seed_shift_r;
  logic [   SEED_W-1:0] seed_r;

  mlh_recip_seed u_seed (
      .i_index(norm_xn_r[XN_FRAC-1-:SEED_INDEX_W]),
      .o_seed (seed)
  );

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      seed_xn_r    <= norm_xn_r;
      seed_shift_r <= norm_shift_r;
      seed_r       <= seed;
    end
  end

  // ---------------------------------------------------------------------------
  // Newton-Raphson steps
  // ---------------------------------------------------------------------------
  logic [RECIP_X_W-1:0] step1_xn;
  logic [     Y1_W-1:0] step1_y;
  logic [      L_W-1:0] step1_shift;
  logic [RECIP_X_W-1:0] step2_xn;
  logic [RECIP_Q_W-1:0] step2_y;
  logic [      L_W-1:0] step2_shift;

  mlh_recip_step #(
      .XN_W     (RECIP_X_W),
      .Y_IN_W   (SEED_W),
      .E_W      (E1_W),
      .Y_OUT_W  (Y1_W),
      .Y_OUT_INT(0),
      .SPLIT_W  (0),
      .SIDE_W   (L_W)
  ) u_step1 (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_xn  (seed_xn_r),
      .i_y   (seed_r),
      .i_side(seed_shift_r),
      .o_xn  (step1_xn),
      .o_y   (step1_y),
      .o_side(step1_shift)
  );

  mlh_recip_step #(
      .XN_W     (RECIP_X_W),
      .Y_IN_W   (Y1_W),
      .E_W      (E2_W),
      .Y_OUT_W  (RECIP_Q_W),
      .Y_OUT_INT(RECIP_Q_W - Q_FRAC),
      .SPLIT_W  (SPLIT_W),
      .SIDE_W   (L_W)
  ) u_step2 (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_xn  (step1_xn),
      .i_y   (step1_y),
      .i_side(step1_shift),
      .o_xn  (step2_xn),
      .o_y   (step2_y),
      .o_side(step2_shift)
  );

  // ---------------------------------------------------------------------------
  // Correction, the estimate is zero to two units low
  // ---------------------------------------------------------------------------
  logic [RECIP_X_W-1:0] back_xn_r;
  logic [      L_W-1:0] back_shift_r;
  logic [RECIP_Q_W-1:0] back_q_r;
  logic [   BACK_W-1:0] back_r;

  logic [RESIDUE_W-1:0] residue;
  logic [RESIDUE_W-1:0] residue_one;

  // two's complement residues, sign in the top bit
  assign residue     = RESIDUE_W'(back_r) - RECIP_NUM;
  assign residue_one = residue + RESIDUE_W'(back_xn_r);

  logic [      L_W-1:0] out_shift_r;
  logic [RECIP_Q_W-1:0] out_q_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      back_xn_r    <= step2_xn;
      back_shift_r <= step2_shift;
      back_q_r     <= step2_y;
      back_r       <= step2_y * step2_xn;

      out_shift_r  <= back_shift_r;
      if (!residue[RESIDUE_W-1]) begin
        out_q_r <= back_q_r;
      end else if (!residue_one[RESIDUE_W-1]) begin
        out_q_r <= back_q_r + RECIP_Q_W'(1);
      end else begin
        out_q_r <= back_q_r + RECIP_Q_W'(2);
      end
    end
  end

  assign o_q     = out_q_r;
  assign o_shift = out_shift_r;

  // bits of a wide input below the mantissa
  if (X_W > RECIP_X_W) begin : g_wide
    logic unused_low;

    assign unused_low = ^x_norm[X_W-RECIP_X_W-1:0];
  end

endmodule
