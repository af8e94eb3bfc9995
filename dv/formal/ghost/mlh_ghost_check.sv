// =============================================================================
// mlh_ghost_check.sv : ghost stage transport and order checker
// =============================================================================

module mlh_ghost_check
  import mlh_pkg::*;
#(
    parameter  int NUM_PIXELS   = 16,
    parameter  int PIX_PER_BANK = 2,
    parameter  int GROUP_GAP    = 17,
    parameter  int LEAVE_GROUP  = 18,
    parameter  int LEAVE_LAST   = 26,
    parameter  bit TRACK_ALL    = 1'b1,
    parameter  int REACH        = 0,
    parameter  int CHECKS       = 7,
    localparam int PIX_W        = $clog2(NUM_PIXELS),
    localparam int GROUPS       = PIX_PER_BANK,
    localparam int GAP_W        = $clog2(GROUP_GAP + 1),
    localparam int AGE_W        = $clog2(LEAVE_LAST + 2)
) (
    input logic i_clk,
    input logic i_rst_n,

    // stage ports
    input row_cfg_t       [          1:0] i_row_cfg,
    input logic           [NUM_BANKS-1:0] i_cand_valid,
    input coarse_result_t [NUM_BANKS-1:0] i_cand,
    input logic           [NUM_BANKS-1:0] i_cand_ready,
    input logic                           i_valid,
    input zoom_result_t                   i_result,
    input logic                           i_stats_clear,
    input logic           [  STATS_W-1:0] i_stat_ghosts,

    // tracked result when not every result is tracked
    input logic [LPIX_W-1:0] i_track_lpix,
    input logic [BANK_W-1:0] i_track_bank,
    input logic              i_track_parity,

    // counts for the testbench
    output logic [31:0] o_taken,
    output logic [31:0] o_bypassed,
    output logic [31:0] o_decided,
    output logic [31:0] o_lost
);

  // ===========================================================================
  // Take in the slot
  // ===========================================================================
  logic           [   BANK_W-1:0] slot_r;
  logic           [NUM_BANKS-1:0] take_lanes;
  logic                           take;
  logic           [   BANK_W-1:0] take_bank;
  coarse_result_t                 take_result;
  logic           [    PIX_W-1:0] take_pix;
  logic                           take_parity;
  logic                           take_ghost_en;

  // from the second cycle of a reset on, nothing leaves
  logic                           reset_past_r = 1'b0;

  always_ff @(posedge i_clk) begin
    reset_past_r <= !i_rst_n;
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_r + 1'b1;
    end
  end

  assign take_lanes = i_cand_valid & i_cand_ready;
  assign take       = |take_lanes;

  always_comb begin
    take_bank = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (take_lanes[bank]) take_bank = BANK_W'(bank);
    end
  end

  assign take_result   = i_cand[take_bank];
  assign take_parity   = take_result.parity;
  assign take_pix      = PIX_W'({take_result.lpix, take_bank});
  assign take_ghost_en = i_row_cfg[take_parity].ghost_en;

  // ===========================================================================
  // Result on the output
  // ===========================================================================
  logic             out_in_range;
  logic [PIX_W-1:0] out_pix;
  logic             out_parity;

  assign out_in_range = (int'(i_result.lpix) < PIX_PER_BANK);
  assign out_pix      = PIX_W'({i_result.lpix, i_result.bank});
  assign out_parity   = i_result.parity;

  // ===========================================================================
  // Rows, results taken and results held
  // ===========================================================================
  // Each parity has at most one row in the stage. taken_r is the set of the
  // row's results taken so far and pend_r the set of those taken and not yet
  // out. Pixel index is lpix x 8 + bank, so group k is bits 8k to 8k+7.
  logic [           1:0][NUM_PIXELS-1:0] taken_r;
  logic [           1:0][NUM_PIXELS-1:0] pend_r;
  logic [           1:0][NUM_PIXELS-1:0] taken_nxt;
  logic [           1:0][NUM_PIXELS-1:0] pend_nxt;
  logic                                  row_open_r;
  logic                                  row_parity_r;
  logic [     GAP_W-1:0]                 gap_r;
  logic                                  row_start;
  logic [NUM_PIXELS-1:0]                 take_mask;
  logic [NUM_PIXELS-1:0]                 out_mask;
  logic                                  out_pending;
  logic                                  out_now;

  assign row_start   = take && !row_open_r;
  assign take_mask   = take ? (NUM_PIXELS'(1) << take_pix) : '0;
  assign out_mask    = (i_valid && out_in_range) ? (NUM_PIXELS'(1) << out_pix) : '0;

  // the output is a result held in the stage, or the one taken in this cycle
  assign out_pending = |(pend_r[out_parity] & out_mask);
  assign out_now     = take && (take_parity == out_parity) && (take_pix == out_pix);

  always_comb begin
    taken_nxt = taken_r;
    pend_nxt  = pend_r;
    if (row_start) taken_nxt[take_parity] = '0;
    taken_nxt[take_parity] = taken_nxt[take_parity] | take_mask;
    pend_nxt[take_parity]  = pend_nxt[take_parity] | take_mask;
    pend_nxt[out_parity]   = pend_nxt[out_parity] & ~out_mask;
  end

  function automatic logic group_full(logic [NUM_PIXELS-1:0] set, int group);
    return &set[group*NUM_BANKS+:NUM_BANKS];
  endfunction

  logic row_done;
  logic group_done;

  assign row_done   = &taken_nxt[take_parity];
  assign group_done = take && group_full(taken_nxt[take_parity], int'(take_result.lpix));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r      <= '0;
      pend_r       <= '0;
      row_open_r   <= 1'b0;
      row_parity_r <= 1'b0;
      gap_r        <= GAP_W'(GROUP_GAP);
    end else begin
      taken_r <= taken_nxt;
      pend_r  <= pend_nxt;
      if (take) begin
        row_open_r   <= !row_done;
        row_parity_r <= take_parity;
      end
      if (group_done && take_ghost_en) begin
        gap_r <= '0;
      end else if (gap_r != GAP_W'(GROUP_GAP)) begin
        gap_r <= gap_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Leave bound of each group
  // ===========================================================================
  // Group k of a ghost row is armed by the take that completes group k+1 and
  // must be out LEAVE_GROUP cycles later. The row's last group is armed by
  // its own last take and must be out LEAVE_LAST cycles later. A cycle in
  // which a result of a row without rejection is handed on is not counted.
  logic [1:0][    GROUPS-1:0][AGE_W-1:0] age_r;
  logic [1:0][    GROUPS-1:0]            armed_r;
  logic                                  bound_ok;
  logic                                  out_bypass;

  logic [1:0][NUM_PIXELS-1:0]            out_held_mask;

  assign out_bypass = i_valid && out_now && !take_ghost_en;

  always_comb begin
    out_held_mask             = '0;
    out_held_mask[out_parity] = out_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r   <= '0;
      armed_r <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        for (int group = 0; group < GROUPS; group++) begin
          if (row_start && (take_parity == parity)) begin
            armed_r[parity][group] <= 1'b0;
            age_r[parity][group]   <= '0;
          end else if (armed_r[parity][group] && !out_bypass
                       && (age_r[parity][group] <= AGE_W'(LEAVE_LAST))) begin
            age_r[parity][group] <= age_r[parity][group] + 1'b1;
          end
          if (group_done && (take_parity == parity)
              && ((int'(take_result.lpix) == group + 1)
                  || ((int'(take_result.lpix) == group) && (group == GROUPS - 1)))) begin
            armed_r[parity][group] <= 1'b1;
            age_r[parity][group]   <= AGE_W'(1);
          end
        end
      end
    end
  end

  always_comb begin
    bound_ok = 1'b1;
    for (int parity = 0; parity < 2; parity++) begin
      for (int group = 0; group < GROUPS; group++) begin
        if (armed_r[parity][group]
            && (age_r[parity][group] >= AGE_W'((group == GROUPS - 1) ? LEAVE_LAST : LEAVE_GROUP))
            && !out_bypass && ((pend_r[parity][group*NUM_BANKS+:NUM_BANKS]
                                & ~out_held_mask[parity][group*NUM_BANKS+:NUM_BANKS]) != '0)) begin
          bound_ok = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Copies of the results taken
  // ===========================================================================
  typedef struct packed {
    logic                                ghost_en;
    logic [NUM_CANDS-1:0]                valid;
    logic [NUM_CANDS-1:0][BIN_IDX_W-1:0] bin;
    logic [NUM_CANDS-1:0]                cap;
    logic [CBIN_W-1:0]                   ambient;
    logic [SHOTS_W-1:0]                  denom;
    logic [PIX_TOTAL_W-1:0]              reject;
    logic [PIX_TOTAL_W-1:0]              oow;
    pix_flags_t                          flags;
  } copy_t;

  function automatic copy_t copy_of(coarse_result_t result, logic ghost_en);
    copy_t copy;
    copy.ghost_en = ghost_en;
    for (int cand = 0; cand < NUM_CANDS; cand++) begin
      copy.valid[cand] = result.cands[cand].valid;
      copy.bin[cand]   = result.cands[cand].bin;
      copy.cap[cand]   = result.cands[cand].cap;
    end
    copy.ambient = result.ambient;
    copy.denom   = result.denom;
    copy.reject  = result.reject;
    copy.oow     = result.oow;
    copy.flags   = result.flags;
    return copy;
  endfunction

  copy_t take_copy;
  copy_t out_copy;
  logic  out_tracked;

  assign take_copy = copy_of(take_result, take_ghost_en);

  if (TRACK_ALL) begin : g_all
    copy_t copy_r[2][NUM_PIXELS];

    always_ff @(posedge i_clk) begin
      if (take) copy_r[take_parity][take_pix] <= take_copy;
    end

    assign out_tracked = 1'b1;
    assign out_copy    = out_now ? take_copy : copy_r[out_parity][out_pix];
  end else begin : g_one
    copy_t track_copy_r;
    logic  take_tracked;

    assign take_tracked = take && (take_result.lpix == i_track_lpix)
                          && (take_bank == i_track_bank) && (take_parity == i_track_parity);

    always_ff @(posedge i_clk) begin
      if (take_tracked) track_copy_r <= take_copy;
    end

    assign out_tracked = (i_result.lpix == i_track_lpix) && (i_result.bank == i_track_bank)
                         && (out_parity == i_track_parity);
    assign out_copy = out_now ? take_copy : track_copy_r;
  end

  // ===========================================================================
  // Candidates of a result that left
  // ===========================================================================
  // Bypass: the first MAX_WINDOWS candidates as taken, no retroreflector and
  // no ghost. Ghost row: the candidates out are the input's valid ones in
  // list order with some left out as ghosts, a candidate at the cap is never
  // left out, candidate 0 at the cap is a retroreflector, and the ghost count
  // is the number left out, of all eight.
  // Counts are four bits wide, enough for eight candidates, to keep the
  // unrolled model of the prover small.
  typedef logic [3:0] count_t;

  function automatic logic cands_ok(copy_t copy, zoom_result_t result);
    logic   [NUM_CANDS-1:0] passed;
    count_t                 placed;
    count_t                 skipped;
    count_t                 valid_in;
    logic                   ok;
    logic                   ended;
    ok = 1'b1;
    if (!copy.ghost_en) begin
      for (int window = 0; window < MAX_WINDOWS; window++) begin
        if (result.cands[window].valid != copy.valid[window]) ok = 1'b0;
        if (copy.valid[window] && (result.cands[window].bin != copy.bin[window])) ok = 1'b0;
        if (result.cands[window].retro) ok = 1'b0;
      end
      if (result.ghosts != '0) ok = 1'b0;
      return ok;
    end

    // passed marks the candidates at or before the last one matched
    passed   = '0;
    placed   = '0;
    skipped  = '0;
    valid_in = count_t'($countones(copy.valid));
    ended    = 1'b0;
    for (int window = 0; window < MAX_WINDOWS; window++) begin
      if (!result.cands[window].valid) begin
        ended = 1'b1;
      end else if (ended) begin
        ok = 1'b0;
      end else begin
        logic found;
        found = 1'b0;
        for (int cand = 0; cand < NUM_CANDS; cand++) begin
          if (!found && !passed[cand]) begin
            passed[cand] = 1'b1;
            if (copy.valid[cand]) begin
              if (copy.bin[cand] == result.cands[window].bin) begin
                found = 1'b1;
                if ((cand == 0) && copy.cap[0] && !result.cands[window].retro) ok = 1'b0;
              end else begin
                skipped = skipped + 1'b1;
                if (copy.cap[cand]) ok = 1'b0;
              end
            end
          end
        end
        if (!found) ok = 1'b0;
        placed = placed + 1'b1;
      end
    end

    // with fewer than MAX_WINDOWS out, every valid candidate left is a ghost
    if (placed < count_t'(MAX_WINDOWS)) begin
      if ((copy.valid & copy.cap & ~passed) != '0) ok = 1'b0;
      if (count_t'(result.ghosts) != valid_in - placed) ok = 1'b0;
    end else if ((count_t'(result.ghosts) < skipped)
                 || (count_t'(result.ghosts) > valid_in - placed)) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  // ===========================================================================
  // Ghost statistic
  // ===========================================================================
  logic [STATS_W-1:0] stat_r;
  logic [STATS_W-1:0] stat_sum;

  assign stat_sum = stat_r + STATS_W'(i_result.ghosts);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stats_clear) begin
      stat_r <= '0;
    end else if (i_valid) begin
      stat_r <= (stat_sum < stat_r) ? '1 : stat_sum;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  // slot_ok   : the ready is the slot, one-hot from lane 0, low in reset
  // quiet_ok  : no result leaves after the first cycle of a reset
  // known_ok  : a result that leaves was taken and has not left before
  // bypass_ok : a result of a row with ghost_en clear leaves in its take cycle
  // fields_ok : a result leaves with the fields it was taken with
  // cands_ok  : its candidates are its own, as the row's rule allows
  // order_ok  : a held result leaves after every result of its row with a
  //             lower pixel number
  // bound_ok  : a group leaves within its bound after its last compares
  // stat_ok   : the statistic adds the ghost count of every result out
  logic slot_ok;
  logic quiet_ok;
  logic known_ok;
  logic bypass_ok;
  logic fields_ok;
  logic cands_out_ok;
  logic order_ok;
  logic stat_ok;

  assign slot_ok = i_rst_n ? (i_cand_ready == (NUM_BANKS'(1) << slot_r)) : (i_cand_ready == '0);
  assign quiet_ok = i_rst_n || !reset_past_r || !i_valid;
  assign known_ok = !i_valid || (out_in_range && (out_pending || out_now));
  assign bypass_ok = !(take && !take_ghost_en) || (i_valid && out_now);
  assign fields_ok = !(i_valid && out_tracked && (out_pending || out_now))
                     || ((i_result.ambient == out_copy.ambient)
                         && (i_result.denom == out_copy.denom)
                         && (i_result.reject == out_copy.reject)
                         && (i_result.oow == out_copy.oow)
                         && (i_result.flags == out_copy.flags));
  assign cands_out_ok = !(i_valid && out_tracked && (out_pending || out_now)) || cands_ok(
      out_copy, i_result
  );
  assign stat_ok = !i_rst_n || (i_stat_ghosts == stat_r);

  always_comb begin
    order_ok = 1'b1;
    if (i_valid && out_pending) begin
      for (int pixel = 0; pixel < NUM_PIXELS; pixel++) begin
        if ((pixel < int'(out_pix)) && pend_r[out_parity][pixel]) order_ok = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Counts for the testbench
  // ===========================================================================
  logic [31:0] taken_count_r;
  logic [31:0] bypassed_r;
  logic [31:0] decided_r;
  logic [31:0] lost_r;

  // Counted from the first cycle on, through resets. In a reset cycle the
  // results still held are counted as lost.
  logic counting_r = 1'b0;

  always_ff @(posedge i_clk) begin
    counting_r <= 1'b1;
    if (!counting_r) begin
      taken_count_r <= '0;
      bypassed_r    <= '0;
      decided_r     <= '0;
      lost_r        <= '0;
    end else if (!i_rst_n) begin
      lost_r <= lost_r + 32'($countones(pend_r));
    end else begin
      taken_count_r <= taken_count_r + 32'(take);
      bypassed_r    <= bypassed_r + 32'(i_valid && out_now);
      decided_r     <= decided_r + 32'(i_valid && out_pending);
    end
  end

  assign o_taken    = taken_count_r;
  assign o_bypassed = bypassed_r;
  assign o_decided  = decided_r;
  assign o_lost     = lost_r;

  // ===========================================================================
  // Input rules of the specification
  // ===========================================================================
  // lpix_ok   : a lane delivers its pixels in order, one a row
  // row_ok    : rows are not mixed, and a row of a parity starts only when
  //             the last row of that parity has left
  // group_ok  : a result of group k+2 comes after group k is complete, and
  //             groups of ghost rows are complete GROUP_GAP cycles apart
  // cfg_ok    : the row settings of a parity hold while it has a row in the
  //             stage
  // bins_ok   : the valid candidates of a result come first in its list and
  //             have distinct bins
  logic     [NUM_BANKS-1:0][LPIX_W-1:0] next_lpix;
  logic                                 lpix_ok;
  logic                                 row_ok;
  logic                                 group_ok;
  logic                                 cfg_ok;
  logic                                 bins_ok;
  logic     [          1:0]             busy_r;
  row_cfg_t [          1:0]             cfg_last_r;

  always_comb begin
    next_lpix = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int group = 0; group < GROUPS; group++) begin
        if (taken_r[row_parity_r][group*NUM_BANKS+bank]) next_lpix[bank] = LPIX_W'(group + 1);
      end
    end
  end

  assign lpix_ok = !take || ((int'(take_result.lpix) < PIX_PER_BANK)
                             && (row_start ? (take_result.lpix == '0)
                                           : (take_result.lpix == next_lpix[take_bank])));
  assign row_ok = !take || (row_start ? (pend_r[take_parity] == '0)
                                      : (take_parity == row_parity_r));
  assign group_ok = !take || row_start || (((int'(take_result.lpix) < 2) || group_full(
      taken_r[take_parity], int'(take_result.lpix) - 2
  )) && !(group_done && take_ghost_en && (gap_r != GAP_W'(GROUP_GAP))));

  always_comb begin
    bins_ok = 1'b1;
    for (int cand = 1; cand < NUM_CANDS; cand++) begin
      if (take && take_result.cands[cand].valid && !take_result.cands[cand-1].valid) begin
        bins_ok = 1'b0;
      end
    end
    for (int first = 0; first < NUM_CANDS; first++) begin
      for (int second = first + 1; second < NUM_CANDS; second++) begin
        if (take && take_result.cands[first].valid && take_result.cands[second].valid
            && (take_result.cands[first].bin == take_result.cands[second].bin)) begin
          bins_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cfg_last_r <= i_row_cfg;
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        busy_r[parity] <= (pend_nxt[parity] != '0)
                          || ((take ? !row_done : row_open_r)
                              && ((take ? take_parity : row_parity_r) == parity));
      end
    end
  end

  always_comb begin
    cfg_ok = 1'b1;
    for (int parity = 0; parity < 2; parity++) begin
      if (busy_r[parity] && (i_row_cfg[parity] != cfg_last_r[parity])) cfg_ok = 1'b0;
    end
  end

  // ===========================================================================
  // Environment and properties
  // ===========================================================================
`ifdef FORMAL
  // Reset is held in the first cycle and is free after it. The tracked
  // identity is any one, fixed from the first cycle.
  logic              past_valid_r = 1'b0;
  logic [LPIX_W-1:0] track_lpix_r;
  logic [BANK_W-1:0] track_bank_r;
  logic              track_parity_r;

  always_ff @(posedge i_clk) begin
    past_valid_r   <= 1'b1;
    track_lpix_r   <= i_track_lpix;
    track_bank_r   <= i_track_bank;
    track_parity_r <= i_track_parity;
  end

  always_comb begin
    if (!past_valid_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_track_lpix == track_lpix_r);
      assume (i_track_bank == track_bank_r);
      assume (i_track_parity == track_parity_r);
    end
    assume (int'(i_track_lpix) < PIX_PER_BANK);
    if (i_rst_n) begin
      assume (lpix_ok);
      assume (row_ok);
      assume (group_ok);
      assume (bins_ok);
    end
    if (past_valid_r) assume (cfg_ok);
  end

  // CHECKS bit 0 selects the properties of results taken and left, bit 1
  // the fields they carry and bit 2 their candidates and the statistic, so
  // that the prover can take each group, with its own cone, in a task of its
  // own. Each way out is a cover, and a reach goal: with REACH
  // set, only the negation of that way is asserted, in a task that expects
  // it to fail.
  logic [5:0] way;

  assign way[0] = 1'b0;
  assign way[1] = i_valid && out_now && !take_ghost_en;
  assign way[2] = i_valid && out_pending;
  assign way[3] = i_valid && out_pending && (i_result.ghosts != '0);
  assign way[4] = i_valid && out_pending && (int'(i_result.lpix) == GROUPS - 1);
  assign way[5] = !i_rst_n && (pend_r != '0);

  always_ff @(posedge i_clk) begin
    if (past_valid_r && (REACH == 0) && CHECKS[0]) begin
      p_slot : assert (slot_ok);
      p_quiet : assert (quiet_ok);
      p_known : assert (known_ok);
      p_bypass : assert (bypass_ok);
      p_order : assert (order_ok);
      p_bound : assert (bound_ok);
    end
    if (past_valid_r && (REACH == 0) && CHECKS[1]) begin
      p_fields : assert (fields_ok);
    end
    if (past_valid_r && (REACH == 0) && CHECKS[2]) begin
      p_cands : assert (cands_out_ok);
      p_stat : assert (stat_ok);
    end
    if (past_valid_r && (REACH == 0)) begin
      c_bypass : cover (way[1]);
      c_decided : cover (way[2]);
      c_decided_ghost : cover (way[3]);
      c_row_last : cover (way[4]);
      c_lost : cover (way[5]);
    end
    if (past_valid_r && (REACH != 0)) begin
      r_way : assert (!way[REACH]);
    end
  end
`else
  a_env_lpix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lpix_ok)
  else $error("lane result out of pixel order");
  a_env_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_ok)
  else $error("rows mixed, or a row started before its parity left");
  a_env_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_ok)
  else $error("group started before the last was complete or within the group gap");
  a_env_bins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bins_ok)
  else $error("result with a gap in its candidate list or two candidates on one bin");
  a_env_cfg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_ok)
  else $error("row settings changed with the row in the stage");

  a_slot :
  assert property (@(posedge i_clk) slot_ok)
  else $error("lane ready is not the slot");
  a_quiet :
  assert property (@(posedge i_clk) quiet_ok)
  else $error("result out in reset");
  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) known_ok)
  else $error("result out that was not taken, or out twice");
  a_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass_ok)
  else $error("result of a row without ghost rejection not out in its take cycle");
  a_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fields_ok)
  else $error("result out with fields other than its own");
  a_cands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cands_out_ok)
  else $error("result out with candidates that are not its own");
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_ok)
  else $error("held result out ahead of an earlier group or row");
  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bound_ok)
  else $error("group held past its leave bound");
  a_stat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stat_ok)
  else $error("ghost statistic differs from the ghost counts out");
`endif

endmodule
