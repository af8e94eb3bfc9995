// =============================================================================
// mlh_top.sv : synthesized netlist under the block's name and parameters
// =============================================================================

// The netlist is built for one size, so the parameters given here must match
// the build that was synthesized. The check at the end stops a mismatch.
module mlh_top
  import mlh_pkg::*;
#(
    parameter int NUM_PIXELS = 128,
    parameter int NUM_PORTS  = 8,
    parameter int NUM_ECHOES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // event ports
    input logic [NUM_PORTS-1:0]             i_ev_valid,
    input logic [NUM_PORTS-1:0]             i_ev_seg,
    input logic [NUM_PORTS-1:0][HALF_W-1:0] i_ev_data,
    input logic [NUM_PORTS-1:0]             i_ev_parity,

    // shot strobe and laser
    input  logic                i_ref_valid,
    input  logic [ STAMP_W-1:0] i_ref_time,
    output logic                o_fire,
    output logic [DITHER_W-1:0] o_fire_dither,
    output logic [        15:0] o_fire_row,

    // APB4 slave
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,

    // AXI4-Stream row records
    output logic              o_tvalid,
    input  logic              i_tready,
    output logic [AXIS_W-1:0] o_tdata,
    output logic              o_tlast,

    // AXI4 histogram write master
    output logic [    AXI_ID_W-1:0] o_awid,
    output logic [  AXI_ADDR_W-1:0] o_awaddr,
    output logic [             7:0] o_awlen,
    output logic [             2:0] o_awsize,
    output logic [             1:0] o_awburst,
    output logic [             3:0] o_awcache,
    output logic [             2:0] o_awprot,
    output logic                    o_awvalid,
    input  logic                    i_awready,
    output logic [  AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_DATA_W/8-1:0] o_wstrb,
    output logic                    o_wlast,
    output logic                    o_wvalid,
    input  logic                    i_wready,
    input  logic [    AXI_ID_W-1:0] i_bid,
    input  logic [             1:0] i_bresp,
    input  logic                    i_bvalid,
    output logic                    o_bready,

    // interrupt
    output logic o_irq
);

  mlh_top_gates u_gates (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ev_valid   (i_ev_valid),
      .i_ev_seg     (i_ev_seg),
      .i_ev_data    (i_ev_data),
      .i_ev_parity  (i_ev_parity),
      .i_ref_valid  (i_ref_valid),
      .i_ref_time   (i_ref_time),
      .o_fire       (o_fire),
      .o_fire_dither(o_fire_dither),
      .o_fire_row   (o_fire_row),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_tvalid     (o_tvalid),
      .i_tready     (i_tready),
      .o_tdata      (o_tdata),
      .o_tlast      (o_tlast),
      .o_awid       (o_awid),
      .o_awaddr     (o_awaddr),
      .o_awlen      (o_awlen),
      .o_awsize     (o_awsize),
      .o_awburst    (o_awburst),
      .o_awcache    (o_awcache),
      .o_awprot     (o_awprot),
      .o_awvalid    (o_awvalid),
      .i_awready    (i_awready),
      .o_wdata      (o_wdata),
      .o_wstrb      (o_wstrb),
      .o_wlast      (o_wlast),
      .o_wvalid     (o_wvalid),
      .i_wready     (i_wready),
      .i_bid        (i_bid),
      .i_bresp      (i_bresp),
      .i_bvalid     (i_bvalid),
      .o_bready     (o_bready),
      .o_irq        (o_irq)
  );

  initial begin
    assert (NUM_PIXELS == `MLH_GLS_PIXELS && NUM_PORTS == `MLH_GLS_PORTS && NUM_ECHOES == `MLH_GLS_ECHOES)
    else $fatal(1, "netlist build differs from the testbench parameters");
  end

endmodule
