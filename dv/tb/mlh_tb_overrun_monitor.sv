// =============================================================================
// mlh_tb_overrun_monitor.sv : port overruns at the router outputs
// =============================================================================

module mlh_tb_overrun_monitor
  import mlh_model_pkg::*;
#(
    parameter int NUM_PIXELS = 128,
    parameter int NUM_PORTS  = 8
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic [       NUM_PORTS-1:0]      i_valid,
    input logic [     2*NUM_PORTS-1:0]      i_inflight_dec,
    input logic [     2*NUM_PORTS-1:0]      i_inflight_dec_half,
    input logic [1:0][NUM_PIXELS-1:0]       i_pix_overrun
);

  timeunit 1ns; timeprecision 1ps;

  // Counts clock edges from time zero like the pin log, so both name a cycle
  // by the same number.
  longint                             cycle = 0;
  logic   [       NUM_PORTS-1:0]      valid_r;
  logic   [1:0][NUM_PIXELS-1:0]       flag_r;

  // The overrun decrement follows the event by one cycle, so the event was
  // presented to the router in the cycle before the pulse. A flag is logged
  // when it rises, and a value held through reset is no rise.
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      overrun_pins.delete();
      overrun_flag_pins.delete();
      valid_r <= '0;
      flag_r  <= i_pix_overrun;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++)
      if (i_inflight_dec[NUM_PORTS+port])
        overrun_pins.push_back('{cycle - 1, port, int'(i_inflight_dec_half[NUM_PORTS+port]),
                                 valid_r[port]});
      for (int half = 0; half < 2; half++)
      for (int pixel = 0; pixel < NUM_PIXELS; pixel++)
      if (i_pix_overrun[half][pixel] && !flag_r[half][pixel])
        overrun_flag_pins.push_back('{cycle, half, pixel});
      valid_r <= i_valid;
      flag_r  <= i_pix_overrun;
    end
  end

endmodule

bind mlh_router mlh_tb_overrun_monitor #(
    .NUM_PIXELS(NUM_PIXELS),
    .NUM_PORTS (NUM_PORTS)
) u_overrun_monitor (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_valid            (i_valid),
    .i_inflight_dec     (o_inflight_dec),
    .i_inflight_dec_half(o_inflight_dec_half),
    .i_pix_overrun      (o_pix_overrun)
);
