// =============================================================================
// tb_fifo.sv : FIFO against a queue model under random push and pop
// =============================================================================

module tb_fifo;

  timeunit 1ns;
  timeprecision 1ps;

  localparam int WIDTH = 16;
  localparam int DEPTH = 5;

  logic             clk = 1'b0;
  logic             rst_n;
  logic             push;
  logic             pop;
  logic             full;
  logic             empty;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [2:0]       level;

  always #1 clk = ~clk;

  mlh_fifo #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) dut (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_push  (push),
    .i_data  (wdata),
    .o_full  (full),
    .i_pop   (pop),
    .o_data  (rdata),
    .o_empty (empty),
    .o_level (level)
  );

  logic [WIDTH-1:0] model[$];
  int               errors = 0;
  int               pops = 0;

  initial begin
    rst_n = 1'b0;
    push  = 1'b0;
    pop   = 1'b0;
    wdata = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4000) begin
      @(posedge clk);
      // model update for the cycle that just ended
      if (push && !full) model.push_back(wdata);
      if (pop && !empty) begin
        void'(model.pop_front());
        pops++;
      end
      #0.1;
      if (level != model.size()) begin
        $error("level %0d, model %0d", level, model.size());
        errors++;
      end
      if (!empty && rdata != model[0]) begin
        $error("head %h, model %h", rdata, model[0]);
        errors++;
      end
      push  <= ($urandom_range(0, 3) != 0) && !full;
      pop   <= ($urandom_range(0, 2) != 0) && !empty;
      wdata <= WIDTH'($urandom);
    end
    if (errors == 0 && pops > 1000) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors, %0d pops", errors, pops);
    $finish;
  end

endmodule
