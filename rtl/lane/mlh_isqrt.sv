// =============================================================================
// mlh_isqrt.sv : pipelined integer square root, two root bits a stage
// =============================================================================

module mlh_isqrt #(
    parameter  int ROOT_W  = 28,
    parameter  int TAG_W   = 1,
    parameter  int LATENCY = (ROOT_W + 1) / 2,
    localparam int IN_W    = 2 * ROOT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_valid,
    input logic [ IN_W-1:0] i_value,
    input logic [TAG_W-1:0] i_tag,

    output logic              o_valid,
    output logic [ROOT_W-1:0] o_root,
    output logic [ TAG_W-1:0] o_tag
);

  localparam int STAGES = (ROOT_W + 1) / 2;
  localparam int PAD_W = 4 * STAGES;
  localparam int EXTRA = LATENCY - STAGES;

  logic [PAD_W-1:0] value_pad;

  assign value_pad = PAD_W'(i_value);

  // ---------------------------------------------------------------------------
  // Root stages
  // ---------------------------------------------------------------------------
  // Each stage brings in four radicand bits and tries the three nonzero root
  // digits in parallel (8q + 1, 16q + 4 and 24q + 9 for a root q so far), so
  // the path is one subtract and a select rather than two subtracts in series.
  for (genvar stage = 1; stage <= STAGES; stage++) begin : g_stage
    localparam int ROOT_OUT_W = 2 * stage;
    localparam int REM_OUT_W = ROOT_OUT_W + 1;
    localparam int OP_W = ROOT_OUT_W + 4;
    localparam int LOW_IN_W = PAD_W - 4 * (stage - 1);

    logic [      OP_W-1:0] root_in;
    logic [      OP_W-1:0] rem_in;
    logic [  LOW_IN_W-1:0] low_in;
    logic                  valid_in;
    logic [     TAG_W-1:0] tag_in;

    logic [      OP_W-1:0] trial;
    logic [      OP_W-1:0] diff1;
    logic [      OP_W-1:0] diff2;
    logic [      OP_W-1:0] diff3;
    logic [           1:0] digit;
    logic [ REM_OUT_W-1:0] rem_nxt;

    logic                  valid_r;
    logic [ROOT_OUT_W-1:0] root_r;
    logic [ REM_OUT_W-1:0] rem_r;
    logic [     TAG_W-1:0] tag_r;

    if (stage == 1) begin : g_first
      assign root_in  = '0;
      assign rem_in   = '0;
      assign low_in   = value_pad;
      assign valid_in = i_valid;
      assign tag_in   = i_tag;
    end else begin : g_next
      assign root_in  = OP_W'(g_stage[stage-1].root_r);
      assign rem_in   = OP_W'(g_stage[stage-1].rem_r);
      assign low_in   = g_stage[stage-1].g_low.low_r;
      assign valid_in = g_stage[stage-1].valid_r;
      assign tag_in   = g_stage[stage-1].tag_r;
    end

    // trial digits
    assign trial = (rem_in << 4) | OP_W'(low_in[LOW_IN_W-1-:4]);
    assign diff1 = trial - ((root_in << 3) | OP_W'(1));
    assign diff2 = trial - ((root_in << 4) | OP_W'(4));
    assign diff3 = trial - ((root_in << 4) + (root_in << 3) + OP_W'(9));

    always_comb begin
      if (!diff3[OP_W-1]) begin
        digit   = 2'd3;
        rem_nxt = diff3[REM_OUT_W-1:0];
      end else if (!diff2[OP_W-1]) begin
        digit   = 2'd2;
        rem_nxt = diff2[REM_OUT_W-1:0];
      end else if (!diff1[OP_W-1]) begin
        digit   = 2'd1;
        rem_nxt = diff1[REM_OUT_W-1:0];
      end else begin
        digit   = 2'd0;
        rem_nxt = trial[REM_OUT_W-1:0];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= 1'b0;
      end else begin
        valid_r <= valid_in;
      end
    end

    // datapath flops are not reset
    always_ff @(posedge i_clk) begin
      root_r <= ROOT_OUT_W'({root_in, digit});
      rem_r  <= rem_nxt;
      tag_r  <= tag_in;
    end

    if (stage < STAGES) begin : g_low
      logic [LOW_IN_W-5:0] low_r;

      always_ff @(posedge i_clk) begin
        low_r <= low_in[LOW_IN_W-5:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Balance stages
  // ---------------------------------------------------------------------------
  logic [EXTRA:0]             valid_pipe;
  logic [EXTRA:0][ROOT_W-1:0] root_pipe;
  logic [EXTRA:0][ TAG_W-1:0] tag_pipe;

  assign valid_pipe[0] = g_stage[STAGES].valid_r;
  assign root_pipe[0]  = g_stage[STAGES].root_r[ROOT_W-1:0];
  assign tag_pipe[0]   = g_stage[STAGES].tag_r;

  for (genvar extra = 1; extra <= EXTRA; extra++) begin : g_extra
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_pipe[extra] <= 1'b0;
      end else begin
        valid_pipe[extra] <= valid_pipe[extra-1];
      end
    end

    always_ff @(posedge i_clk) begin
      root_pipe[extra] <= root_pipe[extra-1];
      tag_pipe[extra]  <= tag_pipe[extra-1];
    end
  end

  assign o_valid = valid_pipe[EXTRA];
  assign o_root  = root_pipe[EXTRA];
  assign o_tag   = tag_pipe[EXTRA];

  // the root of a padded odd width has a zero top bit
  logic [2*STAGES-1:0] root_full_unused;

  assign root_full_unused = g_stage[STAGES].root_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (LATENCY >= STAGES)
    else $fatal(1, "square root latency below its stage count");
  end

  a_known_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_rem_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    g_stage[STAGES].valid_r |->
      g_stage[STAGES].rem_r <= {g_stage[STAGES].root_r, 1'b0});
  if (2 * STAGES > ROOT_W) begin : g_odd
    a_odd_top :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_stage[STAGES].valid_r |-> !g_stage[STAGES].root_r[2*STAGES-1]);
  end
`endif

endmodule
