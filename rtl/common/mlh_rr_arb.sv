// =============================================================================
// mlh_rr_arb.sv : round-robin arbiter with one-hot grant
// =============================================================================

module mlh_rr_arb #(
  parameter int N = 4
) (
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic [N-1:0] i_req,
  input  logic         i_advance,  // grant taken this cycle
  output logic [N-1:0] o_grant
);

  // ---------------------------------------------------------------------------
  // Priority mask
  // ---------------------------------------------------------------------------
  // Requests at or above the pointer win first. The double-width trick keeps
  // the search to one priority encoder per half.
  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req = i_req & mask_r;

  always_comb begin
    masked_grant = '0;
    plain_grant  = '0;
    for (int idx = N - 1; idx >= 0; idx--) begin
      if (masked_req[idx]) begin
        masked_grant = N'(1) << idx;
      end
      if (i_req[idx]) begin
        plain_grant = N'(1) << idx;
      end
    end
  end

  assign o_grant = (|masked_req) ? masked_grant : plain_grant;

  // mask covers everything above the last grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && (|o_grant)) begin
      mask_r <= ~((o_grant << 1) - 1'b1) & ~o_grant;
      if (o_grant[N-1]) begin
        mask_r <= '1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_grant));
  a_grant_requested : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant & ~i_req) == '0);
  a_work_conserving : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|i_req) |-> (|o_grant));
`endif

endmodule
