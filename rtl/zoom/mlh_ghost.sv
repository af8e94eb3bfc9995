// =============================================================================
// mlh_ghost.sv : retroreflector ghost stage ahead of window placement
// =============================================================================

module mlh_ghost
  import mlh_pkg::*;
  import mlh_ghost_pkg::*;
#(
    parameter int NUM_PIXELS   = 128,
    parameter int PIX_PER_BANK = 16
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input row_cfg_t       [          1:0] i_row_cfg,
    input logic           [NUM_BANKS-1:0] i_cand_valid,
    input coarse_result_t [NUM_BANKS-1:0] i_cand,

    output logic         [NUM_BANKS-1:0] o_cand_ready,
    output logic                         o_valid,
    output zoom_result_t                 o_result,

    input  logic               i_stats_clear,
    output logic [STATS_W-1:0] o_stat_ghosts
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Four group slots hold a row's group in work, its neighbours and the first
  // group of the next row. The output queue takes two groups.
  localparam int NUM_SLOTS = 4;
  localparam int SLOT_W = 2;
  localparam int JOB_DEPTH = 4;
  localparam int OUT_DEPTH = 2 * NUM_BANKS;
  localparam int LAST_LPIX = PIX_PER_BANK - 1;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SLOT_W-1:0] prev;
    logic              has_prev;
    logic              last;
  } job_t;

  // ---------------------------------------------------------------------------
  // Lane slot
  // ---------------------------------------------------------------------------
  // Each lane gets every eighth cycle whatever it presents, so ready never
  // depends on valid.
  logic [BANK_W-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_r + 1'b1;
    end
  end

  // no result is taken while in reset
  assign o_cand_ready = i_rst_n ? (NUM_BANKS'(1) << slot_r) : '0;

  // ---------------------------------------------------------------------------
  // Take and bypass
  // ---------------------------------------------------------------------------
  coarse_result_t taken;
  logic           take;
  logic           take_ghost;
  logic           bypass;
  zoom_result_t   bypass_result;

  assign taken      = i_cand[slot_r];
  assign take       = i_rst_n && i_cand_valid[slot_r];
  assign take_ghost = take && i_row_cfg[taken.parity].ghost_en;
  assign bypass     = take && !i_row_cfg[taken.parity].ghost_en;

  always_comb begin
    bypass_result         = '0;
    bypass_result.lpix    = taken.lpix;
    bypass_result.bank    = slot_r;
    bypass_result.parity  = taken.parity;
    bypass_result.ambient = taken.ambient;
    bypass_result.denom   = taken.denom;
    bypass_result.reject  = taken.reject;
    bypass_result.oow     = taken.oow;
    bypass_result.flags   = taken.flags;
    for (int win = 0; win < MAX_WINDOWS; win++) begin
      bypass_result.cands[win].valid = taken.cands[win].valid;
      bypass_result.cands[win].bin   = taken.cands[win].bin;
    end
  end

  // ---------------------------------------------------------------------------
  // Estimate and sources
  // ---------------------------------------------------------------------------
  logic         entry_valid;
  ghost_pixel_t entry_pixel;

  mlh_ghost_entry u_entry (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (take_ghost),
      .i_result(taken),
      .i_bank  (slot_r),
      .i_thresh(i_row_cfg[taken.parity].ghost_thresh),
      .i_ratio (i_row_cfg[taken.parity].ghost_ratio),
      .o_valid (entry_valid),
      .o_pixel (entry_pixel)
  );

  // ---------------------------------------------------------------------------
  // Group slots
  // ---------------------------------------------------------------------------
  logic         [NUM_SLOTS-1:0]                               busy_r;
  logic         [NUM_SLOTS-1:0]                               complete_r;
  logic         [NUM_SLOTS-1:0]                               parity_r;
  logic         [NUM_SLOTS-1:0][   LPIX_W-1:0]                lpix_r;
  logic         [NUM_SLOTS-1:0][NUM_BANKS-1:0]                arrived_r;
  ghost_pixel_t [NUM_SLOTS-1:0][NUM_BANKS-1:0]                pixels_r;
  logic         [NUM_SLOTS-1:0][NUM_BANKS-1:0][NUM_CANDS-1:0] marks_r;

  // slot of the arriving pixel: its open group, else the lowest free slot
  logic         [   SLOT_W-1:0]                               fill_slot;
  logic                                                       fill_found;
  logic         [   SLOT_W-1:0]                               free_slot;
  logic                                                       free_found;
  logic         [   SLOT_W-1:0]                               prev_slot;
  logic                                                       prev_found;
  logic         [   SLOT_W-1:0]                               write_slot;
  logic                                                       write_ok;
  logic                                                       group_done;

  always_comb begin
    fill_slot  = '0;
    fill_found = 1'b0;
    free_slot  = '0;
    free_found = 1'b0;
    prev_slot  = '0;
    prev_found = 1'b0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (busy_r[slot] && !complete_r[slot] && parity_r[slot] == entry_pixel.info.parity
          && lpix_r[slot] == entry_pixel.info.lpix) begin
        fill_slot  = SLOT_W'(slot);
        fill_found = 1'b1;
      end
      if (!busy_r[slot]) begin
        free_slot  = SLOT_W'(slot);
        free_found = 1'b1;
      end
      if (busy_r[slot] && complete_r[slot] && parity_r[slot] == entry_pixel.info.parity
          && lpix_r[slot] == entry_pixel.info.lpix - 1'b1) begin
        prev_slot  = SLOT_W'(slot);
        prev_found = 1'b1;
      end
    end
  end

  logic [NUM_BANKS-1:0] arrived_now;

  assign write_slot = fill_found ? fill_slot : free_slot;
  assign write_ok = entry_valid && (fill_found || free_found);
  assign arrived_now = (fill_found ? arrived_r[write_slot] : '0)
                     | (NUM_BANKS'(1) << entry_pixel.info.bank);
  assign group_done = write_ok && arrived_now == '1;

  // groups come complete in row order, so the previous group is the one of
  // lpix - 1 that is still held
  job_t new_job;

  assign new_job.slot     = write_slot;
  assign new_job.prev     = prev_slot;
  assign new_job.has_prev = prev_found && entry_pixel.info.lpix != '0;
  assign new_job.last     = (32'(entry_pixel.info.lpix) == LAST_LPIX);

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  logic                           job_full;
  logic                           job_empty;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_level;
  logic                           job_pop;
  job_t                           job_head;

  mlh_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (group_done),
      .i_data (new_job),
      .o_full (job_full),
      .i_pop  (job_pop),
      .o_data (job_head),
      .o_empty(job_empty),
      .o_level(job_level)
  );

  // ---------------------------------------------------------------------------
  // Compare sequence
  // ---------------------------------------------------------------------------
  // A job runs the previous group against this one's sources (its last
  // compares), then this group against the previous one and itself.
  logic              run_r;
  logic              run_next_r;
  logic [BANK_W-1:0] run_bank_r;
  job_t              run_job_r;
  logic              run_end;

  assign job_pop = !run_r && !job_empty;
  assign run_end = run_r && !run_next_r && run_bank_r == BANK_W'(NUM_BANKS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r      <= 1'b0;
      run_next_r <= 1'b0;
      run_bank_r <= '0;
    end else if (job_pop) begin
      run_r      <= 1'b1;
      run_next_r <= job_head.has_prev;
      run_bank_r <= '0;
    end else if (run_r) begin
      run_bank_r <= run_bank_r + 1'b1;
      if (run_bank_r == BANK_W'(NUM_BANKS - 1)) begin
        run_next_r <= 1'b0;
        run_r      <= run_next_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_pop) begin
      run_job_r <= job_head;
    end
  end

  // issue one pixel a cycle
  logic          [     SLOT_W-1:0]                    issue_slot;
  logic                                               issue_final;
  ghost_source_t [2*NUM_BANKS-1:0][GHOST_SOURCES-1:0] issue_sources;

  assign issue_slot  = run_next_r ? run_job_r.prev : run_job_r.slot;
  assign issue_final = run_next_r || run_job_r.last;

  always_comb begin
    issue_sources = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (run_next_r) begin
        issue_sources[bank] = pixels_r[run_job_r.slot][bank].sources;
      end else begin
        if (run_job_r.has_prev) begin
          issue_sources[bank] = pixels_r[run_job_r.prev][bank].sources;
        end
        issue_sources[NUM_BANKS+bank] = pixels_r[run_job_r.slot][bank].sources;
      end
    end
  end

  logic                         mark_valid;
  logic         [   SLOT_W-1:0] mark_slot;
  logic         [   BANK_W-1:0] mark_bank;
  logic         [NUM_CANDS-1:0] mark;
  logic                         decided_valid;
  zoom_result_t                 decided;

  mlh_ghost_decide #(
      .SLOT_W(SLOT_W)
  ) u_decide (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (run_r),
      .i_next      (run_next_r),
      .i_final     (issue_final),
      .i_slot      (issue_slot),
      .i_info      (pixels_r[issue_slot][run_bank_r].info),
      .i_cands     (pixels_r[issue_slot][run_bank_r].cands),
      .i_ghosts    (marks_r[issue_slot][run_bank_r]),
      .i_sources   (issue_sources),
      .i_span      (i_row_cfg[parity_r[run_job_r.slot]].ghost_span),
      .i_tol       (i_row_cfg[parity_r[run_job_r.slot]].ghost_tol),
      .o_mark_valid(mark_valid),
      .o_mark_slot (mark_slot),
      .o_mark_bank (mark_bank),
      .o_mark      (mark),
      .o_valid     (decided_valid),
      .o_result    (decided)
  );

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  // A group is released when the next group's job has used its sources, or
  // at the end of its own job when it is the row's last.
  logic [NUM_SLOTS-1:0] release_slot;

  always_comb begin
    release_slot = '0;
    if (run_end) begin
      if (run_job_r.has_prev) begin
        release_slot[run_job_r.prev] = 1'b1;
      end
      if (run_job_r.last) begin
        release_slot[run_job_r.slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= '0;
      complete_r <= '0;
      arrived_r  <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (release_slot[slot]) begin
          busy_r[slot]     <= 1'b0;
          complete_r[slot] <= 1'b0;
          arrived_r[slot]  <= '0;
        end
      end
      if (write_ok) begin
        busy_r[write_slot]    <= 1'b1;
        arrived_r[write_slot] <= arrived_now;
        if (group_done) begin
          complete_r[write_slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_ok && !fill_found) begin
      parity_r[write_slot] <= entry_pixel.info.parity;
      lpix_r[write_slot]   <= entry_pixel.info.lpix;
    end
    if (write_ok) begin
      pixels_r[write_slot][entry_pixel.info.bank] <= entry_pixel;
    end
    if (mark_valid) begin
      marks_r[mark_slot][mark_bank] <= mark;
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  // Decided results leave only in cycles with no bypass result.
  logic                                   out_full;
  logic                                   out_empty;
  logic         [$clog2(OUT_DEPTH+1)-1:0] out_level;
  logic                                   out_pop;
  zoom_result_t                           out_head;

  assign out_pop = !bypass && !out_empty;

  mlh_fifo #(
      .WIDTH($bits(zoom_result_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (decided_valid),
      .i_data (decided),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_level(out_level)
  );

  assign o_valid  = bypass || out_pop;
  assign o_result = bypass ? bypass_result : out_head;

  // ---------------------------------------------------------------------------
  // Statistic
  // ---------------------------------------------------------------------------
  mlh_sat_counter #(
      .WIDTH(STATS_W),
      .INC_W(GHOST_CNT_W)
  ) u_stat_ghosts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_stats_clear),
      .i_inc  (out_pop ? out_head.ghosts : '0),
      .o_count(o_stat_ghosts)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ready_onehot :
  assert property (@(posedge i_clk) i_rst_n |-> $onehot(o_cand_ready));
  a_no_take_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_cand_ready == '0);
  a_lpix_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> 32'(taken.lpix) < PIX_PER_BANK);

  // a lane holds its result until it is taken
  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane_check
    coarse_result_t last_r;

    always_ff @(posedge i_clk) begin
      last_r <= i_cand[lane];
    end

    // A reset released at a clock edge leaves the attempt of that edge enabled,
    // so the antecedent takes i_rst_n to keep the state from before reset out.
    a_hold_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_cand_valid[lane] && !o_cand_ready[lane] |=> i_cand_valid[lane]);
    a_hold_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_cand_valid[lane] && !o_cand_ready[lane] |=> i_cand[lane] == last_r);
  end

  // no overflow
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_valid |-> write_ok);
  a_no_repeat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_ok && fill_found |-> !arrived_r[write_slot][entry_pixel.info.bank]);
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_done |-> !job_full);
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decided_valid |-> !out_full);
  a_queue_levels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(job_level) <= JOB_DEPTH && 32'(out_level) <= OUT_DEPTH);
  a_prev_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    group_done && entry_pixel.info.lpix != '0 |-> prev_found);
  a_one_source_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_r && run_job_r.has_prev |-> busy_r[run_job_r.prev] && parity_r[run_job_r.prev] == parity_r[run_job_r.slot]);

  // exactly once: a held result leaves once, and only after it was taken
  localparam int LPIX_USE = (PIX_PER_BANK > 1) ? $clog2(PIX_PER_BANK) : 1;

  logic [         1:0][NUM_BANKS-1:0][PIX_PER_BANK-1:0] inside_r;
  logic [LPIX_USE-1:0]                                  taken_lpix;
  logic [LPIX_USE-1:0]                                  out_lpix;

  assign taken_lpix = taken.lpix[LPIX_USE-1:0];
  assign out_lpix   = out_head.lpix[LPIX_USE-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inside_r <= '0;
    end else begin
      if (take_ghost) begin
        inside_r[taken.parity][slot_r][taken_lpix] <= 1'b1;
      end
      if (out_pop) begin
        inside_r[out_head.parity][out_head.bank][out_lpix] <= 1'b0;
      end
    end
  end

  a_taken_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_ghost |-> !inside_r[taken.parity][slot_r][taken_lpix]);
  a_left_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_pop |-> inside_r[out_head.parity][out_head.bank][out_lpix]);

  // order: a row's held results leave in pixel order
  logic [      1:0][PIXEL_W:0] left_pixel_r;
  logic [PIXEL_W:0]            out_pixel;

  assign out_pixel = {1'b0, out_head.lpix[PIXEL_W-BANK_W-1:0], out_head.bank};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_pixel_r <= {2{(PIXEL_W + 1)'(NUM_PIXELS - 1)}};
    end else if (out_pop) begin
      left_pixel_r[out_head.parity] <= out_pixel;
    end
  end

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_pop |-> out_pixel == ((left_pixel_r[out_head.parity] == (PIXEL_W + 1)'(NUM_PIXELS - 1))
                               ? '0 : left_pixel_r[out_head.parity] + 1'b1));

  // decision bound: the row's last group has left 21 cycles after it was
  // complete, not counting cycles given to bypass results
  logic [1:0]      last_open_r;
  logic [1:0][5:0] last_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_open_r <= '0;
      last_age_r  <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        if (last_open_r[parity] && !bypass) begin
          last_age_r[parity] <= last_age_r[parity] + 1'b1;
        end
      end
      if (out_pop && 32'(out_head.lpix) == LAST_LPIX && out_head.bank == BANK_W'(NUM_BANKS - 1)) begin
        last_open_r[out_head.parity] <= 1'b0;
      end
      if (group_done && new_job.last) begin
        last_open_r[entry_pixel.info.parity] <= 1'b1;
        last_age_r[entry_pixel.info.parity]  <= '0;
      end
    end
  end

  a_last_group_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    last_open_r[0] |-> last_age_r[0] <= 6'd20);
  a_last_group_bound_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    last_open_r[1] |-> last_age_r[1] <= 6'd20);

  // a complete group's job starts within 16 cycles
  logic [4:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || job_pop || job_empty) begin
      wait_r <= '0;
    end else begin
      wait_r <= wait_r + 1'b1;
    end
  end

  a_job_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r <= 5'd16);
`endif

endmodule
