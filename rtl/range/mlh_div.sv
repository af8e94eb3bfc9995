// =============================================================================
// mlh_div.sv : pipelined restoring divider, one quotient bit a stage
// =============================================================================

module mlh_div #(
  parameter int NUM_W = 16,
  parameter int DEN_W = 8,
  parameter int QUO_W = 8,
  parameter int TAG_W = 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,

  input  logic             i_valid,
  input  logic [NUM_W-1:0] i_num,
  input  logic [DEN_W-1:0] i_den,
  input  logic [TAG_W-1:0] i_tag,

  output logic             o_valid,
  output logic [QUO_W-1:0] o_quo,
  output logic             o_sat,   // quotient above range or divide by zero
  output logic             o_zero,  // divisor zero
  output logic [TAG_W-1:0] o_tag
);

  // The partial remainder stays below the divisor, so only the trial value
  // needs one bit more than the divisor.
  localparam int REM_W = DEN_W + 1;
  localparam int HIGH_W = NUM_W - QUO_W;
  localparam int CMP_W = ((HIGH_W > DEN_W) ? HIGH_W : DEN_W) + 1;
  localparam int LOW_W = REM_W / 2;

  // ---------------------------------------------------------------------------
  // Stage registers, index 0 holds the operands
  // ---------------------------------------------------------------------------
  logic [QUO_W:0]                  valid_r;
  logic [QUO_W:0][DEN_W-1:0]       den_r;
  logic [QUO_W:0][TAG_W-1:0]       tag_r;
  logic [NUM_W-1:0]                num_r;
  logic [QUO_W:1][DEN_W-1:0]       rem_r;
  logic [QUO_W:1][QUO_W-1:0]       quo_r;
  logic [QUO_W:1]                  sat_r;
  logic [QUO_W:1]                  zero_r;

  // ---------------------------------------------------------------------------
  // Operand stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    num_r    <= i_num;
    den_r[0] <= i_den;
    tag_r[0] <= i_tag;
  end

  // ---------------------------------------------------------------------------
  // Quotient stages
  // ---------------------------------------------------------------------------
  for (genvar stage = 1; stage <= QUO_W; stage++) begin : g_stage
    logic [DEN_W-1:0] rem_in;
    logic [QUO_W-stage:0] low_in;  // dividend bits still to enter
    logic [QUO_W-1:0] quo_in;
    logic             sat_in;
    logic             zero_in;
    logic [REM_W-1:0] trial;
    logic [REM_W:0]   diff;
    logic             take;

    // overflow test on the high dividend bits, in parallel with the first step
    if (stage == 1) begin : g_first
      logic [HIGH_W-1:0] num_high;

      assign num_high = num_r[NUM_W-1:QUO_W];
      assign rem_in   = DEN_W'(num_high);
      assign low_in   = num_r[QUO_W-1:0];
      assign quo_in   = '0;
      assign zero_in  = (den_r[0] == '0);
      assign sat_in   = zero_in || (CMP_W'(num_high) >= CMP_W'(den_r[0]));
    end else begin : g_next
      assign rem_in  = rem_r[stage-1];
      assign low_in  = g_stage[stage-1].g_low.low_r;
      assign quo_in  = quo_r[stage-1];
      assign sat_in  = sat_r[stage-1];
      assign zero_in = zero_r[stage-1];
    end

    assign trial = {rem_in, low_in[QUO_W-stage]};

    // Carry-select subtract. Both results of the upper part are formed while
    // the borrow of the lower part ripples, which halves the carry chain.
    logic [LOW_W:0]          diff_low;
    logic [REM_W-LOW_W:0]    diff_high;
    logic [REM_W-LOW_W:0]    diff_high_borrow;
    logic [REM_W-LOW_W-1:0]  trial_high;
    logic [REM_W-LOW_W-1:0]  den_high;

    assign trial_high       = trial[REM_W-1:LOW_W];
    assign den_high         = (REM_W - LOW_W)'(den_r[stage-1][DEN_W-1:LOW_W]);
    assign diff_low         = {1'b0, trial[LOW_W-1:0]} - {1'b0, den_r[stage-1][LOW_W-1:0]};
    assign diff_high        = {1'b0, trial_high} - {1'b0, den_high};
    assign diff_high_borrow = {1'b0, trial_high} + {1'b1, ~den_high};
    assign diff             = {diff_low[LOW_W] ? diff_high_borrow : diff_high, diff_low[LOW_W-1:0]};
    assign take             = !diff[REM_W];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[stage] <= 1'b0;
      end else begin
        valid_r[stage] <= valid_r[stage-1];
      end
    end

    always_ff @(posedge i_clk) begin
      rem_r[stage]  <= take ? diff[DEN_W-1:0] : trial[DEN_W-1:0];
      quo_r[stage]  <= quo_in | (QUO_W'(take) << (QUO_W - stage));
      den_r[stage]  <= den_r[stage-1];
      sat_r[stage]  <= sat_in;
      zero_r[stage] <= zero_in;
      tag_r[stage]  <= tag_r[stage-1];
    end

    if (stage < QUO_W) begin : g_low
      logic [QUO_W-stage-1:0] low_r;

      always_ff @(posedge i_clk) begin
        low_r <= low_in[QUO_W-stage-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  assign o_valid = valid_r[QUO_W];
  assign o_quo   = sat_r[QUO_W] ? '1 : quo_r[QUO_W];
  assign o_sat   = sat_r[QUO_W];
  assign o_zero  = zero_r[QUO_W];
  assign o_tag   = tag_r[QUO_W];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (NUM_W > QUO_W)
    else $error("dividend must be wider than the quotient");
    assert (QUO_W >= 2)
    else $error("quotient must have at least two bits");
  end

  a_known_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_rem_below_den :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[QUO_W] && !sat_r[QUO_W] |-> rem_r[QUO_W] < den_r[QUO_W]);
`endif

endmodule
