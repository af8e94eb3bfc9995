// =============================================================================
// tb_env_stream.sv : stream sink against a random source
// =============================================================================

module tb_env_stream;

  timeunit 1ns; timeprecision 1ps;

  import mlh_tb_pkg::*;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 tvalid;
  logic                 tready;
  logic [TB_AXIS_W-1:0] tdata;
  logic                 tlast;
  logic [        127:0] sent       [$];
  bit                   sent_last  [$];
  int                   errors = 0;

  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;

  mlh_tb_stream_sink u_sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(tvalid),
      .o_tready(tready),
      .i_tdata (tdata),
      .i_tlast (tlast)
  );

  mlh_tb_watchdog u_watchdog (.i_clk(clk));

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Source, AXI4-Stream rules
  // ---------------------------------------------------------------------------
  // Valid drops only in a gap, so no edge gets two nonblocking writes of one
  // signal: Verilator 5.052 may keep the first of the two.
  task automatic send_packets(int packets, int gap_percent);
    for (int p = 0; p < packets; p++) begin
      int length;
      length = $urandom_range(1, 40);
      for (int b = 0; b < length; b++) begin
        logic [127:0] d;
        d = {$urandom, $urandom, $urandom, $urandom};
        while ($urandom_range(0, 99) < gap_percent) begin
          tvalid <= 1'b0;
          tdata  <= 'x;
          tlast  <= 1'b0;
          @(posedge clk);
        end
        tvalid <= 1'b1;
        tdata  <= d;
        tlast  <= (b == length - 1);
        sent.push_back(d);
        sent_last.push_back(b == length - 1);
        do @(posedge clk); while (!tready);
      end
    end
    tvalid <= 1'b0;
    tdata  <= 'x;
    tlast  <= 1'b0;
  endtask

  task automatic compare(string phase);
    repeat (2) @(posedge clk);
    check(u_sink.beats.size() == sent.size(), $sformatf(
          "%s: %0d beats sent, %0d received", phase, sent.size(), u_sink.beats.size()));
    foreach (sent[i]) begin
      if (i >= u_sink.beats.size()) break;
      if (u_sink.beats[i] !== sent[i] || u_sink.lasts[i] != sent_last[i]) begin
        check(0, $sformatf("%s: beat %0d differs", phase, i));
        break;
      end
    end
  endtask

  initial begin
    real share;
    rst_n = 1'b0;
    tvalid = 1'b0;
    tdata = '0;
    tlast = 1'b0;
    u_watchdog.limit = 100_000;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // no stall
    send_packets(20, 30);
    compare("no stall");

    // random stall of a quarter of the cycles
    u_sink.stall_percent = 25;
    u_sink.stall_cycles  = 0;
    u_sink.active_cycles = 0;
    send_packets(200, 0);
    share = u_sink.stall_share();
    $display("stall share %0.3f", share);
    check(share > 0.22 && share < 0.28, $sformatf("stall share %0.3f, 0.25 set", share));
    compare("random stall");

    // long stalls
    u_sink.stall_percent = 10;
    u_sink.long_every    = 300;
    u_sink.long_length   = 120;
    send_packets(50, 10);
    compare("long stall");

    check(u_sink.packets == 270, $sformatf("%0d packets counted", u_sink.packets));
    check(u_sink.protocol_errors == 0, "protocol error on a legal source");
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
