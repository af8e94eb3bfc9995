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

  // ---------------------------------------------------------------------------
  // Setup phases in the cycle after a completing cycle
  // ---------------------------------------------------------------------------
  int next_setups = 0;
  bit completed_r = 1'b0;

  always @(posedge clk) begin
    if (completed_r && psel && !penable) next_setups++;
    completed_r <= psel && penable && pready;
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

    // back-to-back pairs, a write and its read back among them
    repeat (100) begin
      bit                  write [2];
      logic [TB_APB_ADDR_W-1:0] addr  [2];
      logic [        31:0] value [2];
      logic [         3:0] strb  [2];
      logic [        31:0] rdata [2];
      bit                  slverr[2];
      int                  index [2];
      for (int i = 0; i < 2; i++) begin
        index[i] = $urandom_range(0, 255);
        write[i] = $urandom_range(0, 1);
        value[i] = $urandom;
        strb[i]  = 4'($urandom_range(1, 15));
      end
      if ($urandom_range(0, 1)) begin
        write[0] = 1'b1;
        write[1] = 1'b0;
        index[1] = index[0];
      end
      foreach (addr[i]) addr[i] = 12'(4 * index[i]);
      u_apb.transfer_pair(write, addr, value, strb, rdata, slverr);
      for (int i = 0; i < 2; i++) begin
        check(!slverr[i], $sformatf("PSLVERR on transfer %0d of a pair", i));
        if (write[i]) begin
          for (int b = 0; b < 4; b++)
          if (strb[i][b]) model[index[i]][8*b+:8] = value[i][8*b+:8];
        end else begin
          check(rdata[i] == model[index[i]], $sformatf(
                "paired read of word %0d: 0x%08h, model 0x%08h", index[i], rdata[i],
                model[index[i]]));
        end
      end
    end
    check(next_setups == 100, $sformatf("%0d of 100 pairs set up in the cycle after completion",
                                        next_setups));

    u_apb.transfer(1'b1, 12'h800, 32'h1, 4'hf, data, error);
    check(error, "PSLVERR not returned to the caller");
    check(u_apb.timeouts == 0 && protocol_errors == 0, "APB handshake error");
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
