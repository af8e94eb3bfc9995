// =============================================================================
// mlh_recip.sv : pipelined reciprocal, seed and Newton-Raphson
// =============================================================================

module mlh_recip
  import mlh_lane_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_en,
    input  logic [RECIP_X_W-1:0] i_x,
    output logic [RECIP_Q_W-1:0] o_q,
    output logic [RECIP_L_W-1:0] o_shift
);

  // ---------------------------------------------------------------------------
  // Normalize
  // ---------------------------------------------------------------------------
  logic [RECIP_X_W-1:0] x_safe;
  logic [RECIP_L_W-1:0] lead_zeros;

  assign x_safe = (i_x == '0) ? RECIP_X_W'(1) : i_x;

  always_comb begin
    lead_zeros = '0;
    for (int bit_index = 0; bit_index < RECIP_X_W; bit_index++) begin
      if (x_safe[bit_index]) begin
        lead_zeros = RECIP_L_W'(RECIP_X_W - 1 - bit_index);
      end
    end
  end

  logic [RECIP_X_W-1:0] s1_xn_r;
  logic [RECIP_L_W-1:0] s1_shift_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s1_xn_r    <= x_safe << lead_zeros;
      s1_shift_r <= lead_zeros;
    end
  end

  // ---------------------------------------------------------------------------
  // Seed, UQ0.10
  // ---------------------------------------------------------------------------
  logic [9:0] seed;

  mlh_recip_seed u_seed (
      .i_index(s1_xn_r[14:9]),
      .o_seed (seed)
  );

  logic [RECIP_X_W-1:0] s2_xn_r;
  logic [RECIP_L_W-1:0] s2_shift_r;
  logic [          9:0] s2_y0_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s2_xn_r    <= s1_xn_r;
      s2_shift_r <= s1_shift_r;
      s2_y0_r    <= seed;
    end
  end

  // ---------------------------------------------------------------------------
  // First step, y1 = y0 x (2 - xn x y0)
  // ---------------------------------------------------------------------------
  logic [RECIP_X_W-1:0] s3_xn_r;
  logic [RECIP_L_W-1:0] s3_shift_r;
  logic [          9:0] s3_y0_r;
  logic [         17:0] s3_e1_r;

  logic [RECIP_X_W-1:0] s4_xn_r;
  logic [RECIP_L_W-1:0] s4_shift_r;
  logic [          9:0] s4_y0_r;
  logic [         17:0] s4_t1_r;

  logic [RECIP_X_W-1:0] s5_xn_r;
  logic [RECIP_L_W-1:0] s5_shift_r;
  logic [         17:0] s5_y1_r;
  logic [         25:0] e1_full;
  logic [         27:0] y1_full;
  logic [         17:0] y1_top;

  assign e1_full = s2_xn_r * s2_y0_r;
  assign y1_full = s4_y0_r * s4_t1_r;
  assign y1_top  = y1_full[26:9];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s3_xn_r    <= s2_xn_r;
      s3_shift_r <= s2_shift_r;
      s3_y0_r    <= s2_y0_r;
      s3_e1_r    <= e1_full[25:8];

      s4_xn_r    <= s3_xn_r;
      s4_shift_r <= s3_shift_r;
      s4_y0_r    <= s3_y0_r;
      s4_t1_r    <= 18'(19'h40000 - 19'(s3_e1_r));

      s5_xn_r    <= s4_xn_r;
      s5_shift_r <= s4_shift_r;
      s5_y1_r    <= y1_top;
    end
  end

  // ---------------------------------------------------------------------------
  // Second step, y2 = y1 x (2 - xn x y1)
  // ---------------------------------------------------------------------------
  logic [RECIP_X_W-1:0] s6_xn_r;
  logic [RECIP_L_W-1:0] s6_shift_r;
  logic [         17:0] s6_y1_r;
  logic [         33:0] s6_e2_r;

  logic [RECIP_X_W-1:0] s7_xn_r;
  logic [RECIP_L_W-1:0] s7_shift_r;
  logic [         17:0] s7_y1_r;
  logic [         33:0] s7_t2_r;

  logic [RECIP_X_W-1:0] s8_xn_r;
  logic [RECIP_L_W-1:0] s8_shift_r;
  logic [         34:0] s8_low_r;
  logic [         34:0] s8_high_r;

  logic [RECIP_X_W-1:0] s9_xn_r;
  logic [RECIP_L_W-1:0] s9_shift_r;
  logic [RECIP_Q_W-1:0] s9_q_r;
  logic [         51:0] y2_full;
  logic [RECIP_Q_W-1:0] y2_top;

  assign y2_full = 52'(s8_low_r) + {s8_high_r, 17'd0};
  assign y2_top  = y2_full[51:29];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s6_xn_r    <= s5_xn_r;
      s6_shift_r <= s5_shift_r;
      s6_y1_r    <= s5_y1_r;
      s6_e2_r    <= s5_xn_r * s5_y1_r;

      s7_xn_r    <= s6_xn_r;
      s7_shift_r <= s6_shift_r;
      s7_y1_r    <= s6_y1_r;
      s7_t2_r    <= 34'(35'h4_0000_0000 - 35'(s6_e2_r));

      s8_xn_r    <= s7_xn_r;
      s8_shift_r <= s7_shift_r;
      s8_low_r   <= s7_y1_r * s7_t2_r[16:0];
      s8_high_r  <= s7_y1_r * s7_t2_r[33:17];

      s9_xn_r    <= s8_xn_r;
      s9_shift_r <= s8_shift_r;
      s9_q_r     <= y2_top;
    end
  end

  // ---------------------------------------------------------------------------
  // Correction, the estimate is zero to two units low
  // ---------------------------------------------------------------------------
  logic        [RECIP_X_W-1:0] s10_xn_r;
  logic        [RECIP_L_W-1:0] s10_shift_r;
  logic        [RECIP_Q_W-1:0] s10_q_r;
  logic        [         38:0] s10_back_r;

  logic signed [         40:0] residue;
  logic                        one_low;

  assign residue = $signed({2'b00, s10_back_r}) - $signed(41'h20_0000_0000);
  assign one_low = (residue + $signed({25'd0, s10_xn_r})) >= 0;

  logic [RECIP_L_W-1:0] s11_shift_r;
  logic [RECIP_Q_W-1:0] s11_q_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s10_xn_r    <= s9_xn_r;
      s10_shift_r <= s9_shift_r;
      s10_q_r     <= s9_q_r;
      s10_back_r  <= s9_q_r * s9_xn_r;

      s11_shift_r <= s10_shift_r;
      if (residue >= 0) begin
        s11_q_r <= s10_q_r;
      end else if (one_low) begin
        s11_q_r <= s10_q_r + RECIP_Q_W'(1);
      end else begin
        s11_q_r <= s10_q_r + RECIP_Q_W'(2);
      end
    end
  end

  // dropped product bits
  logic unused_bits;

  assign unused_bits = ^{e1_full[7:0], y1_full[27], y1_full[8:0], y2_full[28:0]};

  assign o_q         = s11_q_r;
  assign o_shift     = s11_shift_r;

endmodule
