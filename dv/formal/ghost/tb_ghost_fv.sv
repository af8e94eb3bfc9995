// =============================================================================
// tb_ghost_fv.sv : ghost stage checker under random rows
// =============================================================================

module tb_ghost_fv;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

`ifdef GF_LARGE
  localparam int NUM_PIXELS = 128;
`elsif GF_SMALL
  localparam int NUM_PIXELS = 32;
`else
  localparam int NUM_PIXELS = 16;
`endif
  localparam int PIX_PER_BANK = NUM_PIXELS / NUM_BANKS;
  localparam int GROUP_GAP = 17;
  localparam int LEAVE_MAX = 32;  // the stage's share of the zoom budget
  localparam int ROWS = 400;
  localparam int WATCHDOG = 4000000;

  logic                           clk = 1'b0;
  logic                           rst_n;
  row_cfg_t       [          1:0] row_cfg;
  logic           [NUM_BANKS-1:0] cand_valid;
  coarse_result_t [NUM_BANKS-1:0] cand;
  logic           [NUM_BANKS-1:0] cand_ready;
  logic                           out_valid;
  zoom_result_t                   out_result;
  logic                           stats_clear;
  logic           [  STATS_W-1:0] stat_ghosts;
  logic           [         31:0] taken;
  logic           [         31:0] bypassed;
  logic           [         31:0] decided;
  logic           [         31:0] lost;

  always #1 clk = ~clk;

  mlh_ghost #(
      .NUM_PIXELS  (NUM_PIXELS),
      .PIX_PER_BANK(PIX_PER_BANK)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_row_cfg    (row_cfg),
      .i_cand_valid (cand_valid),
      .i_cand       (cand),
      .o_cand_ready (cand_ready),
      .o_valid      (out_valid),
      .o_result     (out_result),
      .i_stats_clear(stats_clear),
      .o_stat_ghosts(stat_ghosts)
  );

  mlh_ghost_check #(
      .NUM_PIXELS  (NUM_PIXELS),
      .PIX_PER_BANK(PIX_PER_BANK),
      .GROUP_GAP   (GROUP_GAP),
      .TRACK_ALL   (1'b1)
  ) u_check (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_row_cfg     (row_cfg),
      .i_cand_valid  (cand_valid),
      .i_cand        (cand),
      .i_cand_ready  (cand_ready),
      .i_valid       (out_valid),
      .i_result      (out_result),
      .i_stats_clear (stats_clear),
      .i_stat_ghosts (stat_ghosts),
      .i_track_lpix  ('0),
      .i_track_bank  ('0),
      .i_track_parity(1'b0),
      .o_taken       (taken),
      .o_bypassed    (bypassed),
      .o_decided     (decided),
      .o_lost        (lost)
  );

  // ===========================================================================
  // Random rows
  // ===========================================================================
  // Candidates cluster round a few bins with estimates from the whole range,
  // so that sources, ghosts and results at the cap all occur.
  function automatic coarse_result_t random_result(int lpix, int parity, int centre[4]);
    coarse_result_t result;
    int             count;
    int             used   [$];
    result         = '0;
    result.lpix    = LPIX_W'(lpix);
    result.parity  = parity[0];
    result.denom   = SHOTS_W'($urandom);
    result.ambient = CBIN_W'($urandom);
    result.reject  = PIX_TOTAL_W'($urandom);
    result.oow     = PIX_TOTAL_W'($urandom);
    result.flags   = pix_flags_t'($urandom);
    count          = ($urandom_range(0, 3) == 0) ? NUM_CANDS : $urandom_range(0, NUM_CANDS);
    for (int cand_index = 0; cand_index < count; cand_index++) begin
      int bin;
      bit fresh;
      do begin
        bin = ($urandom_range(0, 2) != 0) ?
            centre[$urandom_range(0, 3)] + $urandom_range(0, 8) - 4 : $urandom_range(0, 511);
        fresh = 1'b1;
        foreach (used[k]) if (used[k] == bin) fresh = 1'b0;
      end while (!fresh);
      used.push_back(bin);
      result.cands[cand_index].valid    = 1'b1;
      result.cands[cand_index].bin      = BIN_IDX_W'(bin);
      result.cands[cand_index].strength = FILT_W'(1000 - cand_index);
      case ($urandom_range(
          0, 4
      ))
        0:       result.cands[cand_index].prob = PROB_W'(PROB_MAX);
        1:       result.cands[cand_index].prob = PROB_W'($urandom_range(60000, PROB_MAX));
        2:       result.cands[cand_index].prob = PROB_W'($urandom_range(0, 3000));
        default: result.cands[cand_index].prob = PROB_W'($urandom);
      endcase
      result.cands[cand_index].cap = ($urandom_range(0, 7) == 0);
    end
    return result;
  endfunction

  function automatic row_cfg_t random_cfg();
    row_cfg_t cfg;
    cfg              = '0;
    cfg.ghost_en     = ($urandom_range(0, 3) != 0);
    cfg.ghost_thresh = PHOTON_W'($urandom_range(100, 2900));
    cfg.ghost_ratio  = GHOST_RATIO_W'($urandom);
    cfg.ghost_span   = GHOST_SPAN_W'($urandom_range(1, GHOST_SPAN_MAX));
    cfg.ghost_tol    = GHOST_TOL_W'($urandom);
    return cfg;
  endfunction

  // Lanes raise the valids of group k together and hold each until it is
  // taken. Group k+1 is raised GROUP_GAP + slack cycles after group k is
  // complete, and a lane may be late by some cycles.
  task automatic run_row(int parity);
    int centre[4];
    foreach (centre[i]) centre[i] = $urandom_range(8, 500);
    for (int lpix = 0; lpix < PIX_PER_BANK; lpix++) begin
      logic [NUM_BANKS-1:0] raised;
      int                   late   [NUM_BANKS];
      int                   gap;
      raised = '0;
      foreach (late[bank]) late[bank] = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 12) : 0;
      gap = GROUP_GAP + (($urandom_range(0, 2) == 0) ? $urandom_range(0, 60) : 0);
      while (!(&raised)) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (!raised[bank] && (late[bank] == 0)) begin
            cand[bank]       <= random_result(lpix, parity, centre);
            cand_valid[bank] <= 1'b1;
            raised[bank] = 1'b1;
          end else if (late[bank] > 0) begin
            late[bank]--;
          end
        end
        @(posedge clk);
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (cand_valid[bank] && cand_ready[bank]) cand_valid[bank] <= 1'b0;
        end
      end
      while ((cand_valid & ~cand_ready) != '0) begin
        @(posedge clk);
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (cand_valid[bank] && cand_ready[bank]) cand_valid[bank] <= 1'b0;
        end
      end
      if (lpix < PIX_PER_BANK - 1) repeat (gap) @(posedge clk);
    end
  endtask

  // A row of a parity starts once the last row of that parity has left, with
  // new settings for it.
  task automatic start_row(int parity);
    int waited;
    waited = 0;
    while (u_check.busy_r[parity] && (waited < 10 * LEAVE_MAX)) begin
      @(posedge clk);
      waited++;
    end
    row_cfg[parity] = random_cfg();
    repeat (GROUP_GAP) @(posedge clk);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  int resets = 0;

  // The lanes are reset with the stage, so their valids fall with the reset.
  task automatic reset_pulse();
    cand_valid <= '0;
    rst_n      <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    resets++;
  endtask

  initial begin
    rst_n       = 1'b0;
    cand_valid  = '0;
    cand        = '0;
    stats_clear = 1'b0;
    row_cfg     = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int row = 0; row < ROWS; row++) begin
      bit do_reset;
      bit reset_done;
      int reset_at;
      start_row(row % 2);

      // a reset now and then, in the middle of a row or of its decision
      do_reset   = ($urandom_range(0, 19) == 0);
      reset_done = 1'b0;
      reset_at   = $urandom_range(1, PIX_PER_BANK * (GROUP_GAP + 16));
      fork
        run_row(row % 2);
        if (do_reset) begin
          repeat (reset_at) @(posedge clk);
          reset_done = 1'b1;
        end else begin
          forever @(posedge clk);
        end
      join_any
      disable fork;
      if (reset_done) begin
        reset_pulse();
      end else if (do_reset) begin
        repeat ($urandom_range(0, LEAVE_MAX)) @(posedge clk);
        reset_pulse();
      end

      if ($urandom_range(0, 9) == 0) begin
        stats_clear <= 1'b1;
        @(posedge clk);
        stats_clear <= 1'b0;
      end
      if ($urandom_range(0, 1) == 0) repeat ($urandom_range(0, 3 * LEAVE_MAX)) @(posedge clk);
    end
    repeat (4 * LEAVE_MAX) @(posedge clk);
    if ((decided > 0) && (bypassed > 0) && (taken == decided + bypassed + lost)) begin
      $display("TEST PASSED, %0d results: %0d passed by, %0d decided, %0d lost in %0d resets",
               taken, bypassed, decided, lost, resets);
    end else begin
      $error("TEST FAILED, %0d taken, %0d passed by, %0d decided, %0d lost", taken, bypassed,
             decided, lost);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: no finish in %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
