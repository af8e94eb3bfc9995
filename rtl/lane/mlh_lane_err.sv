// =============================================================================
// mlh_lane_err.sv : error events of the eight lanes, merged
// =============================================================================

module mlh_lane_err
  import mlh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       [NUM_BANKS-1:0] i_err_valid,
    input err_event_t [NUM_BANKS-1:0] i_err,

    output logic       o_err_valid,
    output err_event_t o_err
);

  // ---------------------------------------------------------------------------
  // One waiting event a lane
  // ---------------------------------------------------------------------------
  logic       [NUM_BANKS-1:0] pending_r;
  err_event_t [NUM_BANKS-1:0] held_r;
  logic       [NUM_BANKS-1:0] grant;

  mlh_rr_arb #(
      .N(NUM_BANKS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (pending_r),
      .i_advance(1'b1),
      .o_grant  (grant)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= (pending_r & ~grant) | i_err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      if (i_err_valid[lane]) begin
        held_r[lane] <= i_err[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output, one event a cycle
  // ---------------------------------------------------------------------------
  logic       out_valid_r;
  err_event_t out_r;
  err_event_t picked;

  always_comb begin
    picked = '0;
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      if (grant[lane]) begin
        picked = held_r[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= |grant;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= picked;
  end

  assign o_err_valid = out_valid_r;
  assign o_err       = out_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_no_overwrite : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_err_valid & pending_r & ~grant) == '0)
    else $error("lane error event arrived while the previous one still waits");
  // verilog_format: on
`endif

endmodule
