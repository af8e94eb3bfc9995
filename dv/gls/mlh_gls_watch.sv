// =============================================================================
// mlh_gls_watch.sv : progress and unknown outputs of a netlist test
// =============================================================================

module mlh_gls_watch;

  timeunit 1ns; timeprecision 1ps;

  localparam longint REPORT_CYCLES = 10_000;

  // ===========================================================================
  // Progress
  // ===========================================================================
  always @(posedge tb_top.clk) begin
    if (tb_top.u_watchdog.cycle > 0 && tb_top.u_watchdog.cycle % REPORT_CYCLES == 0) begin
      $display("cycle %0d: %0d shots fired, %0d packets received", tb_top.u_watchdog.cycle,
               tb_top.u_laser.shots.size(), tb_top.u_sink.packets);
    end
  end

  // ===========================================================================
  // Control outputs after reset
  // ===========================================================================
  // An unknown handshake output leaves the test waiting for its cycle
  // watchdog, which takes hours on a netlist, so the run is stopped at the
  // first one. A last or error flag counts only with its valid or ready.
  logic [9:0] control;

  assign control = {
    tb_top.fire,
    tb_top.pready,
    tb_top.pslverr && tb_top.pready,
    tb_top.tvalid,
    tb_top.tlast && tb_top.tvalid,
    tb_top.awvalid,
    tb_top.wvalid,
    tb_top.wlast && tb_top.wvalid,
    tb_top.bready,
    tb_top.irq
  };

  always @(negedge tb_top.clk) begin
    if (tb_top.rst_n === 1'b1 && $isunknown(control)) begin
      $error(
          "cycle %0d: unknown control output fire=%b pready=%b pslverr=%b tvalid=%b tlast=%b awvalid=%b wvalid=%b wlast=%b bready=%b irq=%b",
          tb_top.u_watchdog.cycle, tb_top.fire, tb_top.pready, tb_top.pslverr, tb_top.tvalid,
          tb_top.tlast, tb_top.awvalid, tb_top.wvalid, tb_top.wlast, tb_top.bready, tb_top.irq);
      $finish;
    end
  end

endmodule
