// =============================================================================
// tb_recip.sv : reciprocal against the exact quotient, 16 and 23 bits
// =============================================================================

module tb_recip;

  timeunit 1ns; timeprecision 1ps;

  import mlh_lane_pkg::*;

  logic                 clk = 1'b0;
  logic                 en;
  logic [RECIP_X_W-1:0] x;
  logic [RECIP_Q_W-1:0] q;
  logic [RECIP_L_W-1:0] shift;

  always #1 clk = ~clk;

  mlh_recip dut (
      .i_clk  (clk),
      .i_en   (en),
      .i_x    (x),
      .o_q    (q),
      .o_shift(shift)
  );

  // wide input of the live count, normalized in 23 bits
  localparam int WIDE_L_W = $clog2(LIVE_X_W);

  logic [ LIVE_X_W-1:0] x_wide;
  logic [RECIP_Q_W-1:0] q_wide;
  logic [ WIDE_L_W-1:0] shift_wide;

  mlh_recip #(
      .X_W(LIVE_X_W)
  ) dut_wide (
      .i_clk  (clk),
      .i_en   (en),
      .i_x    (x_wide),
      .o_q    (q_wide),
      .o_shift(shift_wide)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  function automatic void model(input logic [RECIP_X_W-1:0] value, output longint exp_q,
                                output int exp_shift);
    longint norm;
    if (value == 0) value = 1;
    exp_shift = 0;
    norm      = longint'(value);
    while (norm < 64'd32768) begin
      norm = norm << 1;
      exp_shift++;
    end
    exp_q = ((64'd1 << 37) + norm - 1) / norm;
  endfunction

  // top 16 bits of the input normalized in LIVE_X_W bits
  function automatic void model_wide(input logic [LIVE_X_W-1:0] value, output longint exp_q,
                                     output int exp_shift);
    longint norm;
    if (value == 0) value = 1;
    exp_shift = 0;
    norm      = longint'(value);
    while (norm < (64'd1 << (LIVE_X_W - 1))) begin
      norm = norm << 1;
      exp_shift++;
    end
    norm  = norm >> (LIVE_X_W - RECIP_X_W);
    exp_q = ((64'd1 << 37) + norm - 1) / norm;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus: every input once in order, then random and edge values, with
  // random enable gaps
  // ---------------------------------------------------------------------------
  logic [RECIP_X_W-1:0] sent             [        $];
  int                   errors = 0;
  int                   checked = 0;
  int                   cycles = 0;
  logic [RECIP_X_W-1:0] pipe_x           [RECIP_LAT];
  logic [ LIVE_X_W-1:0] pipe_x_wide      [RECIP_LAT];
  int                   wide_checked = 0;
  int                   pipe_fill = 0;

  function automatic logic [RECIP_X_W-1:0] pick(input int index);
    if (index < 65536) return RECIP_X_W'(index);
    case ($urandom_range(
        0, 5
    ))
      0: return '1;
      1: return RECIP_X_W'(1) << $urandom_range(0, 15);
      2: return (RECIP_X_W'(1) << $urandom_range(0, 15)) - 1'b1;
      3: return (RECIP_X_W'(1) << $urandom_range(0, 15)) + 1'b1;
      default: return RECIP_X_W'($urandom);
    endcase
  endfunction

  // every mantissa with random low bits at a random shift, then edges
  function automatic logic [LIVE_X_W-1:0] pick_wide(input int index);
    logic [LIVE_X_W-1:0] value;
    if (index < 65536) begin
      value = {RECIP_X_W'(index), (LIVE_X_W - RECIP_X_W)'($urandom)};
      return value >> $urandom_range(0, LIVE_X_W - 1);
    end
    case ($urandom_range(
        0, 4
    ))
      0: return '1;
      1: return LIVE_X_W'(1) << $urandom_range(0, LIVE_X_W - 1);
      2: return LIVE_X_W'($urandom_range(1, 16384)) << 8;
      3: return LIVE_X_W'($urandom_range(0, 1));
      default: return LIVE_X_W'($urandom);
    endcase
  endfunction

  initial begin
    automatic int index = 0;
    en     = 1'b0;
    x      = '0;
    x_wide = '0;
    while (index < 65536 + 20000) begin
      @(posedge clk);
      #0.1;
      cycles++;
      if (en) begin
        // the enabled edge moved the pipe by one
        for (int stage = RECIP_LAT - 1; stage > 0; stage--) begin
          pipe_x[stage]      = pipe_x[stage-1];
          pipe_x_wide[stage] = pipe_x_wide[stage-1];
        end
        pipe_x[0]      = x;
        pipe_x_wide[0] = x_wide;
        if (pipe_fill < RECIP_LAT) pipe_fill++;
        if (pipe_fill == RECIP_LAT) begin
          longint exp_q;
          int     exp_shift;
          model(pipe_x[RECIP_LAT-1], exp_q, exp_shift);
          checked++;
          if (q != RECIP_Q_W'(exp_q) || shift != RECIP_L_W'(exp_shift)) begin
            errors++;
            if (errors < 10)
              $error(
                  "x %0d: q %0d shift %0d, expected %0d %0d",
                  pipe_x[RECIP_LAT-1],
                  q,
                  shift,
                  exp_q,
                  exp_shift
              );
          end
          model_wide(pipe_x_wide[RECIP_LAT-1], exp_q, exp_shift);
          wide_checked++;
          if (q_wide != RECIP_Q_W'(exp_q) || shift_wide != WIDE_L_W'(exp_shift)) begin
            errors++;
            if (errors < 10)
              $error(
                  "wide x %0d: q %0d shift %0d, expected %0d %0d",
                  pipe_x_wide[RECIP_LAT-1],
                  q_wide,
                  shift_wide,
                  exp_q,
                  exp_shift
              );
          end
        end
      end
      en = (index >= 65536) ? ($urandom_range(0, 3) != 0) : 1'b1;
      if (en) begin
        x      = pick(index);
        x_wide = pick_wide(index);
        index++;
      end
    end
    if (errors == 0 && checked > 80000 && wide_checked == checked) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors, %0d and %0d wide checked", errors, checked, wide_checked);
    $finish;
  end

  initial begin
    #1ms;
    $error("watchdog");
    $finish;
  end

endmodule
