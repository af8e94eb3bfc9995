// =============================================================================
// mlh_coinc.sv : per-port neighbor coincidence marker
// =============================================================================

module mlh_coinc
  import mlh_pkg::*;
  import mlh_coinc_pkg::*;
#(
    parameter  int PORT         = 0,
    parameter  int NUM_PORTS    = 8,
    parameter  int PIX_PER_PORT = 16,
    parameter  int DEPTH        = COINC_DEPTH,
    localparam int LOCAL_W      = $clog2(PIX_PER_PORT),
    localparam int INDEX_W      = $clog2(DEPTH),
    localparam int COUNT_W      = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // row settings by parity, hold of the run
    input logic [             1:0]                                i_coinc_en,
    input logic [             1:0][               1:0]            i_coinc_min,
    input logic [             1:0][COINC_WINDOW_W-1:0]            i_coinc_window,
    input logic [             1:0][ COARSE_BINS_W-1:0]            i_coarse_bins,
    input logic [             1:0][               1:0]            i_coarse_width,
    input logic [             1:0][  PIX_PER_PORT-1:0][CAL_W-1:0] i_cal,
    input logic [COINC_HOLD_W-1:0]                                i_hold,

    // admission outcome
    input logic    i_valid,
    input cevent_t i_event,
    input logic    i_usable,
    input logic    i_deliver,

    // shot retire and pass start
    input logic             i_retire,
    input logic [TAG_W-1:0] i_retire_tag,
    input logic             i_retire_half,
    input logic             i_pass_start,
    input logic             i_pass_half,

    // port FIFO
    output logic    o_push,
    output bevent_t o_push_event,
    input  logic    i_fifo_full,

    // adjacent markers
    output coinc_probe_t o_probe_lower,
    output coinc_probe_t o_probe_upper,
    input  coinc_probe_t i_probe_lower,
    input  coinc_probe_t i_probe_upper,
    output logic         o_hit_lower,
    output logic         o_hit_upper,
    input  logic         i_hit_lower,
    input  logic         i_hit_upper,

    // reject totals and lost events
    output logic    [1:0][PIX_PER_PORT-1:0][PIX_TOTAL_W-1:0] o_reject,
    output logic    [1:0][REJECT_DEC_W-1:0]                  o_reject_dec,
    output logic                                             o_overrun,
    output bevent_t                                          o_overrun_event
);

  localparam int AGE_W = COINC_HOLD_W + 1;
  localparam int LAST_LOCAL = PIX_PER_PORT - 1;

  // ---------------------------------------------------------------------------
  // Unfiltered pass-through and line entry
  // ---------------------------------------------------------------------------
  logic    filtered;
  logic    pass_push;
  logic    enter;

  logic    entry_valid_r;
  logic    entry_owed_r;
  logic    [TAG_W-1:0] entry_tag_r;
  bevent_t entry_event_r;

  assign filtered  = i_coinc_en[i_event.ctx.parity];
  assign pass_push = i_valid && i_deliver && !filtered;
  assign enter     = i_valid && i_usable && filtered;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= 1'b0;
    end else begin
      entry_valid_r <= enter;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enter) begin
      entry_event_r.pixel <= i_event.pixel;
      entry_event_r.ctime <= i_event.ctime;
      entry_event_r.tot   <= i_event.tot;
      entry_event_r.ctx   <= i_event.ctx;
      entry_tag_r         <= i_event.tag;
      entry_owed_r        <= i_deliver;
    end
  end

  // ---------------------------------------------------------------------------
  // Calibrated time and window bounds
  // ---------------------------------------------------------------------------
  logic        [      LOCAL_W-1:0] entry_local;
  logic                            entry_parity;
  logic        [        CAL_W-1:0] entry_cal;
  logic signed [       CCAL_W-1:0] entry_ct;
  logic signed [      BOUND_W-1:0] entry_window;
  logic signed [      BOUND_W-1:0] entry_low;
  logic signed [      BOUND_W-1:0] entry_high;
  logic                            entry_has_lower;
  logic                            entry_has_upper;
  logic        [COARSE_BINS_W-1:0] entry_bins;
  logic        [       CCAL_W-2:0] entry_limit;
  logic                            entry_outside;

  assign entry_local = entry_event_r.pixel[LOCAL_W-1:0];
  assign entry_parity = entry_event_r.ctx.parity;
  assign entry_cal = i_cal[entry_parity][entry_local];
  assign entry_ct = $signed(
      {entry_event_r.ctime[CTIME_W-1], entry_event_r.ctime}
  ) - $signed(
      {{(CCAL_W - CAL_W) {entry_cal[CAL_W-1]}}, entry_cal}
  );
  assign entry_window = $signed(
      {{(BOUND_W - COINC_WINDOW_W) {1'b0}}, i_coinc_window[entry_parity]}
  );
  assign entry_low = $signed({entry_ct[CCAL_W-1], entry_ct}) - entry_window;
  assign entry_high = $signed({entry_ct[CCAL_W-1], entry_ct}) + entry_window;

  // coarse range of the row, as bin mapping takes it
  assign entry_bins = (i_coarse_bins[entry_parity] > COARSE_BINS_W'(COARSE_BINS_MAX)) ?
      COARSE_BINS_W'(COARSE_BINS_MAX) : i_coarse_bins[entry_parity];
  assign entry_limit = (CCAL_W - 1)'(entry_bins) << (4 + i_coarse_width[entry_parity]);
  assign entry_outside = entry_ct[CCAL_W-1] || (entry_ct[CCAL_W-2:0] >= entry_limit);

  // row-end pixels have one neighbor
  assign entry_has_lower = !((PORT == 0) && (entry_local == LOCAL_W'(0)));
  assign entry_has_upper = !((PORT == NUM_PORTS - 1) && (entry_local == LOCAL_W'(LAST_LOCAL)));

  // ---------------------------------------------------------------------------
  // Probe stage, written into the line at the end of the cycle
  // ---------------------------------------------------------------------------
  logic                      probe_valid_r;
  logic                      probe_owed_r;
  logic        [  TAG_W-1:0] probe_tag_r;
  logic        [LOCAL_W-1:0] probe_local_r;
  logic        [LOCAL_W-1:0] probe_below_r;
  logic        [LOCAL_W-1:0] probe_above_r;
  logic                      probe_below_ok_r;
  logic                      probe_above_ok_r;
  logic signed [ CCAL_W-1:0] probe_ct_r;
  logic signed [BOUND_W-1:0] probe_low_r;
  logic signed [BOUND_W-1:0] probe_high_r;
  logic                      probe_has_lower_r;
  logic                      probe_has_upper_r;
  logic                      probe_both_r;
  logic                      probe_outside_r;
  bevent_t                   probe_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_valid_r <= 1'b0;
    end else begin
      probe_valid_r <= entry_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (entry_valid_r) begin
      probe_owed_r      <= entry_owed_r;
      probe_tag_r       <= entry_tag_r;
      probe_local_r     <= entry_local;
      probe_below_r     <= entry_local - 1'b1;
      probe_above_r     <= entry_local + 1'b1;
      probe_below_ok_r  <= entry_local != LOCAL_W'(0);
      probe_above_ok_r  <= entry_local != LOCAL_W'(LAST_LOCAL);
      probe_ct_r        <= entry_ct;
      probe_low_r       <= entry_low;
      probe_high_r      <= entry_high;
      probe_has_lower_r <= entry_has_lower;
      probe_has_upper_r <= entry_has_upper;
      probe_both_r      <= i_coinc_min[entry_parity][1];
      probe_outside_r   <= entry_outside;
      probe_event_r     <= entry_event_r;
    end
  end

  assign o_probe_lower.valid = probe_valid_r && (probe_local_r == LOCAL_W'(0));
  assign o_probe_lower.tag   = probe_tag_r;
  assign o_probe_lower.low   = probe_low_r;
  assign o_probe_lower.high  = probe_high_r;
  assign o_probe_upper.valid = probe_valid_r && (probe_local_r == LOCAL_W'(LAST_LOCAL));
  assign o_probe_upper.tag   = probe_tag_r;
  assign o_probe_upper.low   = probe_low_r;
  assign o_probe_upper.high  = probe_high_r;

  // ---------------------------------------------------------------------------
  // Line of copies, oldest at the head
  // ---------------------------------------------------------------------------
  logic      [  DEPTH-1:0] valid_r;
  logic      [  DEPTH-1:0] open_r;
  logic      [  DEPTH-1:0] owed_r;
  logic      [  DEPTH-1:0] fresh_r;
  logic      [  DEPTH-1:0] mark_lower_r;
  logic      [  DEPTH-1:0] mark_upper_r;
  logic      [  DEPTH-1:0] has_lower_r;
  logic      [  DEPTH-1:0] has_upper_r;
  logic      [  DEPTH-1:0] both_r;
  logic      [  DEPTH-1:0] outside_r;
  // fields of each copy, unpacked so that a simulator indexes them directly
  logic      [  TAG_W-1:0] tag_r        [DEPTH];
  logic      [ CCAL_W-1:0] ct_r         [DEPTH];
  logic      [  AGE_W-1:0] stamp_r      [DEPTH];
  logic      [PIXEL_W-1:0] pixel_r      [DEPTH];
  logic      [CTIME_W-1:0] ctime_r      [DEPTH];
  logic      [  TOT_W-1:0] tot_r        [DEPTH];
  pass_ctx_t               ctx_r        [DEPTH];

  logic      [INDEX_W-1:0] head_r;
  logic      [INDEX_W-1:0] head_nxt;
  logic      [INDEX_W-1:0] tail_r;
  logic      [COUNT_W-1:0] count_r;
  logic      [  AGE_W-1:0] now_r;

  logic      [  DEPTH-1:0] head_sel;
  logic      [  DEPTH-1:0] tail_sel;
  logic      [  AGE_W-1:0] head_age;
  logic                    line_full;
  logic                    head_aged;
  logic                    expire;

  assign head_sel = DEPTH'(1) << head_r;
  assign tail_sel = DEPTH'(1) << tail_r;

  // local pixel of every copy, packed for the reject count
  logic    [  DEPTH-1:0][LOCAL_W-1:0] local_r;

  // head copy, selected by the decoded head pointer
  logic                               head_valid;
  logic                               head_owed;
  logic    [  AGE_W-1:0]              head_stamp;
  logic    [LOCAL_W-1:0]              head_local;
  bevent_t                            head_event;

  always_comb begin
    head_valid = 1'b0;
    head_owed  = 1'b0;
    head_stamp = '0;
    head_local = '0;
    head_event = '0;
    for (int index = 0; index < DEPTH; index++) begin
      if (head_sel[index]) begin
        head_valid       = head_valid | valid_r[index];
        head_owed        = head_owed | owed_r[index];
        head_stamp       = head_stamp | stamp_r[index];
        head_local       = head_local | local_r[index];
        head_event.pixel = head_event.pixel | pixel_r[index];
        head_event.ctime = head_event.ctime | ctime_r[index];
        head_event.tot   = head_event.tot | tot_r[index];
        head_event.ctx   = head_event.ctx | ctx_r[index];
      end
    end
  end

  // The hold ends H cycles after the copy entered. A full line gives up its
  // oldest copy early, which happens only outside the sensor contract.
  assign head_age  = now_r - head_stamp;
  assign line_full = count_r == COUNT_W'(DEPTH);
  assign head_aged = head_valid && (head_age >= AGE_W'(i_hold));
  assign expire    = head_aged || (line_full && probe_valid_r);
  assign head_nxt  = !expire ? head_r : (head_r == INDEX_W'(DEPTH - 1)) ? '0 : head_r + 1'b1;

  // ---------------------------------------------------------------------------
  // Compare, one stage for every copy
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0] live;
  logic [DEPTH-1:0] match_below;
  logic [DEPTH-1:0] match_above;
  logic [DEPTH-1:0] match_lower;
  logic [DEPTH-1:0] match_upper;
  logic             pair_lower;
  logic             pair_upper;

  function automatic logic in_bounds(logic [CCAL_W-1:0] ct, logic signed [BOUND_W-1:0] low,
                                     logic signed [BOUND_W-1:0] high);
    logic signed [BOUND_W-1:0] value;
    value = $signed({ct[CCAL_W-1], ct});
    return (value >= low) && (value <= high);
  endfunction

  assign live = valid_r & open_r & ~(head_sel &{DEPTH{head_aged}});

  // The neighbor probe of a copy is chosen by its pixel, so every copy has
  // one compare against its own port's probe and one against a neighbor's.
  // Without a live copy every match is zero, and the gate spares a simulator
  // the loop. A gate on the probes as well would cost synthesis about 7% of
  // the marker's cells.
  always_comb begin
    logic         is_first;
    logic         is_last;
    logic         own_hit;
    logic         side_hit;
    coinc_probe_t side;

    is_first    = 1'b0;
    is_last     = 1'b0;
    own_hit     = 1'b0;
    side_hit    = 1'b0;
    side        = '0;
    match_below = '0;
    match_above = '0;
    match_lower = '0;
    match_upper = '0;
    if (|live) begin
      for (int index = 0; index < DEPTH; index++) begin
        is_first = local_r[index] == LOCAL_W'(0);
        is_last = local_r[index] == LOCAL_W'(LAST_LOCAL);

        own_hit = probe_valid_r && live[index] && (tag_r[index] == probe_tag_r) &&
            in_bounds(ct_r[index], probe_low_r, probe_high_r);
        match_below[index] = own_hit && probe_below_ok_r && (local_r[index] == probe_below_r);
        match_above[index] = own_hit && probe_above_ok_r && (local_r[index] == probe_above_r);

        side = is_first ? i_probe_lower : i_probe_upper;
        side_hit = side.valid && live[index] && (is_first || is_last) && (tag_r[index] == side.tag)
                   && in_bounds(ct_r[index], side.low, side.high);
        match_lower[index] = side_hit && is_first;
        match_upper[index] = side_hit && is_last;
      end
    end
  end

  // same-cycle partners on the adjacent ports, probe against probe
  assign pair_lower = o_probe_lower.valid && i_probe_lower.valid
                      && (probe_tag_r == i_probe_lower.tag)
                      && in_bounds(
      probe_ct_r, i_probe_lower.low, i_probe_lower.high
  );
  assign pair_upper = o_probe_upper.valid && i_probe_upper.valid
                      && (probe_tag_r == i_probe_upper.tag)
                      && in_bounds(
      probe_ct_r, i_probe_upper.low, i_probe_upper.high
  );

  logic [  DEPTH-1:0] match_below_r;
  logic [  DEPTH-1:0] match_above_r;
  logic [  DEPTH-1:0] match_lower_r;
  logic [  DEPTH-1:0] match_upper_r;
  logic               pair_lower_r;
  logic               pair_upper_r;
  logic               marked_valid_r;
  logic [INDEX_W-1:0] marked_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_below_r  <= '0;
      match_above_r  <= '0;
      match_lower_r  <= '0;
      match_upper_r  <= '0;
      pair_lower_r   <= 1'b0;
      pair_upper_r   <= 1'b0;
      marked_valid_r <= 1'b0;
      marked_index_r <= '0;
    end else begin
      match_below_r  <= match_below;
      match_above_r  <= match_above;
      match_lower_r  <= match_lower;
      match_upper_r  <= match_upper;
      pair_lower_r   <= pair_lower;
      pair_upper_r   <= pair_upper;
      marked_valid_r <= probe_valid_r;
      marked_index_r <= tail_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Marks of both partners
  // ---------------------------------------------------------------------------
  logic             probe_mark_lower;
  logic             probe_mark_upper;
  logic [DEPTH-1:0] mark_lower_nxt;
  logic [DEPTH-1:0] mark_upper_nxt;
  logic [DEPTH-1:0] final_now;
  logic [DEPTH-1:0] final_nxt;

  assign probe_mark_lower = (|match_below_r) || pair_lower_r || i_hit_lower;
  assign probe_mark_upper = (|match_above_r) || pair_upper_r || i_hit_upper;
  assign o_hit_lower      = |match_lower_r;
  assign o_hit_upper      = |match_upper_r;

  // Bitwise over the line, the coincidence rule of each copy
  function automatic logic [DEPTH-1:0] coincident_line(
      logic [DEPTH-1:0] lower, logic [DEPTH-1:0] upper, logic [DEPTH-1:0] has_lower,
      logic [DEPTH-1:0] has_upper, logic [DEPTH-1:0] both);
    return (both & (lower | ~has_lower) & (upper | ~has_upper)) | (~both & (lower | upper));
  endfunction

  logic [DEPTH-1:0] marked_sel;
  logic [DEPTH-1:0] seen_lower;
  logic [DEPTH-1:0] seen_upper;

  assign marked_sel = DEPTH'(marked_valid_r) << marked_index_r;
  assign seen_lower = mark_lower_r | match_above_r | match_lower_r;
  assign seen_upper = mark_upper_r | match_below_r | match_upper_r;

  // An empty line has no marks to update, and the gate spares a simulator
  // the line-wide terms.
  always_comb begin
    mark_lower_nxt = '0;
    mark_upper_nxt = '0;
    final_now      = '0;
    final_nxt      = '0;
    if (count_r != '0) begin
      mark_lower_nxt = seen_lower | (marked_sel & {DEPTH{probe_mark_lower}});
      mark_upper_nxt = seen_upper | (marked_sel & {DEPTH{probe_mark_upper}});
      final_now = coincident_line(mark_lower_r, mark_upper_r, has_lower_r, has_upper_r, both_r) |
          outside_r;
      // The marks after the matches of the last compare decide an expiring
      // copy. They leave out the probe's own marks, because a probe was
      // written one cycle ago and is never the head while the hold is 2 or
      // more.
      final_nxt = coincident_line(seen_lower, seen_upper, has_lower_r, has_upper_r, both_r) |
          outside_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Output stage, oldest final copy first
  // ---------------------------------------------------------------------------
  // A final copy is taken into the output stage a cycle before its push, so
  // that the pick over the whole line ends in a register. The expiring head
  // takes the marks of its last compare and may fill the stage, while other
  // copies are taken only into its lower half. The upper half absorbs the
  // expiring copies while the push credit drains the stage at the port rate.
  localparam int STAGE_DEPTH = 4;
  localparam int STAGE_LOW = 2;
  localparam int STAGE_PTR_W = $clog2(STAGE_DEPTH);
  localparam int STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);

  logic    [        DEPTH-1:0] old_mask_r;
  logic    [        DEPTH-1:0] request;
  logic    [        DEPTH-1:0] request_old;
  logic    [        DEPTH-1:0] pick_old;
  logic    [        DEPTH-1:0] pick_all;
  logic    [        DEPTH-1:0] pick;
  logic                        rescue;
  logic                        take;
  logic    [        DEPTH-1:0] take_sel;
  bevent_t                     take_event;

  bevent_t [  STAGE_DEPTH-1:0] stage_r;
  logic    [  STAGE_PTR_W-1:0] stage_rd_r;
  logic    [  STAGE_PTR_W-1:0] stage_wr_r;
  logic    [STAGE_COUNT_W-1:0] stage_count_r;
  logic                        pop;

  function automatic logic [DEPTH-1:0] lowest(logic [DEPTH-1:0] bits);
    logic [DEPTH-1:0] below;
    below = bits;
    for (int shift = 1; shift < DEPTH; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~(below << 1);
  endfunction

  // A copy outside the coarse range is final once written, and is held back
  // in its first cycle so that it leaves no earlier than a coincident one.
  always_comb begin
    request     = valid_r & owed_r & final_now & ~fresh_r;
    request_old = request & old_mask_r;
    pick_old    = '0;
    pick_all    = '0;
    if (|request) begin
      pick_old = lowest(request_old);
      pick_all = lowest(request);
    end
    pick = (|request_old) ? pick_old : pick_all;

    rescue = expire && head_owed && |(final_nxt & head_sel);
    take     = rescue ? (stage_count_r != STAGE_COUNT_W'(STAGE_DEPTH)) :
        ((stage_count_r < STAGE_COUNT_W'(STAGE_LOW)) && (|request));
    take_sel = rescue ? head_sel : pick;
  end

  always_comb begin
    take_event = '0;
    if (take) begin
      for (int index = 0; index < DEPTH; index++) begin
        if (take_sel[index]) begin
          take_event.pixel = take_event.pixel | pixel_r[index];
          take_event.ctime = take_event.ctime | ctime_r[index];
          take_event.tot   = take_event.tot | tot_r[index];
          take_event.ctx   = take_event.ctx | ctx_r[index];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_rd_r    <= '0;
      stage_wr_r    <= '0;
      stage_count_r <= '0;
    end else begin
      if (take) begin
        stage_wr_r <= stage_wr_r + 1'b1;
      end
      if (pop) begin
        stage_rd_r <= stage_rd_r + 1'b1;
      end
      stage_count_r <= stage_count_r + STAGE_COUNT_W'(take) - STAGE_COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      stage_r[stage_wr_r] <= take_event;
    end
  end

  // ---------------------------------------------------------------------------
  // Push credit of the filtered pushes
  // ---------------------------------------------------------------------------
  localparam logic [1:0] CREDIT_MAX = 2'd2;

  logic       pace_r;
  logic [1:0] credit_r;
  logic [1:0] credit_left;

  assign credit_left = credit_r - 2'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pace_r   <= 1'b0;
      credit_r <= CREDIT_MAX;
    end else begin
      pace_r   <= !pace_r;
      credit_r <= (pace_r && (credit_left != CREDIT_MAX)) ? credit_left + 1'b1 : credit_left;
    end
  end

  // ---------------------------------------------------------------------------
  // Push, unfiltered event first
  // ---------------------------------------------------------------------------
  assign pop = (stage_count_r != '0) && (credit_r != '0) && !pass_push && !i_fifo_full;

  assign o_push = (pass_push && !i_fifo_full) || pop;

  always_comb begin
    if (pass_push) begin
      o_push_event.pixel = i_event.pixel;
      o_push_event.ctime = i_event.ctime;
      o_push_event.tot   = i_event.tot;
      o_push_event.ctx   = i_event.ctx;
    end else begin
      o_push_event = stage_r[stage_rd_r];
    end
  end

  // ---------------------------------------------------------------------------
  // Expiry of the head
  // ---------------------------------------------------------------------------
  logic expire_reject;
  logic expire_lost;

  assign expire_reject = expire && head_owed && !(|(final_nxt & head_sel));
  assign expire_lost   = rescue && !take;

  // ---------------------------------------------------------------------------
  // Retire, close the tag and count its unmatched copies
  // ---------------------------------------------------------------------------
  // Copies of the retiring tag are compared until the probe of its last
  // usable event, one cycle after the retire, and their marks settle one
  // cycle later. The count then reads settled marks.
  logic [      2:0]            retire_d_r;
  logic [      2:0][TAG_W-1:0] retire_tag_d_r;
  logic [      2:0]            retire_half_d_r;
  logic [DEPTH-1:0]            retire_reject;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_d_r <= '0;
    end else begin
      retire_d_r <= {retire_d_r[1:0], i_retire};
    end
  end

  always_ff @(posedge i_clk) begin
    retire_tag_d_r  <= {retire_tag_d_r[1:0], i_retire_tag};
    retire_half_d_r <= {retire_half_d_r[1:0], i_retire_half};
  end

  always_comb begin
    retire_reject = '0;
    if (retire_d_r[2]) begin
      for (int index = 0; index < DEPTH; index++) begin
        retire_reject[index] = retire_d_r[2] && valid_r[index] && owed_r[index] && !open_r[index]
                               && (tag_r[index] == retire_tag_d_r[2]) && !final_now[index]
                               && !(head_sel[index] && expire);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line update
  // ---------------------------------------------------------------------------
  logic closing;
  logic probe_closed;

  assign closing      = retire_d_r[0];
  assign probe_closed = closing && (probe_tag_r == retire_tag_d_r[0]);

  // slots written, expired, settled and closed in this cycle
  logic [DEPTH-1:0] write_sel;
  logic [DEPTH-1:0] expire_sel;
  logic [DEPTH-1:0] settle_sel;
  logic [DEPTH-1:0] close_sel;
  logic [DEPTH-1:0] old_mask_nxt;

  assign write_sel    = tail_sel & {DEPTH{probe_valid_r}};
  assign expire_sel   = head_sel & {DEPTH{expire}};
  assign settle_sel   = (take_sel & {DEPTH{take}}) | retire_reject;
  assign old_mask_nxt = ~((DEPTH'(1) << head_nxt) - DEPTH'(1));

  always_comb begin
    close_sel = '0;
    if (closing) begin
      for (int index = 0; index < DEPTH; index++) begin
        close_sel[index] = tag_r[index] == retire_tag_d_r[0];
      end
    end
  end

  // A copy written at the last edge takes only its own probe marks, because
  // the match bits of its slot belong to a copy that a full line gave up. A
  // write takes a slot over from an expiry, a settle and a close.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      open_r       <= '0;
      owed_r       <= '0;
      fresh_r      <= '0;
      mark_lower_r <= '0;
      mark_upper_r <= '0;
      head_r       <= '0;
      old_mask_r   <= '1;
      tail_r       <= '0;
      count_r      <= '0;
      now_r        <= '0;
    end else begin
      now_r <= now_r + 1'b1;
      mark_lower_r <= ~write_sel & ((fresh_r & marked_sel & {DEPTH{probe_mark_lower}})
                                    | (~fresh_r & mark_lower_nxt));
      mark_upper_r <= ~write_sel & ((fresh_r & marked_sel & {DEPTH{probe_mark_upper}})
                                    | (~fresh_r & mark_upper_nxt));
      fresh_r <= write_sel;
      open_r <= (open_r & ~close_sel & ~write_sel) | (write_sel & {DEPTH{!probe_closed}});
      owed_r       <= (owed_r & ~settle_sel & ~expire_sel & ~write_sel)
                      | (write_sel & {DEPTH{probe_owed_r}});
      valid_r <= (valid_r & ~expire_sel) | write_sel;

      head_r <= head_nxt;
      if (expire) begin
        old_mask_r <= old_mask_nxt;
      end
      if (probe_valid_r) begin
        tail_r <= (tail_r == INDEX_W'(DEPTH - 1)) ? '0 : tail_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(probe_valid_r) - COUNT_W'(expire);
    end
  end

  // copy contents, written at entry only
  always_ff @(posedge i_clk) begin
    if (probe_valid_r) begin
      for (int index = 0; index < DEPTH; index++) begin
        if (tail_sel[index]) begin
          tag_r[index]       <= probe_tag_r;
          local_r[index]     <= probe_local_r;
          ct_r[index]        <= probe_ct_r;
          stamp_r[index]     <= now_r;
          has_lower_r[index] <= probe_has_lower_r;
          has_upper_r[index] <= probe_has_upper_r;
          both_r[index]      <= probe_both_r;
          outside_r[index]   <= probe_outside_r;
          pixel_r[index]     <= probe_event_r.pixel;
          ctime_r[index]     <= probe_event_r.ctime;
          tot_r[index]       <= probe_event_r.tot;
          ctx_r[index]       <= probe_event_r.ctx;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reject counts and totals
  // ---------------------------------------------------------------------------
  mlh_coinc_reject #(
      .PIX_PER_PORT(PIX_PER_PORT),
      .DEPTH       (DEPTH)
  ) u_reject (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_coinc_en     (i_coinc_en),
      .i_retire_reject(retire_reject),
      .i_retire_half  (retire_half_d_r[2]),
      .i_local        (local_r),
      .i_expire_reject(expire_reject),
      .i_expire_half  (head_event.ctx.half),
      .i_expire_local (head_local),
      .i_pass_start   (i_pass_start),
      .i_pass_half    (i_pass_half),
      .o_reject       (o_reject),
      .o_reject_dec   (o_reject_dec)
  );

  // ---------------------------------------------------------------------------
  // Final event lost at expiry
  // ---------------------------------------------------------------------------
  logic    overrun_r;
  bevent_t overrun_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_r <= 1'b0;
    end else begin
      overrun_r <= expire_lost;
    end
  end

  always_ff @(posedge i_clk) begin
    if (expire) begin
      overrun_event_r <= head_event;
    end
  end

  assign o_overrun       = overrun_r;
  assign o_overrun_event = overrun_event_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH < (1 << REJECT_DEC_W) && PIX_PER_PORT > 1)
    else $fatal(1, "marker depth or port size out of range");
  end

  // The line-wide terms of the assertions are reduced to one bit or a count
  // outside the properties, where the simulator took about a fifth less time
  // on a large-build row than with the terms inside them.
  int   owed_count;
  int   retire_reject_count;
  logic take_many;
  logic take_owed;
  logic tail_held;
  logic owed_twice;

  assign owed_count          = $countones(valid_r & owed_r);
  assign retire_reject_count = $countones(retire_reject);
  assign take_many           = (take_sel & (take_sel - DEPTH'(1))) != '0;
  assign take_owed           = |(take_sel & owed_r & valid_r);
  assign tail_held           = |(valid_r & tail_sel);
  assign owed_twice          = |(retire_reject & take_sel &{DEPTH{take}});

  a_push_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push |-> !i_fifo_full)
  else $error("push into a full port FIFO");
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pass_push && pop))
  else $error("two pushes in one cycle");
  a_take_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !take_many)
  else $error("output stage took two copies");
  a_take_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> take_owed)
  else $error("output stage took a copy that is not owed");
  a_stage_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_count_r <= STAGE_COUNT_W'(STAGE_DEPTH))
  else $error("output stage over its depth");
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_MAX)
  else $error("push credit above its limit");
  a_pop_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (credit_r != '0))
  else $error("filtered push without credit");
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH))
  else $error("line count above its depth");
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (line_full && probe_valid_r && !head_aged) |-> (32'(i_hold) > 2 * DEPTH))
  else $error("line full within the hold limit");
  a_tail_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (probe_valid_r && !expire) |-> !tail_held)
  else $error("copy written over a held copy");
  a_owed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !owed_twice)
  else $error("copy both taken and rejected");
  // The cycle after a reset edge is excused, because $past still holds the
  // count from before it.
  a_owed_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> owed_count == $past(
      owed_count
  ) + int'($past(
      probe_valid_r && probe_owed_r
  )) - int'($past(
      take
  )) - $past(
      retire_reject_count
  ) - int'($past(
      expire_reject
  )) - int'($past(
      expire_lost
  )))
  else $error("owed copy left the line without a push, reject or loss");
  a_entry_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enter |=> !enter)
  else $error("two line entries in consecutive cycles");

  // Filtered push rate, counted apart from the credit. The level is the
  // largest 2P - n over the windows that end in the cycle, P filtered pushes
  // in n cycles, and 2P - n <= 4 in every window is the same as
  // P <= floor(n / 2) + 2.
  logic [2:0] pace_level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pace_level_r <= '0;
    end else if (pop) begin
      pace_level_r <= (pace_level_r == 3'd7) ? pace_level_r : pace_level_r + 1'b1;
    end else if (pace_level_r != '0) begin
      pace_level_r <= pace_level_r - 1'b1;
    end
  end

  a_pace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pace_level_r <= 3'd4)
  else $error("more than floor(n / 2) + 2 filtered pushes in n cycles");

  // ---------------------------------------------------------------------------
  // Accounting of owed events
  // ---------------------------------------------------------------------------
  // Every owed event gets a serial number at entry that travels with it
  // through the line and the output stage. It leaves the set of open serials
  // exactly once, by a push, a reject or a loss, and the set always holds as
  // many serials as the marker holds owed events.
  int unsigned serial_next;
  int unsigned entry_serial_r;
  int unsigned probe_serial_r;
  int unsigned slot_serial_r  [      DEPTH];
  int unsigned stage_serial_r [STAGE_DEPTH];
  bit          serial_open    [int unsigned];
  int          held_owed;
  logic        account_ok_r;

  assign held_owed = int'(entry_valid_r && entry_owed_r) + int'(probe_valid_r && probe_owed_r)
                     + owed_count + int'(stage_count_r);

  function automatic void serial_enter(int unsigned serial);
    serial_open[serial] = 1'b1;
  endfunction

  function automatic bit serial_leave(int unsigned serial);
    if ((serial == 0) || !serial_open.exists(serial)) begin
      return 1'b0;
    end
    serial_open.delete(serial);
    return 1'b1;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      serial_open.delete();
      serial_next <= 1;
      entry_serial_r <= 0;
      probe_serial_r <= 0;
      account_ok_r <= 1'b1;
    end else begin
      logic ok;
      ok = serial_open.num() == held_owed;

      // leaving events
      if (pop) begin
        ok = serial_leave(stage_serial_r[stage_rd_r]) && ok;
      end
      if (expire_reject || expire_lost) begin
        ok = serial_leave(slot_serial_r[head_r]) && ok;
      end
      if (retire_reject != '0) begin
        for (int index = 0; index < DEPTH; index++) begin
          if (retire_reject[index]) begin
            ok = serial_leave(slot_serial_r[index]) && ok;
          end
        end
      end

      // events moving on
      if (take) begin
        for (int index = 0; index < DEPTH; index++) begin
          if (take_sel[index]) begin
            stage_serial_r[stage_wr_r] <= slot_serial_r[index];
          end
        end
      end
      if (probe_valid_r) begin
        slot_serial_r[tail_r] <= probe_owed_r ? probe_serial_r : 0;
      end
      if (entry_valid_r) begin
        probe_serial_r <= entry_serial_r;
      end
      if (enter) begin
        entry_serial_r <= i_deliver ? serial_next : 0;
        if (i_deliver) begin
          serial_enter(serial_next);
          serial_next <= serial_next + 1;
        end
      end
      account_ok_r <= ok;
    end
  end

  a_account :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) account_ok_r)
  else $error("owed event left twice, left without being owed, or was dropped");
`endif

`ifndef SYNTHESIS
  `define MLH_COINC_INVARIANTS
`endif
`ifdef FORMAL
  `define MLH_COINC_INVARIANTS
`endif

`ifdef MLH_COINC_INVARIANTS
  // ===========================================================================
  // Invariants, also taken as induction hypotheses by the prover
  // ===========================================================================
  logic inv_line;
  logic inv_mask;
  logic inv_stage;
  logic inv_owed;

  // line span and slot flags
  always_comb begin
    int offset;
    int end_index;

    offset    = 0;
    end_index = int'(head_r) + int'(count_r);
    if (end_index >= DEPTH) begin
      end_index = end_index - DEPTH;
    end
    inv_line = (int'(count_r) <= DEPTH) && (int'(head_r) < DEPTH) && (int'(tail_r) < DEPTH)
               && (int'(tail_r) == end_index);
    if (marked_valid_r && (int'(marked_index_r) != ((int'(tail_r) == 0) ? DEPTH - 1 :
                                                     int'(tail_r) - 1))) begin
      inv_line = 1'b0;
    end
    // an empty line is checked without the loop, which spares a simulator
    if (count_r == '0) begin
      if ((valid_r != '0) || (owed_r != '0) || (fresh_r != '0) || marked_valid_r) begin
        inv_line = 1'b0;
      end
    end else begin
      for (int index = 0; index < DEPTH; index++) begin
        offset = index - int'(head_r);
        if (offset < 0) begin
          offset = offset + DEPTH;
        end
        if (valid_r[index] != (offset < int'(count_r))) begin
          inv_line = 1'b0;
        end
        if (owed_r[index] && !valid_r[index]) begin
          inv_line = 1'b0;
        end
        if (fresh_r[index] != (marked_valid_r && (int'(marked_index_r) == index))) begin
          inv_line = 1'b0;
        end
        if (fresh_r[index] && !valid_r[index]) begin
          inv_line = 1'b0;
        end
      end
    end
  end

  // age order mask against the head
  assign inv_mask = old_mask_r == ~((DEPTH'(1) << head_r) - DEPTH'(1));

  // output stage pointers against its count, and the push credit
  assign inv_stage = (stage_count_r <= STAGE_COUNT_W'(STAGE_DEPTH))
                     && (stage_wr_r - stage_rd_r == STAGE_PTR_W'(stage_count_r))
                     && (credit_r <= CREDIT_MAX);

  // An owed event is in flight, and the active set of its parity changes only
  // at the row start that follows the end of every pass of that parity, so
  // its filter enable stays set while the marker owes it anything.
  always_comb begin
    inv_owed = 1'b1;
    if (entry_valid_r && entry_owed_r && !i_coinc_en[entry_event_r.ctx.parity]) begin
      inv_owed = 1'b0;
    end
    if (probe_valid_r && probe_owed_r && !i_coinc_en[probe_event_r.ctx.parity]) begin
      inv_owed = 1'b0;
    end
    if (count_r != '0) begin
      for (int index = 0; index < DEPTH; index++) begin
        if (valid_r[index] && owed_r[index] && !i_coinc_en[ctx_r[index].parity]) begin
          inv_owed = 1'b0;
        end
      end
    end
    for (int entry = 0; entry < STAGE_DEPTH; entry++) begin
      if ((entry < int'(stage_count_r))
          && !i_coinc_en[stage_r[stage_rd_r+STAGE_PTR_W'(entry)].ctx.parity]) begin
        inv_owed = 1'b0;
      end
    end
    if (overrun_r && !i_coinc_en[overrun_event_r.ctx.parity]) begin
      inv_owed = 1'b0;
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_inv_line : assert (inv_line);
      f_inv_mask : assert (inv_mask);
      f_inv_stage : assert (inv_stage);
      f_inv_owed : assert (inv_owed);
    end
  end
`else
  a_inv_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_line)
  else $error("line count, pointers and valid copies disagree");
  a_inv_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_mask)
  else $error("age order mask disagrees with the head");
  a_inv_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_stage)
  else $error("output stage count disagrees with its pointers");
  a_inv_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_owed)
  else $error("owed event of a parity whose filter is off");
`endif
  `undef MLH_COINC_INVARIANTS
`endif

endmodule
