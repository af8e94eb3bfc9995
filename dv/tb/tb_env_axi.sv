// =============================================================================
// tb_env_axi.sv : AXI4 write slave against a task master
// =============================================================================

module tb_env_axi;

  timeunit 1ns; timeprecision 1ps;

  import mlh_tb_pkg::*;

  logic                       clk = 1'b0;
  logic                       rst_n;
  logic [    TB_AXI_ID_W-1:0] awid;
  logic [  TB_AXI_ADDR_W-1:0] awaddr;
  logic [                7:0] awlen;
  logic                       awvalid;
  logic                       awready;
  logic [  TB_AXI_DATA_W-1:0] wdata;
  logic [TB_AXI_DATA_W/8-1:0] wstrb;
  logic                       wlast;
  logic                       wvalid;
  logic                       wready;
  logic [    TB_AXI_ID_W-1:0] bid;
  logic [                1:0] bresp;
  logic                       bvalid;
  logic                       bready;
  int                         errors = 0;

  typedef struct {
    logic [31:0] addr;
    int          beats;
  } req_t;

  req_t         issued   [$];
  logic [  1:0] responses[$];
  logic [127:0] model    [longint];

  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;

  mlh_tb_axi_slave u_slave (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (3'd4),
      .i_awburst(2'b01),
      .i_awcache(4'b0011),
      .i_awprot (3'b000),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .o_bvalid (bvalid),
      .i_bready (bready)
  );

  mlh_tb_watchdog u_watchdog (.i_clk(clk));

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Master, address ahead of data, at most 8 outstanding
  // ---------------------------------------------------------------------------
  int outstanding = 0;
  int data_next = 0;

  // Valid drops only before a wait, so no edge gets two nonblocking writes of
  // one signal: Verilator 5.052 may keep the first of the two.
  task automatic address_channel(int bursts);
    for (int n = 0; n < bursts; n++) begin
      req_t r;
      r.beats = $urandom_range(1, 16);
      r.addr  = 32'h1000_0000 + 32'(n) * 256;
      if (outstanding >= 8) begin
        awvalid <= 1'b0;
        while (outstanding >= 8) @(posedge clk);
      end
      awvalid <= 1'b1;
      awid    <= 4'(n);
      awaddr  <= r.addr;
      awlen   <= 8'(r.beats - 1);
      do @(posedge clk); while (!awready);
      issued.push_back(r);
      outstanding++;
    end
    awvalid <= 1'b0;
  endtask

  task automatic data_channel(int bursts);
    while (data_next < bursts) begin
      req_t r;
      if (data_next >= issued.size()) begin
        wvalid <= 1'b0;
        wlast  <= 1'b0;
        while (data_next >= issued.size()) @(posedge clk);
      end
      r = issued[data_next];
      for (int b = 0; b < r.beats; b++) begin
        logic [127:0] d;
        d = {$urandom, $urandom, $urandom, $urandom};
        wvalid <= 1'b1;
        wdata  <= d;
        wstrb  <= '1;
        wlast  <= (b == r.beats - 1);
        do @(posedge clk); while (!wready);
        model[longint'(r.addr)+16*b] = d;
      end
      data_next++;
    end
    wvalid <= 1'b0;
    wlast  <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (bvalid && bready) begin
      responses.push_back(bresp);
      outstanding--;
    end
  end

  initial begin
    rst_n                    = 1'b0;
    awvalid                  = 1'b0;
    wvalid                   = 1'b0;
    wlast                    = 1'b0;
    bready                   = 1'b1;
    awid                     = '0;
    awaddr                   = '0;
    awlen                    = '0;
    wdata                    = '0;
    wstrb                    = '0;
    u_watchdog.limit         = 100_000;
    u_slave.aw_ready_percent = 60;
    u_slave.w_ready_percent  = 70;
    u_slave.b_delay_max      = 20;
    u_slave.inject(3, 2'b10);
    u_slave.inject(7, 2'b11);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    fork
      address_channel(40);
      data_channel(40);
    join
    while (responses.size() < 40) @(posedge clk);

    foreach (responses[n]) begin
      logic [1:0] expected;
      expected = (n == 3) ? 2'b10 : (n == 7) ? 2'b11 : 2'b00;
      check(responses[n] == expected, $sformatf(
            "burst %0d answered %b, %b expected", n, responses[n], expected));
    end
    foreach (model[a]) begin
      int n;
      n = int'((a - 64'h1000_0000) / 256);
      if (n == 3 || n == 7)
        check(u_slave.read_beat(a) == '0, $sformatf("errored burst %0d written", n));
      else check(u_slave.read_beat(a) == model[a], $sformatf("memory at 0x%08h differs", a));
    end
    check(u_slave.peak_outstanding <= 8 && u_slave.peak_outstanding >= 2, $sformatf(
          "peak of %0d outstanding", u_slave.peak_outstanding));
    check(u_slave.protocol_errors == 0, "protocol error on a legal master");
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
