// =============================================================================
// mlh_peak_thr.sv : ambient quotient and detection threshold pipeline
// =============================================================================

module mlh_peak_thr
  import mlh_pkg::*;
  import mlh_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_req,
    input logic                 i_kind,   // 1 for a fine pixel
    input logic [  TOTAL_W-1:0] i_num_a,
    input logic [  SHOTS_W-1:0] i_num_b,
    input logic [RECIP_X_W-1:0] i_x,
    input logic [          2:0] i_shift,
    input logic [     W1_W-1:0] i_w1,
    input logic [     W2_W-1:0] i_w2,
    input logic [         15:0] i_k,

    output logic              o_done,
    output logic              o_kind,
    output logic [CBIN_W-1:0] o_ambient,
    output logic [FILT_W-1:0] o_response,  // ambient x W1
    output logic [ THR_W-1:0] o_thr
);

  localparam int PROD_W = TOTAL_W + SHOTS_W;
  localparam int PQ_W = PROD_W + RECIP_Q_W;
  localparam int SQRT_LAT = SQRT_OUT_W / 2;

  localparam int ST_PROD = 1;
  localparam int ST_PQ_P = ST_PROD + RECIP_LAT + 1;
  localparam int ST_PQ = ST_PQ_P + 1;
  localparam int ST_AMB = ST_PQ + 1;
  localparam int ST_VAR_P = ST_AMB + 1;
  localparam int ST_VAR = ST_VAR_P + 1;
  localparam int ST_ROOT = ST_VAR + SQRT_LAT;
  localparam int ST_KR = ST_ROOT + 1;
  localparam int ST_THR = ST_KR + 1;

  typedef struct packed {
    logic            kind;
    logic [2:0]      shift;
    logic [W1_W-1:0] w1;
    logic [W2_W-1:0] w2;
    logic [15:0]     k;
  } meta_t;

  // ---------------------------------------------------------------------------
  // Valid and operand chain
  // ---------------------------------------------------------------------------
  logic  [ST_THR:ST_PROD] valid_r;
  meta_t [ST_THR:ST_PROD] meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ST_THR-1:ST_PROD], i_req};
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[ST_PROD] <= '{kind: i_kind, shift: i_shift, w1: i_w1, w2: i_w2, k: i_k};
    for (int stage = ST_PROD + 1; stage <= ST_THR; stage++) begin
      meta_r[stage] <= meta_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Numerator and reciprocal of the divisor
  // ---------------------------------------------------------------------------
  logic [PROD_W-1:0]    prod_r;
  logic [RECIP_X_W-1:0] divisor_r;
  logic [RECIP_Q_W-1:0] quot_q;
  logic [RECIP_L_W-1:0] quot_shift;

  always_ff @(posedge i_clk) begin
    prod_r    <= i_num_a * i_num_b;
    divisor_r <= i_x;
  end

  mlh_recip u_recip (
      .i_clk  (i_clk),
      .i_en   (1'b1),
      .i_x    (divisor_r),
      .o_q    (quot_q),
      .o_shift(quot_shift)
  );

  logic [RECIP_LAT-1:0][PROD_W-1:0] prod_pipe_r;

  always_ff @(posedge i_clk) begin
    prod_pipe_r <= {prod_pipe_r[RECIP_LAT-2:0], prod_r};
  end

  // ---------------------------------------------------------------------------
  // Quotient, a = num x q >> (37 - l + shift), saturating
  // ---------------------------------------------------------------------------
  logic [PROD_W+12-1:0] pq_low_r;
  logic [PROD_W+11-1:0] pq_high_r;
  logic [RECIP_L_W-1:0] pq_shift_r;
  logic [     PQ_W-1:0] pq_r;
  logic [RECIP_L_W-1:0] amb_shift_r;
  logic [          5:0] right_shift;
  logic [     PQ_W-1:0] pq_shifted;
  logic [   CBIN_W-1:0] ambient_r;

  assign right_shift = 6'd37 - 6'(amb_shift_r) + 6'(meta_r[ST_AMB-1].shift);
  assign pq_shifted  = pq_r >> right_shift;

  always_ff @(posedge i_clk) begin
    pq_low_r    <= prod_pipe_r[RECIP_LAT-1] * quot_q[11:0];
    pq_high_r   <= prod_pipe_r[RECIP_LAT-1] * quot_q[RECIP_Q_W-1:12];
    pq_shift_r  <= quot_shift;

    pq_r        <= PQ_W'(pq_low_r) + {pq_high_r, 12'd0};
    amb_shift_r <= pq_shift_r;

    if (pq_shifted[PQ_W-1:CBIN_W] != '0) begin
      ambient_r <= '1;
    end else begin
      ambient_r <= pq_shifted[CBIN_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Response and variance, a x W1 and a x W2
  // ---------------------------------------------------------------------------
  logic [     FILT_W-1:0] response_r;
  logic [  CBIN_W+10-1:0] var_low_r;
  logic [  CBIN_W+10-1:0] var_high_r;
  logic [     CBIN_W-1:0] ambient_var_r;
  logic [SQRT_IN_W-8-1:0] variance_r;
  logic [     FILT_W-1:0] response_var_r;
  logic [     CBIN_W-1:0] ambient_sum_r;

  always_ff @(posedge i_clk) begin
    response_r     <= ambient_r * meta_r[ST_VAR_P-1].w1;
    var_low_r      <= ambient_r * meta_r[ST_VAR_P-1].w2[9:0];
    var_high_r     <= ambient_r * meta_r[ST_VAR_P-1].w2[19:10];
    ambient_var_r  <= ambient_r;

    variance_r     <= (SQRT_IN_W - 8)'(var_low_r) + {var_high_r, 10'd0};
    response_var_r <= response_r;
    ambient_sum_r  <= ambient_var_r;
  end

  // ---------------------------------------------------------------------------
  // Square root and threshold
  // ---------------------------------------------------------------------------
  logic [SQRT_OUT_W-1:0]             root;
  logic [  SQRT_LAT-1:0][FILT_W-1:0] response_pipe_r;
  logic [  SQRT_LAT-1:0][CBIN_W-1:0] ambient_pipe_r;

  logic                              root_valid_unused;
  logic                              root_tag_unused;

  mlh_isqrt #(
      .ROOT_W(SQRT_OUT_W),
      .TAG_W (1)
  ) u_isqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[ST_VAR]),
      .i_value({variance_r, 8'd0}),
      .i_tag  (1'b0),
      .o_valid(root_valid_unused),
      .o_root (root),
      .o_tag  (root_tag_unused)
  );

  always_ff @(posedge i_clk) begin
    response_pipe_r <= {response_pipe_r[SQRT_LAT-2:0], response_var_r};
    ambient_pipe_r  <= {ambient_pipe_r[SQRT_LAT-2:0], ambient_sum_r};
  end

  logic [SQRT_OUT_W+16-1:0] margin_r;
  logic [       FILT_W-1:0] response_kr_r;
  logic [       CBIN_W-1:0] ambient_kr_r;
  logic [        THR_W-1:0] thr_r;
  logic [       FILT_W-1:0] response_out_r;
  logic [       CBIN_W-1:0] ambient_out_r;

  always_ff @(posedge i_clk) begin
    margin_r       <= root * meta_r[ST_KR-1].k;
    response_kr_r  <= response_pipe_r[SQRT_LAT-1];
    ambient_kr_r   <= ambient_pipe_r[SQRT_LAT-1];

    thr_r          <= THR_W'(response_kr_r) + THR_W'(margin_r >> 8);
    response_out_r <= response_kr_r;
    ambient_out_r  <= ambient_kr_r;
  end

  assign o_done     = valid_r[ST_THR];
  assign o_kind     = meta_r[ST_THR].kind;
  assign o_ambient  = ambient_out_r;
  assign o_response = response_out_r;
  assign o_thr      = thr_r;

  // meta fields used at other stages
  logic unused_bits;

  assign unused_bits = ^{meta_r, pq_shifted};

endmodule
