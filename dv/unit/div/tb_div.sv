// =============================================================================
// tb_div.sv : divider against exact integer division
// =============================================================================

module div_case #(
  parameter int NUM_W = 16,
  parameter int DEN_W = 8,
  parameter int QUO_W = 8,
  parameter int COUNT = 4000
) (
  input  logic clk,
  input  logic rst_n,
  output int   errors,
  output int   checked,
  output logic finished
);

  timeunit 1ns; timeprecision 1ps;

  localparam int TAG_W = 16;

  logic             valid;
  logic [NUM_W-1:0] num;
  logic [DEN_W-1:0] den;
  logic [TAG_W-1:0] tag;
  logic             out_valid;
  logic [QUO_W-1:0] quo;
  logic             sat;
  logic             zero;
  logic [TAG_W-1:0] out_tag;

  mlh_div #(
    .NUM_W (NUM_W),
    .DEN_W (DEN_W),
    .QUO_W (QUO_W),
    .TAG_W (TAG_W)
  ) dut (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_valid (valid),
    .i_num   (num),
    .i_den   (den),
    .i_tag   (tag),
    .o_valid (out_valid),
    .o_quo   (quo),
    .o_sat   (sat),
    .o_zero  (zero),
    .o_tag   (out_tag)
  );

  typedef struct {
    logic [QUO_W-1:0] quo;
    logic             sat;
    logic             zero;
    logic [TAG_W-1:0] tag;
    longint           due;
  } expect_t;

  expect_t expected[$];
  longint  cycle = 0;

  // exact model on 128-bit integers
  function automatic expect_t model(input logic [NUM_W-1:0] n, input logic [DEN_W-1:0] d);
    expect_t          result;
    logic [127:0]     wide_q;
    result.zero = (d == '0);
    if (result.zero) begin
      result.sat = 1'b1;
      result.quo = '1;
    end else begin
      wide_q     = 128'(n) / 128'(d);
      result.sat = wide_q >= (128'(1) << QUO_W);
      result.quo = result.sat ? '1 : QUO_W'(wide_q);
    end
    return result;
  endfunction

  function automatic logic [127:0] wide_random(input int width);
    logic [127:0] value;
    value = {$urandom, $urandom, $urandom, $urandom};
    value = value >> (128 - width);
    // spread the magnitudes
    return value >> $urandom_range(0, width);
  endfunction

  task automatic pick(output logic [NUM_W-1:0] n, output logic [DEN_W-1:0] d);
    logic [127:0] limit;
    case ($urandom_range(
      0, 9
    ))
      0: begin
        n = NUM_W'(wide_random(NUM_W));
        d = '0;
      end
      1: begin
        n = '1;
        d = DEN_W'(1);
      end
      2: begin
        d = DEN_W'(wide_random(DEN_W));
        if (d == '0) d = 1;
        limit = (128'(d) << QUO_W);
        n = (limit - 1) >> NUM_W == 0 ? NUM_W'(limit - 1) : '1;
      end
      3: begin
        d = DEN_W'(wide_random(DEN_W));
        if (d == '0) d = 1;
        limit = (128'(d) << QUO_W);
        n = limit >> NUM_W == 0 ? NUM_W'(limit) : '1;
      end
      4: begin
        n = '0;
        d = DEN_W'(wide_random(DEN_W));
      end
      5: begin
        n = '1;
        d = '1;
      end
      default: begin
        n = NUM_W'(wide_random(NUM_W));
        d = DEN_W'(wide_random(DEN_W));
      end
    endcase
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    errors   = 0;
    checked  = 0;
    finished = 0;
    valid    = 1'b0;
    num      = '0;
    den      = '0;
    tag      = '0;
    @(posedge rst_n);
    for (int idx = 0; idx < COUNT; idx++) begin
      @(posedge clk);
      #0.1;
      valid = ($urandom_range(0, 3) != 0);
      pick(num, den);
      tag = TAG_W'($urandom);
      if (valid) begin
        expect_t item;
        item     = model(num, den);
        item.tag = tag;
        item.due = cycle + QUO_W + 1;
        expected.push_back(item);
      end
    end
    @(posedge clk);
    #0.1;
    valid = 1'b0;
    repeat (QUO_W + 4) @(posedge clk);
    if (expected.size() != 0) begin
      $error("div %0d/%0d/%0d: %0d results missing", NUM_W, DEN_W, QUO_W, expected.size());
      errors++;
    end
    finished = 1;
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("div %0d/%0d/%0d: result with none expected", NUM_W, DEN_W, QUO_W);
        errors++;
      end else begin
        expect_t item;
        item = expected.pop_front();
        checked++;
        if (quo !== item.quo || sat !== item.sat || zero !== item.zero
            || out_tag !== item.tag || cycle != item.due) begin
          $error(
            "div %0d/%0d/%0d: got q %h sat %b zero %b tag %h at %0d, expected q %h sat %b zero %b tag %h at %0d",
            NUM_W, DEN_W, QUO_W, quo, sat, zero, out_tag, cycle, item.quo, item.sat, item.zero,
            item.tag, item.due);
          errors++;
        end
      end
    end
  end

endmodule

module tb_div;

  timeunit 1ns; timeprecision 1ps;

  logic clk = 1'b0;
  logic rst_n;
  int   errors[3];
  int   checked[3];
  logic finished[3];

  always #1 clk = ~clk;

  // offset, intensity and mean time over threshold as used in ranging
  div_case #(
    .NUM_W(48),
    .DEN_W(41),
    .QUO_W(8)
  ) u_offset (
    .clk      (clk),
    .rst_n    (rst_n),
    .errors   (errors[0]),
    .checked  (checked[0]),
    .finished (finished[0])
  );
  div_case #(
    .NUM_W(32),
    .DEN_W(13),
    .QUO_W(16)
  ) u_intensity (
    .clk      (clk),
    .rst_n    (rst_n),
    .errors   (errors[1]),
    .checked  (checked[1]),
    .finished (finished[1])
  );
  div_case #(
    .NUM_W(22),
    .DEN_W(18),
    .QUO_W(6)
  ) u_tot (
    .clk      (clk),
    .rst_n    (rst_n),
    .errors   (errors[2]),
    .checked  (checked[2]),
    .finished (finished[2])
  );

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (finished[0] && finished[1] && finished[2]);
    if (errors[0] + errors[1] + errors[2] == 0
        && checked[0] > 2000 && checked[1] > 2000 && checked[2] > 2000) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED, errors %0d %0d %0d, checked %0d %0d %0d", errors[0], errors[1],
             errors[2], checked[0], checked[1], checked[2]);
    end
    $finish;
  end

  initial begin
    #50000;
    $error("watchdog: cycle limit reached");
    $finish;
  end

endmodule
