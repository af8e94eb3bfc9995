// =============================================================================
// mlh_tb_apb_master.sv : APB4 master with read and write tasks
// =============================================================================

module mlh_tb_apb_master
  import mlh_tb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output logic                       o_psel,
    output logic                       o_penable,
    output logic                       o_pwrite,
    output logic [  TB_APB_ADDR_W-1:0] o_paddr,
    output logic [  TB_APB_DATA_W-1:0] o_pwdata,
    output logic [TB_APB_DATA_W/8-1:0] o_pstrb,
    output logic [                2:0] o_pprot,
    input  logic [  TB_APB_DATA_W-1:0] i_prdata,
    input  logic                       i_pready,
    input  logic                       i_pslverr
);

  timeunit 1ns; timeprecision 1ps;

  int                         max_wait = 64;
  int                         accesses = 0;
  int                         timeouts = 0;
  int                         failures = 0;
  bit                         busy = 1'b0;

  // request from the tasks, taken by the bus process
  bit                         request = 1'b0;
  bit                         request_seen = 1'b0;
  bit                         request_write;
  logic [  TB_APB_ADDR_W-1:0] request_addr;
  logic [  TB_APB_DATA_W-1:0] request_wdata;
  logic [TB_APB_DATA_W/8-1:0] request_strb;
  bit                         done = 1'b0;
  logic [  TB_APB_DATA_W-1:0] done_rdata;
  bit                         done_error;
  int                         phase = 0;
  int                         waited = 0;

  // second transfer of a back-to-back pair, set up in the cycle after the
  // first completes
  bit                         follow = 1'b0;
  bit                         follow_write;
  logic [  TB_APB_ADDR_W-1:0] follow_addr;
  logic [  TB_APB_DATA_W-1:0] follow_wdata;
  logic [TB_APB_DATA_W/8-1:0] follow_strb;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  // ---------------------------------------------------------------------------
  // Bus process
  // ---------------------------------------------------------------------------
  // The request is sampled at the falling edge so that a task called after a
  // rising edge starts its setup phase at the next rising edge in every
  // simulator. One idle cycle separates two transfers, except the two of a
  // back-to-back pair.
  always @(negedge i_clk) request_seen = request && !done;

  always @(posedge i_clk) begin
    case (phase)
      0: begin
        if (request_seen) begin
          o_psel    <= 1'b1;
          o_penable <= 1'b0;
          o_pwrite  <= request_write;
          o_paddr   <= request_addr;
          o_pwdata  <= request_write ? request_wdata : '0;
          o_pstrb   <= request_write ? request_strb : '0;
          o_pprot   <= 3'b000;
          phase = 1;
        end
      end
      1: begin
        o_penable <= 1'b1;
        waited = 0;
        phase  = 2;
      end
      default: begin
        if (i_pready || waited >= max_wait) begin
          if (!i_pready) begin
            timeouts++;
            failures++;
            $error("APB %s of 0x%03h got no PREADY in %0d cycles", o_pwrite ? "write" : "read",
                   o_paddr, max_wait);
          end
          done_rdata = i_prdata;
          done_error = i_pslverr;
          done       = 1'b1;
          if (follow) begin
            o_psel    <= 1'b1;
            o_penable <= 1'b0;
            o_pwrite  <= follow_write;
            o_paddr   <= follow_addr;
            o_pwdata  <= follow_write ? follow_wdata : '0;
            o_pstrb   <= follow_write ? follow_strb : '0;
            follow = 1'b0;
            phase  = 1;
          end else begin
            o_psel    <= 1'b0;
            o_penable <= 1'b0;
            o_pwrite  <= 1'b0;
            phase = 0;
          end
        end else begin
          waited++;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Transfer
  // ---------------------------------------------------------------------------
  task automatic transfer(input bit write, input logic [TB_APB_ADDR_W-1:0] addr,
                          input logic [TB_APB_DATA_W-1:0] wdata,
                          input logic [TB_APB_DATA_W/8-1:0] strb,
                          output logic [TB_APB_DATA_W-1:0] rdata, output bit error);
    while (busy) @(posedge i_clk);
    busy          = 1'b1;
    request_write = write;
    request_addr  = addr;
    request_wdata = wdata;
    request_strb  = strb;
    request       = 1'b1;
    wait (done);
    rdata   = done_rdata;
    error   = done_error;
    request = 1'b0;
    done    = 1'b0;
    accesses++;
    busy = 1'b0;
  endtask

  // two transfers with the setup phase of the second in the cycle after the
  // first completes
  task automatic transfer_pair(input bit write[2], input logic [TB_APB_ADDR_W-1:0] addr[2],
                               input logic [TB_APB_DATA_W-1:0] wdata[2],
                               input logic [TB_APB_DATA_W/8-1:0] strb[2],
                               output logic [TB_APB_DATA_W-1:0] rdata[2], output bit error[2]);
    while (busy) @(posedge i_clk);
    busy          = 1'b1;
    follow_write  = write[1];
    follow_addr   = addr[1];
    follow_wdata  = wdata[1];
    follow_strb   = strb[1];
    follow        = 1'b1;
    request_write = write[0];
    request_addr  = addr[0];
    request_wdata = wdata[0];
    request_strb  = strb[0];
    request       = 1'b1;
    for (int i = 0; i < 2; i++) begin
      wait (done);
      rdata[i] = done_rdata;
      error[i] = done_error;
      done     = 1'b0;
    end
    request = 1'b0;
    follow  = 1'b0;
    accesses += 2;
    busy = 1'b0;
  endtask

  task automatic write(input logic [TB_APB_ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    bit          error;
    transfer(1'b1, addr, data, strb, unused, error);
    if (error) begin
      failures++;
      $error("APB write of 0x%03h answered with PSLVERR", addr);
    end
  endtask

  task automatic read(input logic [TB_APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit error;
    transfer(1'b0, addr, '0, '0, data, error);
    if (error) begin
      failures++;
      $error("APB read of 0x%03h answered with PSLVERR", addr);
    end
  endtask

  task automatic read_check(input logic [TB_APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      failures++;
      $error("APB read of 0x%03h: expected 0x%08h, seen 0x%08h (mask 0x%08h)", addr, expected,
             data, mask);
    end
  endtask

endmodule
