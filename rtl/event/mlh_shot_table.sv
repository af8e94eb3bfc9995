// =============================================================================
// mlh_shot_table.sv : shot tags, reference matching and retire
// =============================================================================

module mlh_shot_table
  import mlh_pkg::*;
  import mlh_event_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int STRAY_W   = 4   // strays waiting per parity, 2^STRAY_W - 1 at most
) (
    input logic i_clk,
    input logic i_rst_n,

    // fire
    input  logic                     i_fire,
    input  pass_ctx_t                i_fire_ctx,
    input  logic      [DITHER_W-1:0] i_fire_dither,
    output logic                     o_next_free,

    // settings of the pass on each half, and the parity of a stray strobe
    input logic [1:0][CYCLES_W-1:0] i_retire_time,
    input logic [1:0][CYCLES_W-1:0] i_ref_timeout,
    input logic [1:0][ STAMP_W-1:0] i_ref_limit,
    input logic                     i_stray_parity,

    // reference strobe and early events
    input logic                            i_ref_valid,
    input logic [  STAMP_W-1:0]            i_ref_time,
    input logic [NUM_PORTS-1:0]            i_early,
    input logic [NUM_PORTS-1:0][TAG_W-1:0] i_early_tag,

    // table and retire
    output shot_entry_t [NUM_TAGS-1:0] o_shot_table,
    output logic        [         1:0] o_live_halves,
    output logic        [         1:0] o_live_parities,
    output logic                       o_retire,
    output logic        [   TAG_W-1:0] o_retire_tag,
    output logic                       o_retire_valid_shot,
    output pass_ctx_t                  o_retire_ctx,

    // statistics and error events
    output logic       [TAG_W:0]                 o_invalid_inc,
    output logic                                 o_stray,
    output logic                                 o_err_valid,
    output err_event_t                           o_err,
    output logic       [    1:0][ERR_LOST_W-1:0] o_err_lost
);


  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic      [NUM_TAGS-1:0]               live_r;
  logic      [NUM_TAGS-1:0]               ref_seen_r;
  logic      [NUM_TAGS-1:0]               invalid_r;
  pass_ctx_t [NUM_TAGS-1:0]               ctx_r;
  logic      [NUM_TAGS-1:0][DITHER_W-1:0] dither_r;
  logic      [NUM_TAGS-1:0][ STAMP_W-1:0] ref_time_r;
  logic      [NUM_TAGS-1:0]               waiting_r;
  logic      [NUM_TAGS-1:0][CYCLES_W-1:0] age_r;
  logic      [   TAG_W-1:0]               fire_ptr_r;
  logic      [   TAG_W-1:0]               retire_ptr_r;

  logic      [         1:0][CYCLES_W-1:0] retire_last;
  logic      [         1:0][CYCLES_W-1:0] timeout_last;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      retire_last[h]  = (i_retire_time[h] == '0) ? '0 : i_retire_time[h] - 1'b1;
      timeout_last[h] = (i_ref_timeout[h] == '0) ? '0 : i_ref_timeout[h] - 1'b1;
    end
  end

  assign o_next_free = !live_r[fire_ptr_r];

  // halves and parities of the live tags
  always_comb begin
    o_live_halves   = '0;
    o_live_parities = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (live_r[t]) begin
        o_live_halves[ctx_r[t].half]     = 1'b1;
        o_live_parities[ctx_r[t].parity] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      o_shot_table[t].live     = live_r[t];
      o_shot_table[t].ref_seen = ref_seen_r[t];
      o_shot_table[t].invalid  = invalid_r[t];
      o_shot_table[t].ctx      = ctx_r[t];
      o_shot_table[t].dither   = dither_r[t];
      o_shot_table[t].ref_time = ref_time_r[t];
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest waiting shot
  // ---------------------------------------------------------------------------
  // Live tags run in fire order from the retire pointer, so the first waiting
  // tag found from there is the oldest. The search takes the lowest waiting
  // tag at or above the pointer, or else the lowest waiting tag, which avoids
  // a rotate.
  logic [NUM_TAGS-1:0] take;
  logic                any_waiting;
  logic [NUM_TAGS-1:0] from_retire;
  logic [NUM_TAGS-1:0] waiting_after;
  logic [NUM_TAGS-1:0] search;
  logic [NUM_TAGS-1:0] oldest;

  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      from_retire[t] = (TAG_W'(t) >= retire_ptr_r);
    end
  end

  assign waiting_after = waiting_r & from_retire;
  assign search        = (waiting_after != '0) ? waiting_after : waiting_r;
  assign oldest        = search & (~search + 1'b1);
  assign take          = i_ref_valid ? oldest : '0;
  assign any_waiting   = (waiting_r != '0);

  assign o_stray       = i_ref_valid && !any_waiting;

  // ---------------------------------------------------------------------------
  // Per-tag events this cycle
  // ---------------------------------------------------------------------------
  logic [NUM_TAGS-1:0] last_live;
  logic [NUM_TAGS-1:0] timeout;
  logic [NUM_TAGS-1:0] early;
  logic [NUM_TAGS-1:0] over_limit;
  logic [NUM_TAGS-1:0] turn_invalid;
  logic [NUM_TAGS-1:0] fire_here;
  logic [NUM_TAGS-1:0] retire_due;
  logic [         1:0] ref_over;

  assign ref_over[0] = i_ref_time > i_ref_limit[0];
  assign ref_over[1] = i_ref_time > i_ref_limit[1];

  always_comb begin
    early = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_early[p]) early[i_early_tag[p]] = 1'b1;
    end
  end

  // Each tag keeps the retire time of its own pass, so a tag of a later pass
  // with a shorter retire time can come due first. It then waits for the tags
  // before it, which keeps the retires in fire order and one a cycle.
  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      fire_here[t]    = i_fire && (fire_ptr_r == TAG_W'(t));
      retire_due[t]   = age_r[t] >= retire_last[ctx_r[t].half];
      last_live[t]    = live_r[t] && (retire_ptr_r == TAG_W'(t)) && retire_due[t];
      timeout[t]      = waiting_r[t] && !take[t]
                     && ((age_r[t] == timeout_last[ctx_r[t].half]) || last_live[t]);
      over_limit[t]   = take[t] && ref_over[ctx_r[t].half];
      turn_invalid[t] = live_r[t] && !invalid_r[t] && (timeout[t] || early[t] || over_limit[t]);
    end
  end

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= '0;
      waiting_r    <= '0;
      fire_ptr_r   <= '0;
      retire_ptr_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (fire_here[t]) begin
          live_r[t]    <= 1'b1;
          waiting_r[t] <= 1'b1;
        end else begin
          if (last_live[t]) live_r[t] <= 1'b0;
          if (take[t] || timeout[t]) waiting_r[t] <= 1'b0;
        end
      end
      if (i_fire) fire_ptr_r <= fire_ptr_r + 1'b1;
      if (|last_live) retire_ptr_r <= retire_ptr_r + 1'b1;
    end
  end

  // Flags are control state and are reset. Dither, reference time and age
  // are only read while the tag is live.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_seen_r <= '0;
      invalid_r  <= '0;
      ctx_r      <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (fire_here[t]) begin
          ref_seen_r[t] <= 1'b0;
          invalid_r[t]  <= 1'b0;
          ctx_r[t]      <= i_fire_ctx;
        end else begin
          if (take[t]) ref_seen_r[t] <= 1'b1;
          if (turn_invalid[t]) invalid_r[t] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (fire_here[t]) begin
        dither_r[t] <= i_fire_dither;
        age_r[t]    <= '0;
      end else if (age_r[t] != '1) begin
        age_r[t] <= age_r[t] + 1'b1;
      end
      if (take[t]) ref_time_r[t] <= i_ref_time;
    end
  end

  // ---------------------------------------------------------------------------
  // Retire
  // ---------------------------------------------------------------------------
  logic                  retire_r;
  logic      [TAG_W-1:0] retire_tag_r;
  logic                  retire_valid_r;
  pass_ctx_t             retire_ctx_r;
  logic      [TAG_W-1:0] retire_tag;

  always_comb begin
    retire_tag = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (last_live[t]) retire_tag = TAG_W'(t);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) retire_r <= 1'b0;
    else retire_r <= |last_live;
  end

  always_ff @(posedge i_clk) begin
    if (|last_live) begin
      retire_tag_r <= retire_tag;
      retire_ctx_r <= ctx_r[retire_tag];
      retire_valid_r <= (ref_seen_r[retire_tag] || take[retire_tag])
                     && !invalid_r[retire_tag] && !turn_invalid[retire_tag];
    end
  end

  assign o_retire            = retire_r;
  assign o_retire_tag        = retire_tag_r;
  assign o_retire_valid_shot = retire_valid_r;
  assign o_retire_ctx        = retire_ctx_r;

  // ---------------------------------------------------------------------------
  // Statistics pulses
  // ---------------------------------------------------------------------------
  logic [TAG_W:0] invalid_inc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) invalid_inc_r <= '0;
    else invalid_inc_r <= (TAG_W + 1)'($countones(turn_invalid));
  end

  assign o_invalid_inc = invalid_inc_r;

  // ---------------------------------------------------------------------------
  // Error events, one a cycle
  // ---------------------------------------------------------------------------
  // Invalid shots wait one per tag and stray strobes as a count per parity.
  // The two kinds take turns, so neither waits behind a stream of the other,
  // and an event that finds its place taken is reported as lost.
  logic       [NUM_TAGS-1:0]                 pend_r;
  logic       [NUM_TAGS-1:0][           1:0] pend_reason_r;
  logic       [NUM_TAGS-1:0]                 pend_parity_r;
  logic       [         1:0][   STRAY_W-1:0] stray_pend_r;
  logic                                      stray_first_r;
  logic                                      stray_turn_r;
  logic       [NUM_TAGS-1:0]                 pick;
  logic       [   TAG_W-1:0]                 pick_tag;
  logic                                      any_invalid;
  logic                                      any_stray;
  logic                                      send_stray;
  logic                                      send_invalid;
  logic                                      stray_parity;
  logic       [NUM_TAGS-1:0]                 pick_sent;
  logic       [NUM_TAGS-1:0]                 merge;
  logic       [         1:0]                 stray_arrive;
  logic       [         1:0]                 stray_leave;
  logic       [         1:0]                 stray_lost;
  logic       [         1:0][ERR_LOST_W-1:0] lost;
  logic                                      err_valid_r;
  err_event_t                                err_r;
  logic       [         1:0][ERR_LOST_W-1:0] lost_r;

  always_comb begin
    pick     = '0;
    pick_tag = '0;
    for (int t = NUM_TAGS - 1; t >= 0; t--) begin
      if (pend_r[t]) begin
        pick     = '0;
        pick[t]  = 1'b1;
        pick_tag = TAG_W'(t);
      end
    end
  end

  // turns between the two kinds and between the stray parities
  assign any_invalid  = |pend_r;
  assign any_stray    = (stray_pend_r[0] != '0) || (stray_pend_r[1] != '0);
  assign send_stray   = any_stray && (!any_invalid || stray_first_r);
  assign send_invalid = any_invalid && !send_stray;
  assign stray_parity = (stray_pend_r[1] != '0) && ((stray_pend_r[0] == '0) || stray_turn_r);
  assign pick_sent    = send_invalid ? pick : '0;

  // an invalid shot whose tag still waits to be reported merges and is lost
  assign merge = turn_invalid & pend_r & ~pick_sent;

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      stray_arrive[parity] = o_stray && (i_stray_parity == 1'(parity));
      stray_leave[parity] = send_stray && (stray_parity == 1'(parity));
      stray_lost[parity]   = stray_arrive[parity] && !stray_leave[parity]
                           && (stray_pend_r[parity] == '1);
      lost[parity] = ERR_LOST_W'(stray_lost[parity]);
      for (int t = 0; t < NUM_TAGS; t++) begin
        lost[parity] = lost[parity] + ERR_LOST_W'(merge[t] && (ctx_r[t].parity == 1'(parity)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r        <= '0;
      stray_pend_r  <= '0;
      stray_first_r <= 1'b0;
      stray_turn_r  <= 1'b0;
    end else begin
      pend_r <= (pend_r & ~pick_sent) | turn_invalid;
      for (int parity = 0; parity < 2; parity++) begin
        if (stray_arrive[parity] && !stray_leave[parity] && !stray_lost[parity]) begin
          stray_pend_r[parity] <= stray_pend_r[parity] + 1'b1;
        end else if (!stray_arrive[parity] && stray_leave[parity]) begin
          stray_pend_r[parity] <= stray_pend_r[parity] - 1'b1;
        end
      end
      if (send_stray || send_invalid) begin
        stray_first_r <= send_invalid;
      end
      if (send_stray) begin
        stray_turn_r <= !stray_parity;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (turn_invalid[t] && !merge[t]) begin
        pend_parity_r[t] <= ctx_r[t].parity;
        if (timeout[t]) pend_reason_r[t] <= INVALID_TIMEOUT;
        else if (early[t]) pend_reason_r[t] <= INVALID_EARLY;
        else pend_reason_r[t] <= INVALID_REF_LIMIT;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      lost_r      <= '0;
    end else begin
      err_valid_r <= send_invalid || send_stray;
      lost_r      <= lost;
    end
  end

  always_ff @(posedge i_clk) begin
    err_r        <= '0;
    err_r.source <= ERR_SRC_SEQ;
    if (send_invalid) begin
      err_r.code      <= SEQ_ERR_INVALID;
      err_r.parity    <= pend_parity_r[pick_tag];
      err_r.info[2:0] <= pick_tag;
      err_r.info[5:4] <= pend_reason_r[pick_tag];
    end else begin
      err_r.code   <= SEQ_ERR_STRAY;
      err_r.parity <= stray_parity;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;
  assign o_err_lost  = lost_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(last_live));

  a_retire_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|last_live) |-> last_live[retire_ptr_r]);

  a_fire_free_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire |-> !live_r[fire_ptr_r]);

  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take));

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(send_stray && send_invalid));

  a_event_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (any_invalid || any_stray) |-> (send_invalid || send_stray));

  a_stray_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send_invalid && any_stray |=> send_stray || !any_stray);
`endif

endmodule
