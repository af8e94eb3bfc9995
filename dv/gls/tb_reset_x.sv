// =============================================================================
// tb_reset_x.sv : netlist leaves reset from unknown state
// =============================================================================

module tb_reset_x;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

  localparam int NUM_PIXELS = `MLH_GLS_PIXELS;
  localparam int NUM_PORTS = `MLH_GLS_PORTS;
  localparam int NUM_ECHOES = `MLH_GLS_ECHOES;
  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES = 256;

  // ===========================================================================
  // Block with idle inputs
  // ===========================================================================
  logic                                clk = 1'b0;
  logic                                rst_n;
  logic [   NUM_PORTS-1:0]             ev_valid;
  logic [   NUM_PORTS-1:0]             ev_seg;
  logic [   NUM_PORTS-1:0][HALF_W-1:0] ev_data;
  logic [   NUM_PORTS-1:0]             ev_parity;
  logic                                ref_valid;
  logic [     STAMP_W-1:0]             ref_time;
  logic                                fire;
  logic [    DITHER_W-1:0]             fire_dither;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic [  APB_ADDR_W-1:0]             paddr;
  logic [  APB_DATA_W-1:0]             pwdata;
  logic [APB_DATA_W/8-1:0]             pstrb;
  logic [             2:0]             pprot;
  logic [  APB_DATA_W-1:0]             prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                tvalid;
  logic                                tready;
  logic [      AXIS_W-1:0]             tdata;
  logic                                tlast;
  logic [    AXI_ID_W-1:0]             awid;
  logic [  AXI_ADDR_W-1:0]             awaddr;
  logic [             7:0]             awlen;
  logic [             2:0]             awsize;
  logic [             1:0]             awburst;
  logic [             3:0]             awcache;
  logic [             2:0]             awprot;
  logic                                awvalid;
  logic                                awready;
  logic [  AXI_DATA_W-1:0]             wdata;
  logic [AXI_DATA_W/8-1:0]             wstrb;
  logic                                wlast;
  logic                                wvalid;
  logic                                wready;
  logic [    AXI_ID_W-1:0]             bid;
  logic [             1:0]             bresp;
  logic                                bvalid;
  logic                                bready;
  logic                                irq;

  always #1.111 clk = ~clk;

  mlh_top #(
      .NUM_PIXELS(NUM_PIXELS),
      .NUM_PORTS (NUM_PORTS),
      .NUM_ECHOES(NUM_ECHOES)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ev_valid   (ev_valid),
      .i_ev_seg     (ev_seg),
      .i_ev_data    (ev_data),
      .i_ev_parity  (ev_parity),
      .i_ref_valid  (ref_valid),
      .i_ref_time   (ref_time),
      .o_fire       (fire),
      .o_fire_dither(fire_dither),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_tvalid     (tvalid),
      .i_tready     (tready),
      .o_tdata      (tdata),
      .o_tlast      (tlast),
      .o_awid       (awid),
      .o_awaddr     (awaddr),
      .o_awlen      (awlen),
      .o_awsize     (awsize),
      .o_awburst    (awburst),
      .o_awcache    (awcache),
      .o_awprot     (awprot),
      .o_awvalid    (awvalid),
      .i_awready    (awready),
      .o_wdata      (wdata),
      .o_wstrb      (wstrb),
      .o_wlast      (wlast),
      .o_wvalid     (wvalid),
      .i_wready     (wready),
      .i_bid        (bid),
      .i_bresp      (bresp),
      .i_bvalid     (bvalid),
      .o_bready     (bready),
      .o_irq        (irq)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  logic [9:0] control;
  assign control = {fire, pready, pslverr, tvalid, tlast, awvalid, wvalid, wlast, bready, irq};

  // outputs that must be low while reset is held
  logic [6:0] handshake;
  assign handshake = {fire, pready, tvalid, awvalid, wvalid, bready, irq};

  int errors = 0;

  task automatic check_known(input string phase, input int cycle);
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 10)
        $display(
            "%s cycle %0d: unknown control output fire=%b pready=%b pslverr=%b tvalid=%b tlast=%b awvalid=%b wvalid=%b wlast=%b bready=%b irq=%b",
            phase,
            cycle,
            fire,
            pready,
            pslverr,
            tvalid,
            tlast,
            awvalid,
            wvalid,
            wlast,
            bready,
            irq
        );
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  int unknown_data;

  initial begin
    rst_n     = 1'b0;
    ev_valid  = '0;
    ev_seg    = '0;
    ev_data   = '0;
    ev_parity = '0;
    ref_valid = 1'b0;
    ref_time  = '0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    pstrb     = '0;
    pprot     = '0;
    tready    = 1'b1;
    awready   = 1'b1;
    wready    = 1'b1;
    bid       = '0;
    bresp     = '0;
    bvalid    = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.2;
    check_known("reset", RESET_CYCLES);
    if (handshake !== '0) begin
      errors++;
      $display(
          "reset: a handshake output is not low: fire pready tvalid awvalid wvalid bready irq = %b",
          handshake);
    end

    rst_n = 1'b1;
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(posedge clk);
      #0.2;
      check_known("idle", cycle);
    end

    unknown_data = 0;
    foreach (tdata[i]) unknown_data += $isunknown(tdata[i]);
    foreach (wdata[i]) unknown_data += $isunknown(wdata[i]);
    foreach (awaddr[i]) unknown_data += $isunknown(awaddr[i]);
    foreach (prdata[i]) unknown_data += $isunknown(prdata[i]);
    foreach (fire_dither[i]) unknown_data += $isunknown(fire_dither[i]);
    $display("data output bits unknown after %0d idle cycles: %0d", IDLE_CYCLES, unknown_data);

    if (errors == 0) $display("TEST PASSED");
    else $error("%0d unknown or wrong control outputs", errors);
    $finish;
  end

endmodule
