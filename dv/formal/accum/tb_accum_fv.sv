// =============================================================================
// tb_accum_fv.sv : count check properties under random stimulus
// =============================================================================

module tb_accum_fv;

  timeunit 1ns; timeprecision 1ps;

  localparam int CYCLES = 60000;
  localparam int WATCHDOG = CYCLES + 1000;

  logic       clk = 1'b0;
  logic       rst_n;
  logic       upd_valid;
  logic [2:0] upd_word;
  logic       upd_odd;
  logic       stop;
  logic [2:0] target;
  logic       item_ready;
  logic       check;
  logic       check_ok;

  always #1 clk = ~clk;

  mlh_accum_fv dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_upd_valid (upd_valid),
      .i_upd_word  (upd_word),
      .i_upd_odd   (upd_odd),
      .i_stop      (stop),
      .i_target    (target),
      .i_item_ready(item_ready),
      .o_check     (check),
      .o_check_ok  (check_ok)
  );

  int errors = 0;
  int checks = 0;
  int stop_pct;

  initial begin
    rst_n      = 1'b0;
    upd_valid  = 1'b0;
    upd_word   = '0;
    upd_odd    = 1'b0;
    stop       = 1'b0;
    target     = '0;
    item_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cyc = 0; cyc < CYCLES; cyc++) begin
      // long runs reach saturation, short ones mix words
      if (cyc % 5000 == 0) stop_pct = (stop_pct == 0) ? 1 : ((stop_pct == 1) ? 8 : 0);
      upd_valid  <= ($urandom_range(9) < 8);
      upd_word   <= ($urandom_range(1) == 0) ? dut.target_r : 3'($urandom);
      upd_odd    <= ($urandom_range(2) == 0);
      stop       <= ($urandom_range(999) < stop_pct * 3 + 1);
      target     <= 3'($urandom);
      item_ready <= ($urandom_range(3) != 0);
      @(posedge clk);
      if (check) begin
        checks++;
        if (!check_ok) errors++;
      end
    end
    if (errors == 0 && checks > 50) $display("TEST PASSED, %0d read-backs", checks);
    else $error("TEST FAILED, %0d of %0d read-backs wrong", errors, checks);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: no finish in %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
