// =============================================================================
// mlh_tb_pin_log.sv : records the block's inputs for the transaction model
// =============================================================================

module mlh_tb_pin_log
  import mlh_tb_pkg::*;
  import mlh_model_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic [      NUM_PORTS-1:0]                i_ev_valid,
    input logic [      NUM_PORTS-1:0]                i_ev_seg,
    input logic [      NUM_PORTS-1:0][TB_HALF_W-1:0] i_ev_data,
    input logic [      NUM_PORTS-1:0]                i_ev_parity,
    input logic                                      i_ref_valid,
    input logic [     TB_STAMP_W-1:0]                i_ref_time,
    input logic                                      i_fire,
    input logic [    TB_DITHER_W-1:0]                i_fire_dither,
    input logic [               15:0]                i_fire_row,
    input logic                                      i_psel,
    input logic                                      i_penable,
    input logic                                      i_pwrite,
    input logic [  TB_APB_ADDR_W-1:0]                i_paddr,
    input logic [  TB_APB_DATA_W-1:0]                i_pwdata,
    input logic [TB_APB_DATA_W/8-1:0]                i_pstrb,
    input logic [  TB_APB_DATA_W-1:0]                i_prdata,
    input logic                                      i_pready,
    input logic                                      i_pslverr
);

  timeunit 1ns; timeprecision 1ps;

  mlh_pin_log log = new();
  longint     cycle = 0;

  // Records are cleared in reset, so the model starts from the reset state.
  // An APB transfer whose setup lies in the last reset cycle completes after
  // it and is kept.
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      log.clear(cycle + 1);
    end else begin
      for (int p = 0; p < NUM_PORTS; p++)
      if (i_ev_valid[p])
        log.halves.push_back('{cycle, p, i_ev_seg[p], i_ev_data[p], i_ev_parity[p]});
      if (i_ref_valid) log.strobes.push_back('{cycle, int'(i_ref_time)});
      if (i_fire) log.fires.push_back('{cycle, int'(i_fire_dither), int'(i_fire_row)});
      if (i_psel && i_penable && i_pready)
        log.apb.push_back('{cycle, i_pwrite, i_paddr, i_pwdata, i_pstrb, i_pslverr, i_prdata});
    end
  end

endmodule
