// =============================================================================
// mlh_pileup_dead.sv : dead-span sums of the pile-up lane
// =============================================================================

module mlh_pileup_dead
  import mlh_pkg::*;
  import mlh_lane_pkg::*;
#(
    localparam int NB     = BINS_PER_WORD,
    localparam int SPAN_W = $clog2(DEAD_MAX + 1)
) (
    input logic i_clk,
    input logic i_rst_n, // assertions only

    // head of the input buffer and its pop
    input logic                         i_pop,
    input logic                         i_first,
    input logic [    NB-1:0]            i_bin_ok,
    input logic [    NB-1:0][BIN_W-1:0] i_counts,
    input logic [SPAN_W-1:0]            i_span,    // dead span of the head's pass

    // counts of the bins in use, and the dead-span sum before each bin
    output logic [NB-1:0][ BIN_W-1:0] o_counts,
    output logic [NB-1:0][SEED_W-1:0] o_dead
);

  // history[k] holds the bin k places before the even bin of the head word.
  // Inside a block the bins that leave the span are picked by the span of
  // the block, registered at its first item, so that the wide select does
  // not wait for the head of the buffer. A first item sees an empty history.
  logic [   DEAD_MAX:1][ BIN_W-1:0] history_r;
  logic [   SEED_W-1:0]             running_r;
  logic [   SPAN_W-1:0]             block_span_r;
  logic [2**SPAN_W-1:0][ BIN_W-1:0] reach;  // zero above the history
  logic [2**SPAN_W-1:0][ BIN_W-1:0] held;  // history, zero above it
  logic [       NB-1:0][ BIN_W-1:0] counts;
  logic [    BIN_W-1:0]             leave_even;
  logic [    BIN_W-1:0]             leave_odd;
  logic [   SEED_W-1:0]             running_now;
  logic [       NB-1:0][SEED_W-1:0] dead;
  logic [   SEED_W-1:0]             running_nxt;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      counts[b] = i_bin_ok[b] ? i_counts[b] : '0;
    end
    reach[0] = counts[0];
    held[0]  = '0;
    for (int k = 1; k <= DEAD_MAX; k++) begin
      reach[k] = i_first ? '0 : history_r[k];
      held[k]  = history_r[k];
    end
    for (int k = DEAD_MAX + 1; k < 2 ** SPAN_W; k++) begin
      reach[k] = '0;
      held[k]  = '0;
    end
    running_now = i_first ? '0 : running_r;
    if (i_first) begin
      leave_even = '0;
      leave_odd  = (i_span == SPAN_W'(1)) ? counts[0] : '0;
    end else if (block_span_r == '0) begin
      leave_even = '0;
      leave_odd  = '0;
    end else begin
      leave_even = held[block_span_r];
      leave_odd  = (block_span_r == SPAN_W'(1)) ? counts[0] : held[block_span_r-1'b1];
    end
    dead[0]     = running_now;
    dead[1]     = running_now + SEED_W'(counts[0]) - SEED_W'(leave_even);
    running_nxt = dead[1] + SEED_W'(counts[1]) - SEED_W'(leave_odd);
  end

  always_ff @(posedge i_clk) begin
    if (i_pop && i_first) begin
      block_span_r <= i_span;
    end
    if (i_pop) begin
      running_r    <= running_nxt;
      history_r[1] <= counts[1];
      history_r[2] <= counts[0];
      for (int k = 3; k <= DEAD_MAX; k++) begin
        history_r[k] <= reach[k-2];
      end
    end
  end

  assign o_counts = counts;
  assign o_dead   = dead;

  // reset, read by the assertions only
  logic unused_bits;

  assign unused_bits = i_rst_n;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_block_span : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop && !i_first |-> i_span == block_span_r)
    else $error("dead span changed inside a block");
  // verilog_format: on
`endif

endmodule
