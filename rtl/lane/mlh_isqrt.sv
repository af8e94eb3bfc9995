// =============================================================================
// mlh_isqrt.sv : pipelined integer square root, two bits a stage
// =============================================================================

module mlh_isqrt #(
    parameter  int IN_W   = 56,
    localparam int OUT_W  = IN_W / 2,
    localparam int STAGES = OUT_W / 2
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic [ IN_W-1:0] i_x,
    output logic [OUT_W-1:0] o_root
);

  localparam int REM_W = OUT_W + 2;

  logic [STAGES:0][ IN_W-1:0] radicand;
  logic [STAGES:0][OUT_W-1:0] root;
  logic [STAGES:0][REM_W-1:0] remainder;

  assign radicand[0]  = i_x;
  assign root[0]      = '0;
  assign remainder[0] = '0;

  // ---------------------------------------------------------------------------
  // Digit stages
  // ---------------------------------------------------------------------------
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic [ IN_W-1:0] radicand_nxt;
    logic [OUT_W-1:0] root_nxt;
    logic [REM_W-1:0] remainder_nxt;
    logic [ IN_W-1:0] radicand_r;
    logic [OUT_W-1:0] root_r;
    logic [REM_W-1:0] remainder_r;

    always_comb begin
      logic [REM_W-1:0] trial;
      radicand_nxt  = radicand[stage];
      root_nxt      = root[stage];
      remainder_nxt = remainder[stage];
      for (int digit = 0; digit < 2; digit++) begin
        remainder_nxt = {remainder_nxt[REM_W-3:0], radicand_nxt[IN_W-1:IN_W-2]};
        radicand_nxt  = radicand_nxt << 2;
        trial         = {root_nxt, 2'b01};
        if (remainder_nxt >= trial) begin
          remainder_nxt = remainder_nxt - trial;
          root_nxt      = {root_nxt[OUT_W-2:0], 1'b1};
        end else begin
          root_nxt = {root_nxt[OUT_W-2:0], 1'b0};
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        radicand_r  <= radicand_nxt;
        root_r      <= root_nxt;
        remainder_r <= remainder_nxt;
      end
    end

    assign radicand[stage+1]  = radicand_r;
    assign root[stage+1]      = root_r;
    assign remainder[stage+1] = remainder_r;
  end

  assign o_root = root[STAGES];

  // spent radicand and final remainder
  logic unused_bits;

  assign unused_bits = ^{radicand[STAGES], remainder[STAGES]};

endmodule
