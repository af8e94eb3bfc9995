// =============================================================================
// tb_sqrt.sv : square root against exact integer arithmetic
// =============================================================================

module tb_sqrt;

  timeunit 1ns; timeprecision 1ps;

`ifdef SQRT_WIDE
  localparam int ROOT_W = 28;
  localparam int LATENCY = 14;
`else
  localparam int ROOT_W = 13;
  localparam int LATENCY = 14;
`endif
  localparam int IN_W = 2 * ROOT_W;
  localparam int TAG_W = 8;
  localparam int COUNT = 5000;

  logic              clk = 1'b0;
  logic              rst_n;
  logic              valid;
  logic [IN_W-1:0]   value;
  logic [TAG_W-1:0]  tag;
  logic              out_valid;
  logic [ROOT_W-1:0] root;
  logic [TAG_W-1:0]  out_tag;

  always #1 clk = ~clk;

  mlh_isqrt #(
    .ROOT_W (ROOT_W),
    .TAG_W  (TAG_W),
    .LATENCY(LATENCY)
  ) dut (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_valid (valid),
    .i_value (value),
    .i_tag   (tag),
    .o_valid (out_valid),
    .o_root  (root),
    .o_tag   (out_tag)
  );

  typedef struct {
    longint           root;
    logic [TAG_W-1:0] tag;
    longint           due;
  } expect_t;

  expect_t expected[$];
  longint  cycle = 0;
  int      errors = 0;
  int      checked = 0;

  // largest r with r x r <= x, by search on exact integers
  function automatic longint model(input longint x);
    longint low;
    longint high;
    longint mid;
    low  = 0;
    high = longint'(1) << ROOT_W;
    while (high - low > 1) begin
      mid = (low + high) / 2;
      if (mid * mid <= x) low = mid;
      else high = mid;
    end
    return low;
  endfunction

  function automatic logic [IN_W-1:0] pick();
    longint root_pick;
    root_pick = {$urandom, $urandom} & ((longint'(1) << ROOT_W) - 1);
    case ($urandom_range(
      0, 6
    ))
      0: return IN_W'(root_pick * root_pick);
      1: return (root_pick == 0) ? '0 : IN_W'(root_pick * root_pick - 1);
      2: return '1;
      3: return '0;
      default: return IN_W'({$urandom, $urandom}) >> $urandom_range(0, IN_W);
    endcase
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    rst_n = 1'b0;
    valid = 1'b0;
    value = '0;
    tag   = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int idx = 0; idx < COUNT; idx++) begin
      @(posedge clk);
      #0.1;
      valid = ($urandom_range(0, 3) != 0);
      value = pick();
      tag   = TAG_W'($urandom);
      if (valid) begin
        expected.push_back('{root: model(longint'(value)), tag: tag, due: cycle + LATENCY});
      end
    end
    @(posedge clk);
    #0.1;
    valid = 1'b0;
    repeat (LATENCY + 4) @(posedge clk);
    if (expected.size() != 0) begin
      $error("%0d results missing", expected.size());
      errors++;
    end
    if (errors == 0 && checked > 3000) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors, %0d checked", errors, checked);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("result with none expected");
        errors++;
      end else begin
        expect_t item;
        item = expected.pop_front();
        checked++;
        if (longint'(root) != item.root || out_tag !== item.tag || cycle != item.due) begin
          $error("root %0d tag %h at %0d, expected %0d tag %h at %0d", root, out_tag, cycle,
                 item.root, item.tag, item.due);
          errors++;
        end
      end
    end
  end

  initial begin
    #100000;
    $error("watchdog: cycle limit reached");
    $finish;
  end

endmodule
