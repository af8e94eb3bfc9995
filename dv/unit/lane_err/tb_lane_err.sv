// =============================================================================
// tb_lane_err.sv : merge of the lanes' error events
// =============================================================================

module tb_lane_err;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

  logic                       clk = 1'b0;
  logic                       rst_n;
  logic       [NUM_BANKS-1:0] in_valid;
  err_event_t [NUM_BANKS-1:0] in_err;
  logic                       out_valid;
  err_event_t                 out_err;

  always #1 clk = ~clk;

  mlh_lane_err dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_err_valid(in_valid),
      .i_err      (in_err),
      .o_err_valid(out_valid),
      .o_err      (out_err)
  );

  // ---------------------------------------------------------------------------
  // Events in flight, by lane
  // ---------------------------------------------------------------------------
  err_event_t sent_q     [NUM_BANKS] [$];
  int         sent_cycle [NUM_BANKS] [$];
  int         last_raise [NUM_BANKS];
  int         cycles = 0;
  int         errors = 0;
  int         raised = 0;
  int         passed = 0;
  int         worst = 0;

  function automatic err_event_t random_event(int lane);
    err_event_t e = '0;
    e.source   = ERR_SRC_LANE;
    e.code     = 8'd1;
    e.parity   = 1'($urandom);
    e.pixel_ok = 1'b1;
    e.pixel    = PIXEL_W'({4'($urandom), 3'(lane)});
    e.unit     = 8'(lane);
    e.info     = 32'($urandom_range(0, 1));
    return e;
  endfunction

  // lanes raise an event at most once every eight cycles, in bursts that hit
  // all lanes at one edge and at random
  initial begin
    rst_n    = 1'b0;
    in_valid = '0;
    in_err   = '0;
    foreach (last_raise[lane]) last_raise[lane] = -100;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int step = 0; step < 4000; step++) begin
      automatic bit burst = (step % 200) < 16 && (step % 8 == 0);
      #0.1;
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        automatic bit raise = (cycles - last_raise[lane] >= 8) && (burst || $urandom_range(0, 19) == 0);
        in_valid[lane] = raise;
        in_err[lane]   = raise ? random_event(lane) : err_event_t'($urandom);
        if (raise) begin
          sent_q[lane].push_back(in_err[lane]);
          sent_cycle[lane].push_back(cycles);
          last_raise[lane] = cycles;
          raised++;
        end
      end
      @(posedge clk);
    end
    #0.1;
    in_valid = '0;
    repeat (20) @(posedge clk);
    foreach (sent_q[lane]) begin
      if (sent_q[lane].size() != 0) begin
        errors++;
        $error("lane %0d: %0d events never passed", lane, sent_q[lane].size());
      end
    end
    if (errors == 0 && raised > 0 && raised == passed) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors, %0d raised, %0d passed", errors, raised, passed);
    $display("events %0d, longest wait %0d cycles", raised, worst);
    $finish;
  end

  // Every event leaves once, in its lane's order. With all eight lanes
  // waiting the last one leaves seven cycles after the first, which this count
  // sees as a wait of ten.
  always @(posedge clk) begin
    cycles++;
    if (rst_n && out_valid) begin
      automatic int lane = int'(out_err.unit);
      if (lane >= NUM_BANKS || sent_q[lane].size() == 0) begin
        errors++;
        $error("event %p passed with none waiting", out_err);
      end else begin
        automatic err_event_t want = sent_q[lane].pop_front();
        automatic int         wait_cycles = cycles - sent_cycle[lane].pop_front();
        if (out_err !== want) begin
          errors++;
          $error("lane %0d: event %p, expected %p", lane, out_err, want);
        end
        if (wait_cycles > worst) worst = wait_cycles;
        if (wait_cycles > 10) begin
          errors++;
          $error("lane %0d: event waited %0d cycles", lane, wait_cycles);
        end
        passed++;
      end
    end
  end

endmodule
