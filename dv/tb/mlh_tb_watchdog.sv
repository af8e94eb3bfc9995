// =============================================================================
// mlh_tb_watchdog.sv : cycle limit of a test run
// =============================================================================

module mlh_tb_watchdog (
    input logic i_clk
);

  timeunit 1ns; timeprecision 1ps;

  longint limit = 200_000;
  longint cycle = 0;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle == limit) begin
      $error("watchdog: no end after %0d cycles", limit);
      $finish;
    end
  end

endmodule
