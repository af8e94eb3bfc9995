// =============================================================================
// mlh_peak_thr.sv : ambient quotient and detection threshold pipeline
// =============================================================================

module mlh_peak_thr
  import mlh_pkg::*;
  import mlh_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0][W1_W-1:0] i_w1,
    input logic [1:0][W2_W-1:0] i_w2,
    input logic [1:0][    15:0] i_k,

    input logic                 i_req,
    input logic                 i_kind,    // 1 for a fine pixel
    input logic                 i_parity,
    input logic [  TOTAL_W-1:0] i_num_a,
    input logic [  SHOTS_W-1:0] i_num_b,
    input logic [RECIP_X_W-1:0] i_x,
    input logic [          2:0] i_shift,

    output logic              o_done,
    output logic              o_kind,
    output logic [CBIN_W-1:0] o_ambient,
    output logic [FILT_W-1:0] o_response,  // ambient x W1
    output logic [ THR_W-1:0] o_thr
);

  localparam int PROD_W = TOTAL_W + SHOTS_W;
  localparam int PQ_W = PROD_W + RECIP_Q_W;
  localparam int VAR_W = CBIN_W + W2_W;
  localparam int MARGIN_W = SQRT_OUT_W + 16;
  localparam int RESP_W = CBIN_W + W1_W;
  localparam int SQRT_LAT = (SQRT_OUT_W + 1) / 2;
  localparam int SPLIT_W = 20;  // the threshold sum is split here over two stages

  localparam int PROD_SLICE_W = 24;
  localparam int PQ_SLICE_W = 18;
  localparam int VAR_SLICE_W = 24;
  localparam int OUT_SLICE_W = 24;
  localparam int PROD_LAT = mul_latency(PROD_W, PROD_SLICE_W);
  localparam int PQ_LAT = mul_latency(PQ_W, PQ_SLICE_W);
  localparam int VAR_LAT = mul_latency(VAR_W, VAR_SLICE_W);
  localparam int OUT_LAT = mul_latency(MARGIN_W, OUT_SLICE_W);
  localparam int PROD_DELAY = RECIP_LAT - PROD_LAT;

  localparam int ST_IN = 1;
  localparam int ST_QUOT = ST_IN + RECIP_LAT;
  localparam int ST_PQ = ST_QUOT + PQ_LAT;
  localparam int ST_AMB = ST_PQ + 1;
  localparam int ST_VAR = ST_AMB + VAR_LAT;
  localparam int ST_ROOT = ST_VAR + SQRT_LAT;
  localparam int ST_MUL = ST_ROOT + OUT_LAT;
  localparam int ST_SPLIT = ST_MUL + 1;
  localparam int ST_THR = ST_SPLIT + 1;

  typedef struct packed {
    logic       kind;
    logic       parity;
    logic [2:0] shift;
  } meta_t;

  // factors of the row set, chosen a stage before the products that use them
  logic  [    W2_W-1:0] w2_r;
  logic  [    W1_W-1:0] w1_r;
  logic  [        15:0] k_r;

  // ---------------------------------------------------------------------------
  // Valid and request chain
  // ---------------------------------------------------------------------------
  logic  [ST_THR:ST_IN] valid_r;
  meta_t [ST_THR:ST_IN] meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[ST_THR-1:ST_IN], i_req};
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[ST_IN] <= '{kind: i_kind, parity: i_parity, shift: i_shift};
    for (int stage = ST_IN + 1; stage <= ST_THR; stage++) begin
      meta_r[stage] <= meta_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Numerator and reciprocal of the divisor
  // ---------------------------------------------------------------------------
  logic [  TOTAL_W-1:0] num_a_r;
  logic [  SHOTS_W-1:0] num_b_r;
  logic [RECIP_X_W-1:0] divisor_r;
  logic [RECIP_Q_W-1:0] quot_q;
  logic [RECIP_L_W-1:0] quot_shift;

  always_ff @(posedge i_clk) begin
    num_a_r   <= i_num_a;
    num_b_r   <= i_num_b;
    divisor_r <= i_x;
  end

  mlh_recip u_recip (
      .i_clk  (i_clk),
      .i_en   (1'b1),
      .i_x    (divisor_r),
      .o_q    (quot_q),
      .o_shift(quot_shift)
  );

  logic [PROD_W-1:0] prod;

  mlh_mul_pipe #(
      .A_W     (TOTAL_W),
      .B_W     (SHOTS_W),
      .A_PART_W(10),
      .B_PART_W(SHOTS_W),
      .SLICE_W (PROD_SLICE_W)
  ) u_prod (
      .i_clk    (i_clk),
      .i_a      (num_a_r),
      .i_b      (num_b_r),
      .o_product(prod)
  );

  // the product waits for the reciprocal
  logic [PROD_DELAY-1:0][PROD_W-1:0] prod_pipe_r;

  always_ff @(posedge i_clk) begin
    prod_pipe_r[0] <= prod;
    for (int stage = 1; stage < PROD_DELAY; stage++) begin
      prod_pipe_r[stage] <= prod_pipe_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Quotient, a = num x q >> (37 - l + shift), saturating
  // ---------------------------------------------------------------------------
  logic [  PQ_W-1:0]      pq;
  logic [PQ_LAT-1:0][5:0] right_shift_r;
  logic [  PQ_W-1:0]      pq_shifted;
  logic [CBIN_W-1:0]      ambient_r;

  mlh_mul_pipe #(
      .A_W     (PROD_W),
      .B_W     (RECIP_Q_W),
      .A_PART_W(10),
      .B_PART_W(12),
      .SLICE_W (PQ_SLICE_W)
  ) u_pq (
      .i_clk    (i_clk),
      .i_a      (prod_pipe_r[PROD_DELAY-1]),
      .i_b      (quot_q),
      .o_product(pq)
  );

  always_ff @(posedge i_clk) begin
    right_shift_r[0] <= 6'd37 - 6'(quot_shift) + 6'(meta_r[ST_QUOT].shift);
    for (int stage = 1; stage < PQ_LAT; stage++) begin
      right_shift_r[stage] <= right_shift_r[stage-1];
    end
  end

  assign pq_shifted = pq >> right_shift_r[PQ_LAT-1];

  always_ff @(posedge i_clk) begin
    w2_r <= i_w2[meta_r[ST_AMB-1].parity];
    w1_r <= i_w1[meta_r[ST_ROOT-1].parity];
    k_r  <= i_k[meta_r[ST_ROOT-1].parity];
  end

  always_ff @(posedge i_clk) begin
    if (pq_shifted[PQ_W-1:CBIN_W] != '0) begin
      ambient_r <= '1;
    end else begin
      ambient_r <= pq_shifted[CBIN_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Variance a x W2 and its square root
  // ---------------------------------------------------------------------------
  logic [         VAR_W-1:0]             variance;
  logic [    SQRT_OUT_W-1:0]             root;
  logic [ST_ROOT-ST_AMB-1:0][CBIN_W-1:0] ambient_pipe_r;
  logic                                  root_valid;
  logic                                  root_tag_unused;

  mlh_mul_pipe #(
      .A_W     (CBIN_W),
      .B_W     (W2_W),
      .A_PART_W(10),
      .B_PART_W(10),
      .SLICE_W (VAR_SLICE_W)
  ) u_variance (
      .i_clk    (i_clk),
      .i_a      (ambient_r),
      .i_b      (w2_r),
      .o_product(variance)
  );

  mlh_isqrt #(
      .ROOT_W(SQRT_OUT_W),
      .TAG_W (1)
  ) u_isqrt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[ST_VAR]),
      .i_value({(SQRT_IN_W - 8)'(variance), 8'd0}),
      .i_tag  (1'b0),
      .o_valid(root_valid),
      .o_root (root),
      .o_tag  (root_tag_unused)
  );

  // only the ambient waits for the root, and the response is formed after it
  always_ff @(posedge i_clk) begin
    ambient_pipe_r[0] <= ambient_r;
    for (int stage = 1; stage < ST_ROOT - ST_AMB; stage++) begin
      ambient_pipe_r[stage] <= ambient_pipe_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Response a x W1, margin k x root and threshold
  // ---------------------------------------------------------------------------
  logic [          MARGIN_W-1:0]             margin;
  logic [            RESP_W-1:0]             response;
  logic [    ST_THR-ST_ROOT-1:0][CBIN_W-1:0] ambient_out_r;
  logic [     ST_THR-ST_MUL-1:0][FILT_W-1:0] response_out_r;
  logic [             SPLIT_W:0]             thr_low_r;
  logic [    RESP_W-SPLIT_W-1:0]             thr_resp_high_r;
  logic [MARGIN_W-8-SPLIT_W-1:0]             thr_margin_high_r;
  logic [             THR_W-1:0]             thr_r;

  mlh_mul_pipe #(
      .A_W     (SQRT_OUT_W),
      .B_W     (16),
      .A_PART_W(10),
      .B_PART_W(8),
      .SLICE_W (OUT_SLICE_W)
  ) u_margin (
      .i_clk    (i_clk),
      .i_a      (root),
      .i_b      (k_r),
      .o_product(margin)
  );

  mlh_mul_pipe #(
      .A_W     (CBIN_W),
      .B_W     (W1_W),
      .A_PART_W(10),
      .B_PART_W(W1_W),
      .SLICE_W (OUT_SLICE_W)
  ) u_response (
      .i_clk    (i_clk),
      .i_a      (ambient_pipe_r[ST_ROOT-ST_AMB-1]),
      .i_b      (w1_r),
      .o_product(response)
  );

  always_ff @(posedge i_clk) begin
    ambient_out_r[0] <= ambient_pipe_r[ST_ROOT-ST_AMB-1];
    for (int stage = 1; stage < ST_THR - ST_ROOT; stage++) begin
      ambient_out_r[stage] <= ambient_out_r[stage-1];
    end
    response_out_r[0] <= FILT_W'(response);
    for (int stage = 1; stage < ST_THR - ST_MUL; stage++) begin
      response_out_r[stage] <= response_out_r[stage-1];
    end

    thr_low_r <= (SPLIT_W + 1)'(response[SPLIT_W-1:0]) + (SPLIT_W + 1)'(margin[8+:SPLIT_W]);
    thr_resp_high_r <= response[RESP_W-1:SPLIT_W];
    thr_margin_high_r <= margin[MARGIN_W-1:8+SPLIT_W];

    thr_r <= {
      (THR_W - SPLIT_W)'(thr_resp_high_r) + (THR_W - SPLIT_W)'(thr_margin_high_r)
          + (THR_W - SPLIT_W)'(thr_low_r[SPLIT_W]),
      thr_low_r[SPLIT_W-1:0]
    };
  end

  assign o_done     = valid_r[ST_THR];
  assign o_kind     = meta_r[ST_THR].kind;
  assign o_ambient  = ambient_out_r[ST_THR-ST_ROOT-1];
  assign o_response = response_out_r[ST_THR-ST_MUL-1];
  assign o_thr      = thr_r;

  // meta fields used at other stages, and bits above the saturation limits
  logic unused_bits;

  assign unused_bits = ^{meta_r, pq_shifted, margin[7:0], root_tag_unused};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_root_aligned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[ST_ROOT] |-> root_valid)
    else $error("square root out of step with the request chain");
  // verilog_format: on
`endif

endmodule
