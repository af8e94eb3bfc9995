// =============================================================================
// tb_router_fv.sv : random pushes into the crossbar delivery checker
// =============================================================================

module tb_router_fv;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

  localparam int NP = 2;
  localparam int NPIX = 32;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 1000;

  logic                    clk = 1'b0;
  logic                    rst_n;
  logic                    watch;
  logic    [       NP-1:0] push;
  bevent_t [       NP-1:0] push_event;
  logic    [NUM_BANKS-1:0] bq_ready;

  int                      cycle = 0;
  int                      outs = 0;
  int                      drains = 0;

  always #1 clk = ~clk;

  mlh_router_fv #(
      .NUM_PIXELS(NPIX),
      .NUM_PORTS (NP),
      .CNT_W     (16)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_watch     (watch),
      .i_push      (push),
      .i_push_event(push_event),
      .i_bq_ready  (bq_ready)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
    if (rst_n) begin
      outs <= outs + $countones(dut.out_fire);
      if (dut.quiet_r == 8'(dut.QUIET)) drains <= drains + 1;
    end
  end

  initial begin
    rst_n      = 1'b0;
    watch      = 1'b0;
    push       = '0;
    push_event = '0;
    bq_ready   = '1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int i = 0; i < CYCLES; i++) begin
      bit quiet;
      @(negedge clk);
      quiet = (i % 500) >= 470;
      watch = ($urandom_range(0, 300) == 0);
      for (int p = 0; p < NP; p++) begin
        push[p]             = !quiet && ($urandom_range(0, 2) != 0);
        push_event[p]       = bevent_t'({$urandom, $urandom});
        push_event[p].pixel = PIXEL_W'(p * 16 + $urandom_range(0, 15));
        push_event[p].ctime = CTIME_W'(dut.push_seq_r[p]);
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        bq_ready[b] = quiet || ($urandom_range(0, 2) != 0);
      end
    end
    @(negedge clk);
    push = '0;
    repeat (20) @(negedge clk);

    if (outs > 1000 && drains > 10 && dut.armed_r) $display("TEST PASSED");
    else $error("TEST FAILED, %0d events out, %0d drains, watched %0b", outs, drains, dut.armed_r);
    $finish;
  end

endmodule
