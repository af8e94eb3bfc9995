// =============================================================================
// mlh_range_sqrt.sv : pipelined integer square root, one root bit a stage
// =============================================================================

module mlh_range_sqrt #(
  parameter int ROOT_W = 8,
  parameter int TAG_W  = 1,
  localparam int IN_W  = 2 * ROOT_W
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  input  logic              i_valid,
  input  logic [IN_W-1:0]   i_value,
  input  logic [TAG_W-1:0]  i_tag,

  output logic              o_valid,
  output logic [ROOT_W-1:0] o_root,
  output logic [TAG_W-1:0]  o_tag
);

  // remainder is at most twice the root
  localparam int REM_W = ROOT_W + 2;

  // ---------------------------------------------------------------------------
  // Operand stage
  // ---------------------------------------------------------------------------
  logic [ROOT_W:0]            valid_r;
  logic [ROOT_W:0][TAG_W-1:0] tag_r;
  logic [IN_W-1:0]            value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    value_r  <= i_value;
    tag_r[0] <= i_tag;
  end

  // ---------------------------------------------------------------------------
  // Root stages
  // ---------------------------------------------------------------------------
  for (genvar stage = 1; stage <= ROOT_W; stage++) begin : g_stage
    localparam int LOW_W = 2 * (ROOT_W - stage + 1);

    logic [REM_W-1:0]  rem_in;
    logic [ROOT_W-1:0] root_in;
    logic [LOW_W-1:0]  low_in;   // input bits still to enter
    logic [REM_W+1:0]  trial;
    logic [REM_W+1:0]  test;
    logic [REM_W+2:0]  diff;
    logic              take;
    logic [REM_W-1:0]  rem_r;
    logic [ROOT_W-1:0] root_r;

    if (stage == 1) begin : g_first
      assign rem_in  = '0;
      assign root_in = '0;
      assign low_in  = value_r;
    end else begin : g_next
      assign rem_in  = g_stage[stage-1].rem_r;
      assign root_in = g_stage[stage-1].root_r;
      assign low_in  = g_stage[stage-1].g_low.low_r;
    end

    assign trial = {rem_in, low_in[LOW_W-1-:2]};
    assign test  = (REM_W + 2)'({root_in, 2'b01});
    assign diff  = {1'b0, trial} - {1'b0, test};
    assign take  = !diff[REM_W+2];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[stage] <= 1'b0;
      end else begin
        valid_r[stage] <= valid_r[stage-1];
      end
    end

    always_ff @(posedge i_clk) begin
      rem_r        <= take ? diff[REM_W-1:0] : trial[REM_W-1:0];
      root_r       <= {root_in[ROOT_W-2:0], take};
      tag_r[stage] <= tag_r[stage-1];
    end

    if (stage < ROOT_W) begin : g_low
      logic [LOW_W-3:0] low_r;

      always_ff @(posedge i_clk) begin
        low_r <= low_in[LOW_W-3:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  assign o_valid = valid_r[ROOT_W];
  assign o_root  = g_stage[ROOT_W].root_r;
  assign o_tag   = tag_r[ROOT_W];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_known_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_rem_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> g_stage[ROOT_W].rem_r <= REM_W'({o_root, 1'b0}));
`endif

endmodule
