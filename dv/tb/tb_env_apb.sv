// =============================================================================
// tb_env_apb.sv : APB4 master against a memory slave with wait states
// =============================================================================

module tb_env_apb;

  timeunit 1ns; timeprecision 1ps;

  import mlh_tb_pkg::*;

  logic                       clk = 1'b0;
  logic                       rst_n;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [  TB_APB_ADDR_W-1:0] paddr;
  logic [  TB_APB_DATA_W-1:0] pwdata;
  logic [TB_APB_DATA_W/8-1:0] pstrb;
  logic [                2:0] pprot;
  logic [  TB_APB_DATA_W-1:0] prdata;
  logic                       pready;
  logic                       pslverr;
  logic [               31:0] mem                 [256];
  int                         wait_left = 0;
  int                         errors = 0;
  int                         protocol_errors = 0;

  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;

  mlh_tb_apb_master u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  mlh_tb_watchdog u_watchdog (.i_clk(clk));

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Slave, 0 to 3 wait states, PSLVERR above 0x400
  // ---------------------------------------------------------------------------
  logic setup_seen = 1'b0;

  always @(posedge clk) begin
    pready  <= 1'b0;
    pslverr <= 1'b0;
    prdata  <= '0;
    if (psel && !penable) begin
      setup_seen <= 1'b1;
      wait_left  <= $urandom_range(0, 3);
    end
    if (psel && penable) begin
      if (!setup_seen) protocol_errors++;
      if (pready) begin
        setup_seen <= 1'b0;
      end else if (wait_left > 0) begin
        wait_left <= wait_left - 1;
      end else begin
        pready  <= 1'b1;
        pslverr <= paddr >= 12'h400;
        if (paddr < 12'h400) begin
          if (pwrite) begin
            for (int b = 0; b < 4; b++) if (pstrb[b]) mem[paddr[9:2]][8*b+:8] <= pwdata[8*b+:8];
          end else begin
            prdata <= mem[paddr[9:2]];
          end
        end
      end
    end
  end

  initial begin
    logic [31:0] model [256];
    logic [31:0] data;
    bit          error;
    rst_n = 1'b0;
    foreach (mem[i]) begin
      mem[i]   = '0;
      model[i] = '0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    repeat (300) begin
      int          index;
      logic [31:0] value;
      logic [ 3:0] strb;
      index = $urandom_range(0, 255);
      value = $urandom;
      strb  = 4'($urandom_range(1, 15));
      if ($urandom_range(0, 1)) begin
        u_apb.write(12'(4 * index), value, strb);
        for (int b = 0; b < 4; b++) if (strb[b]) model[index][8*b+:8] = value[8*b+:8];
      end else begin
        u_apb.read(12'(4 * index), data);
        check(data == model[index], $sformatf(
              "read of word %0d: 0x%08h, model 0x%08h", index, data, model[index]));
      end
    end

    u_apb.transfer(1'b1, 12'h800, 32'h1, 4'hf, data, error);
    check(error, "PSLVERR not returned to the caller");
    check(u_apb.timeouts == 0 && protocol_errors == 0, "APB handshake error");
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
