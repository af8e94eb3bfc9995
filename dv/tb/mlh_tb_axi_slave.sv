// =============================================================================
// mlh_tb_axi_slave.sv : AXI4 write memory slave with error injection
// =============================================================================

module mlh_tb_axi_slave
  import mlh_tb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic [    TB_AXI_ID_W-1:0] i_awid,
    input  logic [  TB_AXI_ADDR_W-1:0] i_awaddr,
    input  logic [                7:0] i_awlen,
    input  logic [                2:0] i_awsize,
    input  logic [                1:0] i_awburst,
    input  logic [                3:0] i_awcache,
    input  logic [                2:0] i_awprot,
    input  logic                       i_awvalid,
    output logic                       o_awready,
    input  logic [  TB_AXI_DATA_W-1:0] i_wdata,
    input  logic [TB_AXI_DATA_W/8-1:0] i_wstrb,
    input  logic                       i_wlast,
    input  logic                       i_wvalid,
    output logic                       o_wready,
    output logic [    TB_AXI_ID_W-1:0] o_bid,
    output logic [                1:0] o_bresp,
    output logic                       o_bvalid,
    input  logic                       i_bready
);

  timeunit 1ns; timeprecision 1ps;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct {
    int          index;
    logic [3:0]  id;
    logic [31:0] addr;
    int          beats;
    int          received;
    logic [1:0]  resp;
    longint      aw_cycle;
    longint      b_cycle;
    int          strobed_bytes;
    int          first_beat;
  } burst_t;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int                              aw_ready_percent = 100;
  int                              w_ready_percent = 100;
  int                              b_delay_max = 4;
  int                              max_outstanding = 8;
  int                              max_beats = 16;
  logic      [                1:0] error_of_burst                 [int];
  // the response of burst hold_index waits until release_count bursts of ID
  // release_id have been accepted and cycle release_cycle has come, and
  // responses of other IDs pass it
  int                              hold_index = -1;
  int                              release_id = -1;
  int                              release_count = 0;
  int                              release_seen = 0;
  longint                          release_cycle = 0;
  longint                          seed = 64'hae15_0000_0000_0005;
  mlh_tb_rng                       rng = new(seed);

  // ---------------------------------------------------------------------------
  // Record
  // ---------------------------------------------------------------------------
  logic      [                7:0] mem                            [longint];
  burst_t                          bursts                         [$];
  logic      [  TB_AXI_DATA_W-1:0] beat_data                      [$];
  logic      [TB_AXI_DATA_W/8-1:0] beat_strb                      [$];
  int                              aw_count = 0;
  int                              b_count = 0;
  int                              w_beats = 0;
  int                              outstanding = 0;
  int                              peak_outstanding = 0;
  int                              protocol_errors = 0;
  longint                          cycle = 0;

  int                              data_burst = 0;
  int                              b_wait = 0;
  int                              b_queue                        [$];
  int                              b_pick = 0;
  logic                            aw_held = 1'b0;
  logic                            w_held = 1'b0;
  logic                            b_held = 1'b0;
  logic      [  TB_AXI_ADDR_W-1:0] held_awaddr;
  logic      [                7:0] held_awlen;
  logic      [  TB_AXI_DATA_W-1:0] held_wdata;
  bit                              reset_seen = 1'b0;

  typedef struct {
    logic [TB_AXI_DATA_W-1:0]   data;
    logic [TB_AXI_DATA_W/8-1:0] strb;
    logic                       last;
  } beat_t;

  beat_t w_queue[$];

  initial begin
    o_awready = 1'b0;
    o_wready  = 1'b0;
    o_bvalid  = 1'b0;
    o_bid     = '0;
    o_bresp   = '0;
  end

  function automatic void protocol(string what);
    protocol_errors++;
    $error("AXI protocol: %s", what);
  endfunction

  function automatic void inject(int burst_index, logic [1:0] resp);
    error_of_burst[burst_index] = resp;
  endfunction

  // first waiting response that is not held and has no held one of its ID ahead
  function automatic int response_pick();
    logic [15:0] blocked;
    blocked = '0;
    foreach (b_queue[k]) begin
      burst_t b;
      b = bursts[b_queue[k]];
      if (b.index == hold_index && (release_seen < release_count || cycle < release_cycle))
        blocked[b.id] = 1'b1;
      else if (!blocked[b.id]) return k;
    end
    return -1;
  endfunction

  function automatic longint word_of(longint addr);
    return addr & ~longint'(15);
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;

    if (!i_rst_n) begin
      // outputs are only defined after the first edge in reset
      if (reset_seen && (i_awvalid || i_wvalid)) protocol("AWVALID or WVALID high in reset");
      reset_seen = 1'b1;
      w_queue.delete();
      bursts.delete();
      beat_data.delete();
      beat_strb.delete();
      b_queue.delete();
      aw_count     = 0;
      b_count      = 0;
      release_seen = 0;
      data_burst   = 0;
      outstanding  = 0;
      aw_held      = 1'b0;
      w_held       = 1'b0;
      b_held       = 1'b0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_bvalid  <= 1'b0;
    end else begin
      reset_seen = 1'b0;
      // address
      if (aw_held && (!i_awvalid || i_awaddr !== held_awaddr || i_awlen !== held_awlen))
        protocol("AW changed or dropped while stalled");
      if (i_awvalid && o_awready) begin
        burst_t b;
        b.index         = aw_count;
        b.id            = i_awid;
        b.addr          = i_awaddr;
        b.beats         = int'(i_awlen) + 1;
        b.received      = 0;
        b.resp          = error_of_burst.exists(aw_count) ? error_of_burst[aw_count] : RESP_OKAY;
        b.aw_cycle      = cycle;
        b.b_cycle       = -1;
        b.strobed_bytes = 0;
        b.first_beat    = -1;
        if (i_awsize != 3'd4) protocol($sformatf("AWSIZE %0d", i_awsize));
        if (i_awburst != 2'b01) protocol("AWBURST is not INCR");
        if (i_awcache != 4'b0011) protocol($sformatf("AWCACHE %b", i_awcache));
        if (i_awprot != 3'b000) protocol($sformatf("AWPROT %b", i_awprot));
        if (i_awaddr[3:0] != 0) protocol($sformatf("AWADDR 0x%08h not beat aligned", i_awaddr));
        if (b.beats > max_beats) protocol($sformatf("burst of %0d beats", b.beats));
        if ((i_awaddr & 32'hfff) + b.beats * 16 > 4096)
          protocol($sformatf("burst at 0x%08h of %0d beats crosses 4 KB", i_awaddr, b.beats));
        bursts.push_back(b);
        if (int'(i_awid) == release_id) release_seen++;
        aw_count++;
        outstanding++;
        if (outstanding > peak_outstanding) peak_outstanding = outstanding;
        if (outstanding > max_outstanding)
          protocol($sformatf("%0d bursts outstanding", outstanding));
      end
      aw_held     = i_awvalid && !o_awready;
      held_awaddr = i_awaddr;
      held_awlen  = i_awlen;

      // data, in address order; a beat may come before its address
      if (w_held && (!i_wvalid || i_wdata !== held_wdata))
        protocol("W changed or dropped while stalled");
      if (i_wvalid && o_wready) begin
        beat_t w;
        w.data = i_wdata;
        w.strb = i_wstrb;
        w.last = i_wlast;
        w_queue.push_back(w);
        if (w_queue.size() > 64) protocol("write data far ahead of its address");
      end
      while (w_queue.size() > 0 && data_burst < bursts.size()) begin
        burst_t b;
        beat_t  w;
        longint a;
        w = w_queue.pop_front();
        b = bursts[data_burst];
        a = longint'(b.addr) + 16 * b.received;
        if (b.resp == RESP_OKAY) begin
          for (int k = 0; k < 16; k++) if (w.strb[k]) mem[a+k] = w.data[8*k+:8];
        end
        for (int k = 0; k < 16; k++) b.strobed_bytes += w.strb[k];
        if (b.received == 0) b.first_beat = beat_data.size();
        beat_data.push_back(w.data);
        beat_strb.push_back(w.strb);
        b.received++;
        w_beats++;
        if (w.last != (b.received == b.beats))
          protocol($sformatf("WLAST %0d at beat %0d of %0d", w.last, b.received, b.beats));
        bursts[data_burst] = b;
        if (b.received == b.beats) begin
          b_queue.push_back(data_burst);
          data_burst++;
        end
      end
      w_held     = i_wvalid && !o_wready;
      held_wdata = i_wdata;

      // response, in order within an ID
      if (o_bvalid && i_bready) begin
        bursts[b_queue[b_pick]].b_cycle = cycle;
        b_queue.delete(b_pick);
        b_count++;
        outstanding--;
        b_wait = rng.range(0, b_delay_max);
        o_bvalid <= 1'b0;
      end else if (!o_bvalid && b_queue.size() > 0) begin
        if (b_wait > 0) b_wait--;
        else begin
          b_pick = response_pick();
          if (b_pick >= 0) begin
            o_bvalid <= 1'b1;
            o_bid    <= bursts[b_queue[b_pick]].id;
            o_bresp  <= bursts[b_queue[b_pick]].resp;
          end
        end
      end

      o_awready <= rng.range(0, 99) < aw_ready_percent;
      o_wready  <= rng.range(0, 99) < w_ready_percent;
    end
  end

  function automatic logic [127:0] read_beat(longint addr);
    logic [127:0] d;
    for (int k = 0; k < 16; k++) d[8*k+:8] = mem.exists(addr + k) ? mem[addr+k] : 8'h00;
    return d;
  endfunction

endmodule
