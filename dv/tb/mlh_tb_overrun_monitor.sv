// =============================================================================
// mlh_tb_overrun_monitor.sv : port overruns at the router outputs
// =============================================================================

module mlh_tb_overrun_monitor
  import mlh_model_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [NUM_PORTS-1:0]   i_valid,
    input logic [2*NUM_PORTS-1:0] i_inflight_dec,
    input logic [2*NUM_PORTS-1:0] i_inflight_dec_half
);

  timeunit 1ns; timeprecision 1ps;

  // Counts clock edges from time zero like the pin log, so both name a cycle
  // by the same number.
  longint                 cycle = 0;
  logic   [NUM_PORTS-1:0] valid_r;

  // The overrun decrement follows the event by one cycle, so the event was
  // presented to the router in the cycle before the pulse.
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      overrun_pins.delete();
      valid_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++)
      if (i_inflight_dec[NUM_PORTS+port])
        overrun_pins.push_back('{cycle - 1, port, int'(i_inflight_dec_half[NUM_PORTS+port]),
                                 valid_r[port]});
      valid_r <= i_valid;
    end
  end

endmodule

bind mlh_router mlh_tb_overrun_monitor #(
    .NUM_PORTS(NUM_PORTS)
) u_overrun_monitor (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_valid            (i_valid),
    .i_inflight_dec     (o_inflight_dec),
    .i_inflight_dec_half(o_inflight_dec_half)
);
