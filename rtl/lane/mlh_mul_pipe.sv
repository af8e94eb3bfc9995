// =============================================================================
// mlh_mul_pipe.sv : pipelined unsigned multiply in parts and slices
// =============================================================================

module mlh_mul_pipe #(
    parameter  int A_W      = 32,
    parameter  int B_W      = 16,
    parameter  int A_PART_W = 12,
    parameter  int B_PART_W = 12,
    parameter  int SLICE_W  = 24,
    localparam int P_W      = A_W + B_W
) (
    input logic i_clk,

    input  logic [A_W-1:0] i_a,
    input  logic [B_W-1:0] i_b,
    output logic [P_W-1:0] o_product
);

  localparam int A_PARTS = (A_W + A_PART_W - 1) / A_PART_W;
  localparam int B_PARTS = (B_W + B_PART_W - 1) / B_PART_W;
  localparam int TERMS = A_PARTS * B_PARTS;
  localparam int TERM_W = A_PART_W + B_PART_W;
  localparam int SLICES = (P_W + SLICE_W - 1) / SLICE_W;
  localparam int EXT_W = SLICES * SLICE_W;
  localparam int SUM_W = SLICE_W + $clog2(TERMS + 1) + 1;

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  logic [A_PARTS*A_PART_W-1:0]             a_pad;
  logic [B_PARTS*B_PART_W-1:0]             b_pad;
  logic [           TERMS-1:0][TERM_W-1:0] term_r;

  assign a_pad = (A_PARTS * A_PART_W)'(i_a);
  assign b_pad = (B_PARTS * B_PART_W)'(i_b);

  always_ff @(posedge i_clk) begin
    for (int a_part = 0; a_part < A_PARTS; a_part++) begin
      for (int b_part = 0; b_part < B_PARTS; b_part++) begin
        term_r[a_part*B_PARTS+b_part] <= TERM_W'(a_pad[a_part*A_PART_W+:A_PART_W])
                                         * TERM_W'(b_pad[b_part*B_PART_W+:B_PART_W]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slice sums
  // ---------------------------------------------------------------------------
  // Every slice adds its own bits of all terms. The carries between slices are
  // left for the stages below.
  logic [ TERMS-1:0][ EXT_W-1:0]            aligned;
  logic [SLICES-1:0][ SUM_W-1:0]            slice_sum;
  logic [SLICES-1:0][SLICES-1:0][SUM_W-1:0] carry_r;

  always_comb begin
    for (int a_part = 0; a_part < A_PARTS; a_part++) begin
      for (int b_part = 0; b_part < B_PARTS; b_part++) begin
        aligned[a_part*B_PARTS+b_part] = EXT_W'(term_r[a_part*B_PARTS+b_part])
                                         << (a_part * A_PART_W + b_part * B_PART_W);
      end
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      slice_sum[slice] = '0;
      for (int term = 0; term < TERMS; term++) begin
        slice_sum[slice] = slice_sum[slice] + SUM_W'(aligned[term][slice*SLICE_W+:SLICE_W]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Carries, one slice a stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    carry_r[0] <= slice_sum;
    for (int stage = 1; stage < SLICES; stage++) begin
      carry_r[stage] <= carry_r[stage-1];
      carry_r[stage][stage] <= carry_r[stage-1][stage]
                               + SUM_W'(carry_r[stage-1][stage-1][SUM_W-1:SLICE_W]);
    end
  end

  logic [EXT_W-1:0] product;

  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      product[slice*SLICE_W+:SLICE_W] = carry_r[SLICES-1][slice][SLICE_W-1:0];
    end
  end

  assign o_product = product[P_W-1:0];

  // carries of the final slices and the padding above the product
  logic unused_bits;

  assign unused_bits = ^{carry_r, product};

endmodule
