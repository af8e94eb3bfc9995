// =============================================================================
// tb_event_stats.sv : late and invalid-shot counters over all ports
// =============================================================================

module tb_event_stats;

  timeunit 1ns; timeprecision 1ps;

  localparam int NUM_PORTS = 8;
  localparam int WATCHDOG = 20000;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 clear;
  logic [NUM_PORTS-1:0] late;
  logic [NUM_PORTS-1:0] invalid;
  logic [         31:0] stat_late;
  logic [         31:0] stat_invalid;

  always #1 clk = ~clk;

  mlh_event_stats #(
    .NUM_PORTS(NUM_PORTS)
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_stats_clear (clear),
    .i_late        (late),
    .i_invalid     (invalid),
    .o_stat_late   (stat_late),
    .o_stat_invalid(stat_invalid)
  );

  int errors = 0;
  int cycles = 0;
  int exp_late = 0;
  int exp_invalid = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $error("watchdog");
      $finish;
    end
  end

  initial begin
    rst_n   = 1'b0;
    clear   = 1'b0;
    late    = '0;
    invalid = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // several ports in one cycle, every pulse counted
    repeat (5000) begin
      late    <= NUM_PORTS'($urandom);
      invalid <= ($urandom_range(0, 3) == 0) ? '1 : NUM_PORTS'($urandom);
      @(posedge clk);
      exp_late += $countones(late);
      exp_invalid += $countones(invalid);
    end
    late    <= '0;
    invalid <= '0;
    repeat (4) @(posedge clk);
    if (stat_late != 32'(exp_late) || stat_invalid != 32'(exp_invalid)) begin
      $error("late %0d/%0d invalid %0d/%0d", stat_late, exp_late, stat_invalid, exp_invalid);
      errors++;
    end

    // clear
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    if (stat_late != 0 || stat_invalid != 0) begin
      $error("counters not cleared");
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
