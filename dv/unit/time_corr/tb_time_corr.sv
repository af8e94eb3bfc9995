// =============================================================================
// tb_time_corr.sv : shot lookup outcomes and corrected time
// =============================================================================

module tb_time_corr;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

  localparam int WATCHDOG = 50000;

  logic                       clk = 1'b0;
  logic                       rst_n;
  logic                       valid;
  event_t                     ev;
  shot_entry_t [NUM_TAGS-1:0] table_in;
  logic                       out_valid;
  cevent_t                    out_event;
  logic                       inc;
  logic                       inc_half;
  logic                       early;
  logic        [   TAG_W-1:0] early_tag;
  logic                       late;
  logic                       invalid;

  always #1 clk = ~clk;

  mlh_time_corr dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_valid        (valid),
    .i_event        (ev),
    .i_shot_table   (table_in),
    .o_valid        (out_valid),
    .o_event        (out_event),
    .o_inflight_inc (inc),
    .o_inflight_half(inc_half),
    .o_early        (early),
    .o_early_tag    (early_tag),
    .o_late         (late),
    .o_invalid      (invalid)
  );

  // ---------------------------------------------------------------------------
  // Expected outcome per cycle, from the spec table
  // ---------------------------------------------------------------------------
  typedef struct {
    logic    fwd;
    logic    late;
    logic    invalid;
    cevent_t cev;
  } outcome_t;

  outcome_t pipe          [$];
  int       errors = 0;
  int       cycles = 0;
  int       negatives = 0;
  int       forwarded = 0;
  int       lates = 0;
  int       invalids = 0;

  function automatic outcome_t model(input logic v, input event_t e,
                                     input shot_entry_t [NUM_TAGS-1:0] tbl);
    outcome_t    o;
    shot_entry_t s;
    o.fwd     = 1'b0;
    o.late    = 1'b0;
    o.invalid = 1'b0;
    o.cev     = '0;
    if (v) begin
      s = tbl[e.tag];
      if (!s.live) o.late = 1'b1;
      else if (s.invalid || !s.ref_seen) o.invalid = 1'b1;
      else begin
        o.fwd       = 1'b1;
        o.cev.pixel = e.pixel;
        o.cev.ctime = CTIME_W'(int'(e.stamp) - int'(s.dither) - int'(s.ref_time));
        o.cev.tot   = e.tot;
        o.cev.tag   = e.tag;
        o.cev.first = e.first;
        o.cev.ctx   = s.ctx;
      end
    end
    return o;
  endfunction

  always @(posedge clk) begin
    outcome_t now_in;
    outcome_t one_ago;
    outcome_t two_ago;
    cycles++;
    if (cycles > WATCHDOG) begin
      $error("watchdog");
      $finish;
    end
    if (rst_n) begin
      // early is combinational in the lookup cycle
      if (early !== (valid && table_in[ev.tag].live && !table_in[ev.tag].invalid
                     && !table_in[ev.tag].ref_seen)
          || (early && early_tag != ev.tag)) begin
        $error("early %b tag %0d", early, early_tag);
        errors++;
      end
      now_in = model(valid, ev, table_in);
      pipe.push_back(now_in);
      if (pipe.size() > 3) void'(pipe.pop_front());
      if (pipe.size() == 3) begin
        one_ago = pipe[1];
        two_ago = pipe[0];
        if (late !== one_ago.late || invalid !== one_ago.invalid) begin
          $error("late %b invalid %b, expected %b %b", late, invalid, one_ago.late,
                 one_ago.invalid);
          errors++;
        end
        if (out_valid !== two_ago.fwd || inc !== two_ago.fwd) begin
          $error("valid %b inc %b, expected %b", out_valid, inc, two_ago.fwd);
          errors++;
        end else if (out_valid) begin
          forwarded++;
          if (out_event.ctime < 0) negatives++;
          if (out_event !== two_ago.cev || inc_half !== two_ago.cev.ctx.half) begin
            $error("event %h, expected %h", out_event, two_ago.cev);
            errors++;
          end
        end
        lates += late;
        invalids += invalid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    rst_n    = 1'b0;
    valid    = 1'b0;
    ev       = '0;
    table_in = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // dither and reference larger than the stamp give a negative time
    table_in[3].live     <= 1'b1;
    table_in[3].ref_seen <= 1'b1;
    table_in[3].dither   <= 8'd255;
    table_in[3].ref_time <= 15'd80;
    table_in[3].ctx      <= '{half: 1'b1, pass: PASS_FINE, parity: 1'b1};
    @(posedge clk);
    valid    <= 1'b1;
    ev       <= '0;
    ev.tag   <= 3'd3;
    ev.stamp <= 15'd100;
    ev.pixel <= 7'd37;
    @(posedge clk);
    ev.stamp <= 15'd0;
    @(posedge clk);
    ev.stamp             <= 15'd32767;
    table_in[3].dither   <= 8'd0;
    table_in[3].ref_time <= 15'd0;
    @(posedge clk);
    valid <= 1'b0;
    repeat (4) @(posedge clk);
    if (negatives != 2) begin
      $error("negative times forwarded %0d, expected 2", negatives);
      errors++;
    end

    // random table and events, one event a cycle
    repeat (20000) begin
      valid <= $urandom_range(0, 3) != 0;
      ev    <= event_t'($urandom);
      for (int t = 0; t < NUM_TAGS; t++) begin
        if ($urandom_range(0, 15) == 0) begin
          table_in[t].live     <= $urandom_range(0, 5) != 0;
          table_in[t].ref_seen <= $urandom_range(0, 3) != 0;
          table_in[t].invalid  <= $urandom_range(0, 5) == 0;
          table_in[t].dither   <= 8'($urandom);
          table_in[t].ref_time <= 15'($urandom);
          table_in[t].ctx      <= 3'($urandom);
        end
      end
      @(posedge clk);
    end
    valid <= 1'b0;
    repeat (4) @(posedge clk);

    $display("forwarded %0d, negative %0d, late %0d, invalid %0d", forwarded, negatives, lates,
             invalids);
    if (errors == 0 && forwarded > 1000 && lates > 100 && invalids > 100) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
