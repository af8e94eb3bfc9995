// =============================================================================
// tb_seq_errors.sv : sequencer error events, none lost without a count
// =============================================================================

module tb_seq_errors;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

  localparam int NUM_PORTS = 8;
  localparam int STRAY_W = 4;
  localparam int CYCLES = 40000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                     clk = 1'b0;
  logic                                     rst_n;
  logic                                     fire;
  pass_ctx_t                                fire_ctx;
  logic        [ DITHER_W-1:0]              fire_dither;
  logic                                     next_free;
  logic        [ CYCLES_W-1:0]              retire_time;
  logic        [ CYCLES_W-1:0]              ref_timeout;
  logic        [  STAMP_W-1:0]              ref_limit;
  logic                                     row_parity;
  logic                                     ref_valid;
  logic        [  STAMP_W-1:0]              ref_time;
  logic        [NUM_PORTS-1:0]              early;
  logic        [NUM_PORTS-1:0][  TAG_W-1:0] early_tag;
  shot_entry_t [ NUM_TAGS-1:0]              shot_table;
  logic                                     retire;
  logic        [    TAG_W-1:0]              retire_tag;
  logic                                     retire_valid;
  pass_ctx_t                                retire_ctx;
  logic        [      TAG_W:0]              invalid_inc;
  logic                                     stray;
  logic                                     err_valid;
  err_event_t                               err;
  logic        [          1:0][ERR_LOST_W-1:0] err_lost;

  always #1 clk = ~clk;

  mlh_shot_table #(
    .NUM_PORTS(NUM_PORTS),
    .STRAY_W  (STRAY_W)
  ) dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_fire             (fire),
    .i_fire_ctx         (fire_ctx),
    .i_fire_dither      (fire_dither),
    .o_next_free        (next_free),
    .i_retire_time      ({retire_time, retire_time}),
    .i_ref_timeout      ({ref_timeout, ref_timeout}),
    .i_ref_limit        ({ref_limit, ref_limit}),
    .i_stray_parity     (row_parity),
    .i_ref_valid        (ref_valid),
    .i_ref_time         (ref_time),
    .i_early            (early),
    .i_early_tag        (early_tag),
    .o_shot_table       (shot_table),
    .o_live_halves      (),
    .o_live_parities    (),
    .o_retire           (retire),
    .o_retire_tag       (retire_tag),
    .o_retire_valid_shot(retire_valid),
    .o_retire_ctx       (retire_ctx),
    .o_invalid_inc      (invalid_inc),
    .o_stray            (stray),
    .o_err_valid        (err_valid),
    .o_err              (err),
    .o_err_lost         (err_lost)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // The settings break the commit rules on purpose, so that several shots wait
  // for their strobes and early events can turn many shots invalid at once.
  int fire_pct;
  int strobe_pct;
  int early_pct;

  initial begin
    fire        = 1'b0;
    fire_ctx    = '0;
    fire_dither = '0;
    ref_valid   = 1'b0;
    ref_time    = '0;
    early       = '0;
    early_tag   = '0;
    row_parity  = 1'b0;
    forever begin
      @(negedge clk);
      fire           = rst_n && next_free && ($urandom_range(0, 99) < fire_pct);
      fire_ctx       = pass_ctx_t'($urandom);
      fire_ctx.parity = row_parity;
      fire_dither    = DITHER_W'($urandom);
      ref_valid      = rst_n && ($urandom_range(0, 99) < strobe_pct);
      ref_time       = STAMP_W'($urandom_range(0, 2 * int'(ref_limit)));
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic [TAG_W-1:0] tag;
        tag             = TAG_W'($urandom);
        early[port]     = rst_n && shot_table[tag].live && !shot_table[tag].ref_seen
                        && ($urandom_range(0, 99) < early_pct);
        early_tag[port] = tag;
      end
      if ($urandom_range(0, 199) == 0) row_parity = !row_parity;
    end
  end

  // ---------------------------------------------------------------------------
  // Accounting per parity
  // ---------------------------------------------------------------------------
  // Every stray strobe and every shot that turns invalid must leave as one
  // error event or as one count on the lost output, in the parity it belongs to.
  int cyc = 0;
  int errors = 0;
  int arrived[2];
  int sent[2];
  int lost_seen[2];
  int stray_events = 0;
  int invalid_events = 0;
  int lost_total = 0;
  int waiting_max = 0;
  int waiting[2];
  logic [NUM_TAGS-1:0] was_invalid;

  always @(posedge clk) begin
    cyc++;
    if (!rst_n) begin
      for (int parity = 0; parity < 2; parity++) begin
        arrived[parity]   = 0;
        sent[parity]      = 0;
        lost_seen[parity] = 0;
      end
    end else begin
      // arrivals, strays by the current row and invalid shots by their own row
      if (stray) arrived[row_parity]++;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (shot_table[t].invalid && !was_invalid[t]) begin
          arrived[shot_table[t].ctx.parity]++;
        end
      end
      if (err_valid) begin
        if (err.source != ERR_SRC_SEQ || (err.code != 8'd1 && err.code != 8'd2)) begin
          $error("error event source %0d code %0d", err.source, err.code);
          errors++;
        end
        sent[err.parity]++;
        if (err.code == 8'd2) stray_events++;
        else invalid_events++;
      end
      for (int parity = 0; parity < 2; parity++) begin
        lost_seen[parity] += int'(err_lost[parity]);
        lost_total += int'(err_lost[parity]);
        waiting[parity] = arrived[parity] - sent[parity] - lost_seen[parity];
        if (waiting[parity] > waiting_max) waiting_max = waiting[parity];
        if (waiting[parity] < 0) begin
          $error("parity %0d: %0d events out, %0d lost, only %0d arrived", parity, sent[parity],
                 lost_seen[parity], arrived[parity]);
          errors++;
        end
      end
    end
  end

  // an invalid flag seen in the table marks a new invalid shot once per fire
  always @(posedge clk) begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (!rst_n || (fire && next_free && int'(dut.fire_ptr_r) == t)) was_invalid[t] <= 1'b0;
      else if (shot_table[t].invalid) was_invalid[t] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  task automatic drain();
    fire_pct   = 0;
    strobe_pct = 0;
    early_pct  = 0;
    repeat (400) @(negedge clk);
    for (int parity = 0; parity < 2; parity++) begin
      if (arrived[parity] != sent[parity] + lost_seen[parity]) begin
        $error("parity %0d: %0d arrived, %0d sent and %0d lost", parity, arrived[parity],
               sent[parity], lost_seen[parity]);
        errors++;
      end
    end
  endtask

  initial begin
    rst_n       = 1'b0;
    retire_time = 16'd24;
    ref_timeout = 16'd12;
    ref_limit   = 15'd500;
    fire_pct    = 0;
    strobe_pct  = 0;
    early_pct   = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < 8; phase++) begin
      retire_time = CYCLES_W'($urandom_range(4, 40));
      ref_timeout = CYCLES_W'($urandom_range(1, int'(retire_time) - 1));
      fire_pct    = $urandom_range(30, 100);
      strobe_pct  = $urandom_range(30, 100);
      early_pct   = $urandom_range(0, 20);
      repeat (CYCLES / 8) @(negedge clk);
      drain();
    end

    if (stray_events == 0 || invalid_events == 0) begin
      $error("stray %0d and invalid %0d events, both kinds needed", stray_events, invalid_events);
      errors++;
    end
    $display("stray events %0d, invalid events %0d, lost %0d, most waiting %0d", stray_events,
             invalid_events, lost_total, waiting_max);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

  initial begin
    #(4 * CYCLES + 20000);
    $error("watchdog: cycle limit reached");
    $finish;
  end

endmodule
