// =============================================================================
// tb_framing.sv : random traffic through the framing checker
// =============================================================================

module tb_framing;

  timeunit 1ns;
  timeprecision 1ps;

  import mlh_pkg::*;

`ifdef FR_LARGE
  localparam int NPIX = 128;
  localparam int NECHO = 4;
  localparam int NSRC = 12;
`elsif FR_TWO
  localparam int NPIX = 2;
  localparam int NECHO = 2;
  localparam int NSRC = 2;
`elsif FR_FOUR
  localparam int NPIX = 4;
  localparam int NECHO = 2;
  localparam int NSRC = 2;
`elsif FR_TINY
  localparam int NPIX = 8;
  localparam int NECHO = 2;
  localparam int NSRC = 2;
`else
  localparam int NPIX = 16;
  localparam int NECHO = 2;
  localparam int NSRC = 2;
`endif

  localparam int ROWS = (NPIX < NUM_BANKS) ? 48 : 12;
  localparam int LANES = (NPIX < NUM_BANKS) ? NPIX : NUM_BANKS;
  localparam int CHECKERS = 4;
  localparam int WATCHDOG = ROWS * (NPIX * 40 + 400) + 2000;

  logic                   clk = 1'b0;
  // Low from the start: with a random initial value the item and pass end
  // processes may pass their wait on reset before the reset process runs.
  logic                   rst_n = 1'b0;
  row_cfg_t   [      1:0] row_cfg;
  logic                   stats_clear;
  logic                   pass_end;
  pass_info_t             pass_end_info;
  logic                   item_valid;
  range_out_t             item;
  logic       [ NSRC-1:0] err_valid;
  logic       [1:0][ERR_LOST_W-1:0] err_lost;
  err_event_t [ NSRC-1:0] err;
  logic                   tready;

  logic [CHECKERS-1:0]                   watch;
  logic [CHECKERS-1:0]                   err_watch;
  logic [CHECKERS-1:0][$clog2(NSRC)-1:0] err_watch_src;
  logic [CHECKERS-1:0]                   ready;
  logic [CHECKERS-1:0]                   row_closed;
  logic [CHECKERS-1:0][15:0]             packets;
  logic [CHECKERS-1:0][15:0]             records_checked;
  logic [CHECKERS-1:0][15:0]             errors_checked;
  logic [CHECKERS-1:0]                   tvalid_unused;
  logic [CHECKERS-1:0][AXIS_W-1:0]       tdata_unused;
  logic [CHECKERS-1:0]                   tlast_unused;
  logic [CHECKERS-1:0]                   closed_parity_unused;

  int cycle = 0;
  int fine_ends = 0;
  int closed = 0;
  int rows_sent = 0;
  int ready_pct = 100;
  int err_pct = 5;

  always #1 clk = ~clk;

  // ===========================================================================
  // Checkers, each on its own formatter copy with the same inputs
  // ===========================================================================
  for (genvar copy = 0; copy < CHECKERS; copy++) begin : g_checker
    mlh_out_fmt_fv #(
      .NUM_PIXELS (NPIX),
      .NUM_ECHOES (NECHO),
      .NUM_ERR_SRC(NSRC)
    ) u_checker (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_stats_clear      (stats_clear),
      .i_row_cfg          (row_cfg),
      .i_pass_end         (pass_end),
      .i_pass_end_info    (pass_end_info),
      .i_valid            (item_valid),
      .i_echo             (item),
      .i_err_valid        (err_valid),
      .i_err              (err),
      .i_err_lost         (err_lost),
      .i_tready           (tready),
      .i_watch            (watch[copy]),
      .i_err_watch        (err_watch[copy]),
      .i_err_watch_src    (err_watch_src[copy]),
      .o_ready            (ready[copy]),
      .o_tvalid           (tvalid_unused[copy]),
      .o_tdata            (tdata_unused[copy]),
      .o_tlast            (tlast_unused[copy]),
      .o_row_closed       (row_closed[copy]),
      .o_row_closed_parity(closed_parity_unused[copy]),
      .o_packets          (packets[copy]),
      .o_records_checked  (records_checked[copy]),
      .o_errors_checked   (errors_checked[copy])
    );
  end

  // packets of each record length seen by the first checker
  int headers_two = 0;
  int headers_three = 0;
  int headers_ghost = 0;

  always @(posedge clk) begin
    if (rst_n && g_checker[0].u_checker.beat_take && g_checker[0].u_checker.is_header) begin
      if (tdata_unused[0][STREAM_HDR_TOTALS_BEAT]) headers_three++;
      else headers_two++;
      if (tdata_unused[0][STREAM_HDR_GHOST_EN]) headers_ghost++;
    end
  end

  // ===========================================================================
  // Watchdog, stream sink, error sources and watch choice
  // ===========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles, %0d of %0d packets", cycle, packets[0], ROWS);
      $finish;
    end
    if (rst_n && row_closed[0]) begin
      closed <= closed + 1;
    end
  end

  always @(posedge clk) begin
    if (($urandom % 200) == 0) begin
      ready_pct <= (($urandom % 3) == 0) ? 100 : 10 + ($urandom % 90);
    end
    if (($urandom % 300) == 0) begin
      err_pct <= (($urandom % 4) == 0) ? 60 : ($urandom % 6);
    end
    tready <= ($urandom % 100) < ready_pct;
    for (int src = 0; src < NSRC; src++) begin
      err_valid[src] <= ($urandom % 100) < err_pct;
      err[src]       <= err_event_t'({$urandom, $urandom, $urandom});
    end
    for (int parity = 0; parity < 2; parity++) begin
      err_lost[parity] <= (($urandom % 100) < err_pct) ? ERR_LOST_W'($urandom) : '0;
    end
    for (int copy = 0; copy < CHECKERS; copy++) begin
      watch[copy]         <= ($urandom % 8) == 0;
      err_watch[copy]     <= ($urandom % 4) == 0;
      err_watch_src[copy] <= $clog2(NSRC)'($urandom % NSRC);
    end
  end

  // ===========================================================================
  // Fine and coarse pass ends, at most two rows open
  // ===========================================================================
  // With +interleave the rows come in pairs as in an interleaved run: the
  // coarse pass ends of rows r and r + 1, then their fine pass ends, often in
  // consecutive cycles, and now and then a row alone. Each step waits for the
  // rows that its pass needs closed.
  typedef struct {
    int         need_closed;
    int         gap;
    pass_info_t info;
  } step_t;

  step_t steps[$];
  int    il_pairs = 0;

  function automatic pass_info_t step_info(input int row, input bit fine);
    pass_info_t info;
    info            = pass_info_t'({$urandom, $urandom});
    info.row        = 16'(row);
    info.ctx.pass   = fine ? PASS_FINE : PASS_COARSE;
    info.ctx.half   = 1'(row);
    info.ctx.parity = 1'(row);
    return info;
  endfunction

  task automatic plan_interleaved();
    int row;
    row = 0;
    while (row < ROWS) begin
      bit pair;
      pair = (row + 1 < ROWS) && (($urandom % 5) != 0);
      steps.push_back('{row - 1, $urandom % 40, step_info(row, 1'b0)});
      if (pair) steps.push_back('{row, $urandom % 40, step_info(row + 1, 1'b0)});
      steps.push_back('{row - 1, $urandom % 40, step_info(row, 1'b1)});
      if (pair) begin
        steps.push_back('{row, (($urandom % 2) == 0) ? 0 : $urandom % 40, step_info(row + 1, 1'b1)});
        il_pairs++;
      end
      row += pair ? 2 : 1;
    end
  endtask

  initial begin
    pass_end      = 1'b0;
    pass_end_info = '0;
    wait (rst_n);
    // One nonblocking write of each signal an edge: with two, Verilator 5.052
    // may keep the first.
    if ($test$plusargs("interleave")) begin
      int wait_left;
      plan_interleaved();
      wait_left = steps[0].gap;
      while (steps.size() > 0) begin
        logic       end_now;
        pass_info_t info;
        @(posedge clk);
        end_now = 1'b0;
        info    = pass_info_t'({$urandom, $urandom});
        if (closed >= steps[0].need_closed) begin
          if (wait_left > 0) begin
            wait_left--;
          end else begin
            end_now = 1'b1;
            info    = steps[0].info;
            if (info.ctx.pass == PASS_FINE) fine_ends <= fine_ends + 1;
            void'(steps.pop_front());
            if (steps.size() > 0) wait_left = steps[0].gap;
          end
        end
        pass_end      <= end_now;
        pass_end_info <= info;
      end
    end else begin
      while (fine_ends < ROWS) begin
        logic       end_now;
        pass_info_t info;
        @(posedge clk);
        end_now = 1'b0;
        info    = pass_info_t'({$urandom, $urandom});
        if ((fine_ends - closed < 2) && (($urandom % 20) == 0)) begin
          end_now         = 1'b1;
          info.row        = 16'(fine_ends);
          info.ctx.pass   = PASS_FINE;
          info.ctx.half   = 1'b1;
          info.ctx.parity = 1'(fine_ends);
          fine_ends      <= fine_ends + 1;
        end else if (($urandom % 30) == 0) begin
          end_now       = 1'b1;
          info.ctx.pass = PASS_COARSE;
          info.ctx.half = 1'b0;
        end
        pass_end      <= end_now;
        pass_end_info <= info;
      end
    end
    @(posedge clk);
    pass_end <= 1'b0;
  end

  // ===========================================================================
  // Range items, pixels of a group interleaved, windows in order
  // ===========================================================================
  // Valid drops only before a wait, so no edge gets two nonblocking writes
  // of it.
  task automatic send_item(input range_out_t next);
    item_valid <= 1'b1;
    item       <= next;
    @(posedge clk);
    while (!ready[0]) @(posedge clk);
    while (($urandom % 4) == 0) begin
      item_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  initial begin
    item_valid = 1'b0;
    item       = '0;
    wait (rst_n);
    for (int row = 0; row < ROWS; row++) begin
      int windows;
      windows = 1 + ($urandom % NECHO);
      if (fine_ends <= row) begin
        item_valid <= 1'b0;
        while (fine_ends <= row) @(posedge clk);
      end
      for (int group = 0; group < NPIX / LANES; group++) begin
        int left[NUM_BANKS];
        int sent[NUM_BANKS];
        int remaining;
        remaining = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          left[lane] = windows;
          sent[lane] = 0;
          remaining += windows;
        end
        while (remaining > 0) begin
          int lane;
          range_out_t next;
          lane = $urandom % LANES;
          if (left[lane] == 0) continue;
          next          = range_out_t'({$urandom, $urandom, $urandom, $urandom});
          next.pixel    = PIXEL_W'(group * LANES + lane);
          next.window   = WIN_W'(sent[lane]);
          next.parity   = 1'(row);
          next.pix_last = (left[lane] == 1);
          next.found    = ($urandom % 3) != 0;
          next.ghosts   = GHOST_CNT_W'($urandom % (NUM_CANDS + 1));
          send_item(next);
          left[lane]--;
          sent[lane]++;
          remaining--;
        end
      end
    end
    item_valid <= 1'b0;
  end

  // ===========================================================================
  // Reset, run and result
  // ===========================================================================
  int fails;

  initial begin
    rst_n       = 1'b0;
    stats_clear = 1'b0;
    tready      = 1'b0;
    err_valid   = '0;
    err_lost    = '0;
    err         = '0;
    watch       = '0;
    err_watch   = '0;
    for (int parity = 0; parity < 2; parity++) begin
      row_cfg[parity] = row_cfg_t'({16{$urandom}});
    end
    // Rows of parity 1 send three-beat records, those of parity 0 two. With
    // +ghost the rows of parity 0 reject ghosts, which alone gives them three
    // beats (+ghost_totals adds the totals beat setting), and those of parity
    // 1 send two.
    row_cfg[0].totals_beat = 1'b0;
    row_cfg[0].ghost_en    = 1'b0;
    row_cfg[1].totals_beat = 1'b1;
    row_cfg[1].ghost_en    = 1'b0;
    if ($test$plusargs("ghost")) begin
      row_cfg[0].ghost_en    = 1'b1;
      row_cfg[0].totals_beat = $test$plusargs("ghost_totals");
      row_cfg[1].totals_beat = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    wait (closed == ROWS);
    repeat (20) @(posedge clk);

    fails = 0;
    for (int copy = 0; copy < CHECKERS; copy++) begin
      if (packets[copy] != 16'(ROWS)) begin
        $error("checker %0d: %0d packets, expected %0d", copy, packets[copy], ROWS);
        fails++;
      end
    end
    fails += g_checker[0].u_checker.fails
           + g_checker[1].u_checker.fails
           + g_checker[2].u_checker.fails
           + g_checker[3].u_checker.fails;
    $display("packets %0d, records checked %0d %0d %0d %0d, error events checked %0d %0d %0d %0d",
             packets[0], records_checked[0], records_checked[1], records_checked[2],
             records_checked[3], errors_checked[0], errors_checked[1], errors_checked[2],
             errors_checked[3]);
    if (records_checked[0] + records_checked[1] + records_checked[2] + records_checked[3] < 8) begin
      $error("too few records checked");
      fails++;
    end
    if (errors_checked[0] + errors_checked[1] + errors_checked[2] + errors_checked[3] < 4) begin
      $error("too few error events checked");
      fails++;
    end
    $display("packets with two-beat records %0d, with three-beat records %0d, of ghost rows %0d",
             headers_two, headers_three, headers_ghost);
    if (headers_two == 0 || headers_three == 0) begin
      $error("packets of one record length only");
      fails++;
    end
    if ($test$plusargs("ghost") && headers_ghost == 0) begin
      $error("no packet of a ghost row");
      fails++;
    end
    if (!$test$plusargs("ghost") && headers_ghost != 0) begin
      $error("packet of a ghost row with ghost rejection off");
      fails++;
    end
    if ($test$plusargs("interleave") && il_pairs == 0) begin
      $error("no interleaved pair was run");
      fails++;
    end
    if (fails == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d failures", fails);
    $finish;
  end

endmodule
