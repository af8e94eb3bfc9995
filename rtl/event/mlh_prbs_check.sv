// =============================================================================
// mlh_prbs_check.sv : self-seeding PRBS15 word checker
// =============================================================================

module mlh_prbs_check
  import mlh_pkg::*;
  import mlh_event_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_restart,
  input  logic              i_valid,
  input  logic [HALF_W-1:0] i_data,
  input  logic              i_parity,
  output logic              o_good,
  output logic              o_single,
  output logic              o_multi
);

  localparam int CMP_W = HALF_W + 1;
  localparam int RUN_W = $clog2(PRBS_LOSS_WORDS);

  // ---------------------------------------------------------------------------
  // Next word of x^15 + x^14 + 1
  // ---------------------------------------------------------------------------
  // Bit 15 of a word is the oldest sequence bit. Every bit of the next word
  // depends on the 15 bits before it, which all lie in this word or in the
  // part of the next word already formed.
  function automatic logic [HALF_W-1:0] next_word(input logic [HALF_W-1:0] word);
    logic [2*HALF_W-1:0] seq;
    seq = '0;
    for (int i = 0; i < HALF_W; i++) seq[i] = word[HALF_W-1-i];
    for (int n = HALF_W; n < 2 * HALF_W; n++) seq[n] = seq[n-14] ^ seq[n-15];
    for (int i = 0; i < HALF_W; i++) next_word[HALF_W-1-i] = seq[HALF_W+i];
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic              synced_r;
  logic [ RUN_W-1:0] err_run_r;
  logic [HALF_W-1:0] expect_r;

  logic              compare;
  logic [ CMP_W-1:0] diff;
  logic              diff_any;
  logic              diff_many;

  assign compare = i_valid && synced_r && !i_restart;
  assign diff    = {i_data, i_parity} ^ {expect_r, ^expect_r};

  // ---------------------------------------------------------------------------
  // Zero, one or more differing bits
  // ---------------------------------------------------------------------------
  always_comb begin
    diff_any  = 1'b0;
    diff_many = 1'b0;
    for (int i = 0; i < CMP_W; i++) begin
      diff_many = diff_many | (diff_any & diff[i]);
      diff_any  = diff_any | diff[i];
    end
  end

  assign o_good   = compare && !diff_any;
  assign o_single = compare && diff_any && !diff_many;
  assign o_multi  = compare && diff_many;

  // ---------------------------------------------------------------------------
  // Seed, predict and lose sync
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      synced_r  <= 1'b0;
      err_run_r <= '0;
    end else if (i_valid && (i_restart || !synced_r)) begin
      synced_r  <= 1'b1;
      err_run_r <= '0;
    end else if (compare) begin
      if (!diff_any) begin
        err_run_r <= '0;
      end else if (err_run_r == RUN_W'(PRBS_LOSS_WORDS - 1)) begin
        synced_r  <= 1'b0;
        err_run_r <= '0;
      end else begin
        err_run_r <= err_run_r + 1'b1;
      end
    end else if (i_restart) begin
      synced_r  <= 1'b0;
      err_run_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && (i_restart || !synced_r)) expect_r <= next_word(i_data);
    else if (compare) expect_r <= next_word(expect_r);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_good, o_single, o_multi}));
`endif

endmodule
