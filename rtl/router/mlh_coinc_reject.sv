// =============================================================================
// mlh_coinc_reject.sv : coincidence reject totals and decrement
// =============================================================================

module mlh_coinc_reject
  import mlh_pkg::*;
  import mlh_coinc_pkg::*;
#(
    parameter  int PIX_PER_PORT = 16,
    parameter  int DEPTH        = COINC_DEPTH,
    localparam int LOCAL_W      = $clog2(PIX_PER_PORT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // filter enable, read by the in-flight invariant only
    input logic [1:0] i_coinc_en,

    // rejects of a retire, local pixel of every copy
    input logic [DEPTH-1:0]              i_retire_reject,
    input logic                          i_retire_half,
    input logic [DEPTH-1:0][LOCAL_W-1:0] i_local,

    // reject of the expiring head
    input logic               i_expire_reject,
    input logic               i_expire_half,
    input logic [LOCAL_W-1:0] i_expire_local,

    // pass start
    input logic i_pass_start,
    input logic i_pass_half,

    // reject totals and decrement
    output logic [1:0][PIX_PER_PORT-1:0][PIX_TOTAL_W-1:0] o_reject,
    output logic [1:0][REJECT_DEC_W-1:0]                  o_reject_dec
);

  localparam logic [PIX_TOTAL_W-1:0] TOTAL_MAX = '1;

  // ---------------------------------------------------------------------------
  // Reject counts
  // ---------------------------------------------------------------------------
  // The retire count is a population count per pixel of the settled line.
  // The copies to reject are registered first and counted in the next cycle,
  // which is safe because a held copy that is not expiring keeps its slot. A
  // count per pixel and tag kept up to date would need the same adders for
  // the many copies that one probe can mark in a cycle.
  localparam int TREE = 1 << $clog2(DEPTH);

  function automatic logic [REJECT_DEC_W-1:0] popcount(logic [DEPTH-1:0] bits);
    logic [REJECT_DEC_W-1:0] node[2*TREE];
    for (int leaf = 0; leaf < TREE; leaf++) begin
      node[TREE+leaf] = '0;
    end
    for (int leaf = 0; leaf < DEPTH; leaf++) begin
      node[TREE+leaf] = REJECT_DEC_W'(bits[leaf]);
    end
    for (int parent = TREE - 1; parent >= 1; parent--) begin
      node[parent] = node[2*parent] + node[2*parent+1];
    end
    return node[1];
  endfunction

  logic [       DEPTH-1:0]                   retire_reject_r;
  logic                                      retire_reject_half_r;
  logic [PIX_PER_PORT-1:0][       DEPTH-1:0] reject_of_pixel;
  logic [PIX_PER_PORT-1:0][REJECT_DEC_W-1:0] retire_count;
  logic [PIX_PER_PORT-1:0][REJECT_DEC_W-1:0] retire_count_r;
  logic                                      retire_count_half_r;
  logic                                      expire_reject_r;
  logic                                      expire_half_r;
  logic [     LOCAL_W-1:0]                   expire_local_r;

  // Most cycles have nothing to count, and the gate spares a simulator the
  // adder trees in those cycles.
  always_comb begin
    reject_of_pixel = '0;
    retire_count    = '0;
    if (|retire_reject_r) begin
      for (int pix = 0; pix < PIX_PER_PORT; pix++) begin
        for (int index = 0; index < DEPTH; index++) begin
          reject_of_pixel[pix][index] = retire_reject_r[index] && (i_local[index] == LOCAL_W'(pix));
        end
        retire_count[pix] = popcount(reject_of_pixel[pix]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_reject_r <= '0;
      retire_count_r  <= '0;
      expire_reject_r <= 1'b0;
    end else begin
      retire_reject_r <= i_retire_reject;
      retire_count_r  <= retire_count;
      expire_reject_r <= i_expire_reject;
    end
  end

  // The halves and the pixel load only with a count behind them and are
  // reset, because the retire inputs stay unknown until the first retire
  // and an unknown half would reach the totals through the adders.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_reject_half_r <= 1'b0;
      retire_count_half_r  <= 1'b0;
      expire_half_r        <= 1'b0;
      expire_local_r       <= '0;
    end else begin
      if (|i_retire_reject) begin
        retire_reject_half_r <= i_retire_half;
      end
      if (|retire_reject_r) begin
        retire_count_half_r <= retire_reject_half_r;
      end
      if (i_expire_reject) begin
        expire_half_r  <= i_expire_half;
        expire_local_r <= i_expire_local;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reject totals per half and pixel, and the decrement
  // ---------------------------------------------------------------------------
  logic [1:0][PIX_PER_PORT-1:0][PIX_TOTAL_W-1:0] reject_r;
  logic [1:0][REJECT_DEC_W-1:0]                  reject_dec_r;
  logic [1:0][REJECT_DEC_W-1:0]                  reject_dec;
  logic [1:0]                                    half_clear;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      half_clear[half] = i_pass_start && (i_pass_half == half[0]);
      reject_dec[half] = '0;
      if (retire_count_half_r == half[0]) begin
        for (int pix = 0; pix < PIX_PER_PORT; pix++) begin
          reject_dec[half] = reject_dec[half] + retire_count_r[pix];
        end
      end
      if (expire_reject_r && (expire_half_r == half[0])) begin
        reject_dec[half] = reject_dec[half] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reject_r     <= '0;
      reject_dec_r <= '0;
    end else begin
      reject_dec_r <= reject_dec;
      for (int half = 0; half < 2; half++) begin
        for (int pix = 0; pix < PIX_PER_PORT; pix++) begin
          logic [PIX_TOTAL_W-1:0] base;
          logic [  PIX_TOTAL_W:0] sum;
          base = half_clear[half] ? '0 : reject_r[half][pix];
          sum  = {1'b0, base};
          if (retire_count_half_r == half[0]) begin
            sum = sum + (PIX_TOTAL_W + 1)'(retire_count_r[pix]);
          end
          if (expire_reject_r && (expire_half_r == half[0])
              && (expire_local_r == LOCAL_W'(pix))) begin
            sum = sum + 1'b1;
          end
          reject_r[half][pix] <= sum[PIX_TOTAL_W] ? TOTAL_MAX : sum[PIX_TOTAL_W-1:0];
        end
      end
    end
  end

  assign o_reject     = reject_r;
  assign o_reject_dec = reject_dec_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH < (1 << REJECT_DEC_W) && PIX_PER_PORT > 1)
    else $fatal(1, "reject count depth or port size out of range");
  end
`endif

`ifndef SYNTHESIS
  `define MLH_COINC_REJECT_INVARIANTS
`endif
`ifdef FORMAL
  `define MLH_COINC_REJECT_INVARIANTS
`endif

`ifdef MLH_COINC_REJECT_INVARIANTS
  // ===========================================================================
  // Invariants, also taken as induction hypotheses by the prover
  // ===========================================================================
  logic inv_rejects;

  // rejects on their way to the decrement are in flight as well
  assign inv_rejects = (i_coinc_en != '0)
                       || ((retire_reject_r == '0) && (retire_count_r == '0)
                           && !expire_reject_r && (reject_dec_r == '0));

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_inv_rejects : assert (inv_rejects);
    end
  end
`else
  a_inv_rejects :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_rejects)
  else $error("reject in transit while no parity is filtered");
`endif
  `undef MLH_COINC_REJECT_INVARIANTS
`endif

endmodule
