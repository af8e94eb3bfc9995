// =============================================================================
// mlh_coinc_fv.sv : marker bookkeeping and tracked event checker
// =============================================================================

module mlh_coinc_fv
  import mlh_pkg::*;
  import mlh_coinc_pkg::*;
#(
    parameter  int NUM_PORTS    = 2,
    parameter  int PORT         = 0,
    parameter  int PIX_PER_PORT = 4,
    parameter  int DEPTH        = 4,
    localparam int LOCAL_W      = $clog2(PIX_PER_PORT),
    localparam int INDEX_W      = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // settings
    input logic [             1:0]                                i_coinc_en,
    input logic [             1:0][               1:0]            i_coinc_min,
    input logic [             1:0][COINC_WINDOW_W-1:0]            i_coinc_window,
    input logic [             1:0][ COARSE_BINS_W-1:0]            i_coarse_bins,
    input logic [             1:0][               1:0]            i_coarse_width,
    input logic [             1:0][  PIX_PER_PORT-1:0][CAL_W-1:0] i_cal,
    input logic [COINC_HOLD_W-1:0]                                i_hold,

    // admission, retire and pass start
    input logic                i_valid,
    input cevent_t             i_event,
    input logic                i_usable,
    input logic                i_deliver,
    input logic                i_retire,
    input logic    [TAG_W-1:0] i_retire_tag,
    input logic                i_retire_half,
    input logic                i_pass_start,
    input logic                i_pass_half,

    // port FIFO and adjacent markers
    input logic         i_fifo_full,
    input coinc_probe_t i_probe_lower,
    input coinc_probe_t i_probe_upper,
    input logic         i_hit_lower,
    input logic         i_hit_upper,

    // tracked event, any entering event chosen here
    input logic i_track,

    output logic                                                  o_push,
    output bevent_t                                               o_push_event,
    output coinc_probe_t                                          o_probe_lower,
    output coinc_probe_t                                          o_probe_upper,
    output logic                                                  o_hit_lower,
    output logic                                                  o_hit_upper,
    output logic         [1:0][PIX_PER_PORT-1:0][PIX_TOTAL_W-1:0] o_reject,
    output logic         [1:0][REJECT_DEC_W-1:0]                  o_reject_dec,
    output logic                                                  o_overrun,
    output bevent_t                                               o_overrun_event,

    // completed checks, for the testbench
    output logic [15:0] o_track_pushed,
    output logic [15:0] o_track_rejected,
    output logic [15:0] o_track_lost,
    output logic [15:0] o_track_partner
);

  localparam int STAGE_DEPTH = 4;
  localparam int AHEAD_W = $clog2(STAGE_DEPTH);
  localparam int STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam logic [1:0] CREDIT_MAX = 2'd2;
  localparam int SUM_W = $clog2(DEPTH + 1);
  localparam int AGE_W = COINC_HOLD_W + 1;
  localparam int SINCE_W = COINC_HOLD_W + 2;

  mlh_coinc #(
      .PORT        (PORT),
      .NUM_PORTS   (NUM_PORTS),
      .PIX_PER_PORT(PIX_PER_PORT),
      .DEPTH       (DEPTH)
  ) u_coinc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_coinc_en     (i_coinc_en),
      .i_coinc_min    (i_coinc_min),
      .i_coinc_window (i_coinc_window),
      .i_coarse_bins  (i_coarse_bins),
      .i_coarse_width (i_coarse_width),
      .i_cal          (i_cal),
      .i_hold         (i_hold),
      .i_valid        (i_valid),
      .i_event        (i_event),
      .i_usable       (i_usable),
      .i_deliver      (i_deliver),
      .i_retire       (i_retire),
      .i_retire_tag   (i_retire_tag),
      .i_retire_half  (i_retire_half),
      .i_pass_start   (i_pass_start),
      .i_pass_half    (i_pass_half),
      .o_push         (o_push),
      .o_push_event   (o_push_event),
      .i_fifo_full    (i_fifo_full),
      .o_probe_lower  (o_probe_lower),
      .o_probe_upper  (o_probe_upper),
      .i_probe_lower  (i_probe_lower),
      .i_probe_upper  (i_probe_upper),
      .o_hit_lower    (o_hit_lower),
      .o_hit_upper    (o_hit_upper),
      .i_hit_lower    (i_hit_lower),
      .i_hit_upper    (i_hit_upper),
      .o_reject       (o_reject),
      .o_reject_dec   (o_reject_dec),
      .o_overrun      (o_overrun),
      .o_overrun_event(o_overrun_event)
  );

  // ===========================================================================
  // Marker state read by the checker
  // ===========================================================================
  logic                       enter;
  logic                       entry_valid;
  logic                       entry_owed;
  logic    [     TAG_W-1:0]   entry_tag;
  bevent_t                    entry_event;
  logic                       probe_valid;
  logic                       probe_owed;
  logic    [     TAG_W-1:0]   probe_tag;
  logic    [   LOCAL_W-1:0]   probe_local;
  bevent_t                    probe_event;
  logic    [     DEPTH-1:0]   line_valid;
  logic    [     DEPTH-1:0]   line_owed;
  logic    [   INDEX_W-1:0]   head;
  logic    [   INDEX_W-1:0]   tail;
  logic                       expire;
  logic                       expire_reject;
  logic                       expire_lost;
  logic    [     DEPTH-1:0]   retire_reject;
  logic                       take;
  logic    [     DEPTH-1:0]   take_sel;
  logic    [STAGE_COUNT_W-1:0] stage_count;
  logic    [   AHEAD_W-1:0]   stage_rd;
  bevent_t [STAGE_DEPTH-1:0]  stage;
  logic                       overrun_held;
  bevent_t                    overrun_event;
  bevent_t                    head_event;
  logic    [   LOCAL_W-1:0]   head_local;

  assign enter         = u_coinc.enter;
  assign entry_valid   = u_coinc.entry_valid_r;
  assign entry_owed    = u_coinc.entry_owed_r;
  assign entry_tag     = u_coinc.entry_tag_r;
  assign entry_event   = u_coinc.entry_event_r;
  assign probe_valid   = u_coinc.probe_valid_r;
  assign probe_owed    = u_coinc.probe_owed_r;
  assign probe_tag     = u_coinc.probe_tag_r;
  assign probe_local   = u_coinc.probe_local_r;
  assign probe_event   = u_coinc.probe_event_r;
  assign line_valid    = u_coinc.valid_r;
  assign line_owed     = u_coinc.owed_r;
  assign head          = u_coinc.head_r;
  assign tail          = u_coinc.tail_r;
  assign expire        = u_coinc.expire;
  assign expire_reject = u_coinc.expire_reject;
  assign expire_lost   = u_coinc.expire_lost;
  assign retire_reject = u_coinc.retire_reject;
  assign take          = u_coinc.take;
  assign take_sel      = u_coinc.take_sel;
  assign stage_count   = u_coinc.stage_count_r;
  assign stage_rd      = AHEAD_W'(u_coinc.stage_rd_r);
  assign stage         = u_coinc.stage_r;
  assign overrun_held  = u_coinc.overrun_r;
  assign overrun_event = u_coinc.overrun_event_r;
  assign head_event    = u_coinc.head_event;
  assign head_local    = u_coinc.head_local;

  // pushes from the output stage, told from the unfiltered pass-through
  logic pass_push;
  logic stage_push;

  assign pass_push  = i_valid && i_deliver && !i_coinc_en[i_event.ctx.parity];
  assign stage_push = o_push && !pass_push;

  // ===========================================================================
  // Tracked event, from entry to its push, reject or loss
  // ===========================================================================
  typedef enum logic [2:0] {
    T_IDLE,
    T_ENTRY,
    T_PROBE,
    T_LINE,
    T_STAGE,
    T_LOST,
    T_DONE
  } track_e;

  track_e                 track_r;
  logic                   track_owed_r;
  logic                   track_closed_r;
  logic   [  TAG_W-1:0]   track_tag_r;
  bevent_t                track_event_r;
  logic   [INDEX_W-1:0]   track_slot_r;
  logic                   track_held_r;
  logic   [AHEAD_W-1:0]   track_ahead_r;
  logic   [        2:0]   track_first_d_r;
  logic   [ SINCE_W-1:0]   track_since_r;
  logic                   track_outside_r;
  logic   [LOCAL_W-1:0]   track_local;
  logic                   track_arm;
  logic                   track_retire;

  assign track_local  = track_event_r.pixel[LOCAL_W-1:0];
  assign track_arm    = i_track && enter && ((track_r == T_IDLE) || ((track_r == T_DONE)
                                                                     && !track_held_r));
  assign track_retire = i_retire && (i_retire_tag == track_tag_r)
                        && ((track_r == T_ENTRY) || (track_r == T_PROBE) || (track_r == T_LINE));

  // Coarse range of the tracked event, from the settings of its parity in
  // its cycle c1, with more than 512 bins taken as 512
  logic        track_outside;
  int          track_time;
  int          track_limit;

  always_comb begin
    logic [COARSE_BINS_W-1:0] range_bins;
    range_bins = i_coarse_bins[track_event_r.ctx.parity];
    if (range_bins > COARSE_BINS_W'(COARSE_BINS_MAX)) range_bins = COARSE_BINS_W'(COARSE_BINS_MAX);
    track_time = int'($signed(track_event_r.ctime))
                 - int'($signed(i_cal[track_event_r.ctx.parity][track_local]));
    track_limit = int'(range_bins) << (4 + int'(i_coarse_width[track_event_r.ctx.parity]));
    track_outside = (track_time < 0) || (track_time >= track_limit);
  end

  // actions of the marker on the tracked copy's slot
  logic [DEPTH-1:0] slot_sel;
  logic             slot_take;
  logic             slot_retire;
  logic             slot_expire;
  logic             slot_reject;
  logic             slot_lost;
  logic             in_line;

  assign slot_sel    = DEPTH'(1) << track_slot_r;
  assign slot_take   = take && ((take_sel & slot_sel) != '0);
  assign slot_retire = (retire_reject & slot_sel) != '0;
  assign slot_expire = expire && (head == track_slot_r);
  assign slot_reject = slot_retire || (slot_expire && expire_reject);
  assign slot_lost   = slot_expire && expire_lost;
  assign in_line     = track_held_r && (track_r == T_LINE);

  // the three ways out
  logic way_push;
  logic way_reject;
  logic way_lost;

  assign way_push   = (track_r == T_STAGE) && (track_ahead_r == '0) && stage_push;
  assign way_reject = in_line && track_owed_r && slot_reject;
  assign way_lost   = in_line && track_owed_r && slot_lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r        <= T_IDLE;
      track_owed_r   <= 1'b0;
      track_closed_r <= 1'b0;
      track_tag_r    <= '0;
      track_event_r  <= '0;
      track_slot_r   <= '0;
      track_held_r   <= 1'b0;
      track_ahead_r  <= '0;
      track_first_d_r <= '0;
      track_since_r  <= '0;
      track_outside_r <= 1'b0;
    end else begin
      if (track_since_r != '1) begin
        track_since_r <= track_since_r + 1'b1;
      end
      if (track_retire) begin
        track_closed_r <= 1'b1;
      end
      track_first_d_r <= {track_first_d_r[1:0], track_retire && !track_closed_r};
      if (track_held_r && slot_expire) begin
        track_held_r <= 1'b0;
      end

      case (track_r)
        T_ENTRY: begin
          track_r         <= T_PROBE;
          track_outside_r <= track_outside;
        end
        T_PROBE: begin
          track_r      <= T_LINE;
          track_slot_r <= tail;
          track_held_r <= 1'b1;
        end
        T_LINE: begin
          if (!track_owed_r) begin
            if (slot_expire) track_r <= T_DONE;
          end else if (slot_take) begin
            track_r       <= T_STAGE;
            track_ahead_r <= AHEAD_W'(stage_count - STAGE_COUNT_W'(stage_push));
          end else if (slot_reject) begin
            track_r <= T_DONE;
          end else if (slot_lost) begin
            track_r <= T_LOST;
          end
        end
        T_STAGE: begin
          if (stage_push) begin
            if (track_ahead_r == '0) track_r <= T_DONE;
            else track_ahead_r <= track_ahead_r - 1'b1;
          end
        end
        T_LOST:  track_r <= T_DONE;
        default: ;
      endcase

      if (track_arm) begin
        track_r             <= T_ENTRY;
        track_owed_r        <= i_deliver;
        track_closed_r      <= 1'b0;
        track_first_d_r     <= '0;
        track_since_r       <= SINCE_W'(1);
        track_tag_r         <= i_event.tag;
        track_event_r       <= '0;
        track_event_r.pixel <= i_event.pixel;
        track_event_r.ctime <= i_event.ctime;
        track_event_r.tot   <= i_event.tot;
        track_event_r.ctx   <= i_event.ctx;
      end
    end
  end

  // ===========================================================================
  // Rejects decided in each cycle, and the totals they reach
  // ===========================================================================
  // A retire's rejects reach the totals and the decrement three cycles after
  // they are decided, an expiry's two cycles after.
  logic [1:0][PIX_PER_PORT-1:0][SUM_W-1:0] retire_sum;
  logic [1:0][PIX_PER_PORT-1:0]            expire_one;
  logic [2:0]                              retire_half_d_r;

  always_comb begin
    retire_sum = '0;
    expire_one = '0;
    for (int pix = 0; pix < PIX_PER_PORT; pix++) begin
      for (int index = 0; index < DEPTH; index++) begin
        if (retire_reject[index] && (u_coinc.local_r[index] == LOCAL_W'(pix))) begin
          retire_sum[retire_half_d_r[2]][pix] = retire_sum[retire_half_d_r[2]][pix] + 1'b1;
        end
      end
    end
    if (expire_reject) begin
      expire_one[head_event.ctx.half][head_local] = 1'b1;
    end
  end

  logic [2:0][1:0][PIX_PER_PORT-1:0][SUM_W-1:0]       retire_sum_d_r;
  logic [1:0][1:0][PIX_PER_PORT-1:0]                  expire_one_d_r;
  logic [1:0]                                         clear_r;
  logic [1:0][PIX_PER_PORT-1:0][PIX_TOTAL_W-1:0]      reject_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_half_d_r <= '0;
      retire_sum_d_r  <= '0;
      expire_one_d_r  <= '0;
      clear_r         <= '0;
      reject_last_r   <= '0;
    end else begin
      retire_half_d_r <= {retire_half_d_r[1:0], i_retire_half};
      retire_sum_d_r  <= {retire_sum_d_r[1:0], retire_sum};
      expire_one_d_r  <= {expire_one_d_r[0], expire_one};
      for (int half = 0; half < 2; half++) begin
        clear_r[half] <= i_pass_start && (i_pass_half == half[0]);
      end
      reject_last_r <= o_reject;
    end
  end

  logic count_ok;

  always_comb begin
    count_ok = 1'b1;
    for (int half = 0; half < 2; half++) begin
      logic [REJECT_DEC_W-1:0] dec;
      dec = '0;
      for (int pix = 0; pix < PIX_PER_PORT; pix++) begin
        logic [PIX_TOTAL_W:0] sum;
        sum = clear_r[half] ? '0 : {1'b0, reject_last_r[half][pix]};
        sum = sum + (PIX_TOTAL_W + 1)'(retire_sum_d_r[2][half][pix])
              + (PIX_TOTAL_W + 1)'(expire_one_d_r[1][half][pix]);
        if (o_reject[half][pix] != (sum[PIX_TOTAL_W] ? '1 : sum[PIX_TOTAL_W-1:0])) begin
          count_ok = 1'b0;
        end
        dec = dec + REJECT_DEC_W'(retire_sum_d_r[2][half][pix])
              + REJECT_DEC_W'(expire_one_d_r[1][half][pix]);
      end
      if (o_reject_dec[half] != dec) begin
        count_ok = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Push credit as specified, 2 after reset, one back every second cycle
  // ===========================================================================
  logic       pace_model_r;
  logic [1:0] credit_model_r;
  logic [1:0] credit_spent;

  assign credit_spent = credit_model_r - 2'(stage_push);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pace_model_r   <= 1'b0;
      credit_model_r <= CREDIT_MAX;
    end else begin
      pace_model_r   <= !pace_model_r;
      credit_model_r <= (pace_model_r && (credit_spent < CREDIT_MAX)) ? credit_spent + 1'b1 :
          credit_spent;
    end
  end

  logic pace_ok;

  assign pace_ok = (!stage_push || (credit_model_r != '0))
                   && (!((stage_count != '0) && (credit_model_r != '0) && !pass_push
                         && !i_fifo_full) || stage_push);

  logic inv_credit;

  assign inv_credit = (credit_model_r <= CREDIT_MAX) && (credit_model_r == u_coinc.credit_r)
                      && (pace_model_r == u_coinc.pace_r);

  // ===========================================================================
  // Hold of every copy while the hold input stays as it was at reset
  // ===========================================================================
  logic                    hold_fixed_r;
  logic [COINC_HOLD_W-1:0] hold_last_r;
  logic                    hold_on;

  always_ff @(posedge i_clk) begin
    hold_last_r <= i_hold;
    if (!i_rst_n) begin
      hold_fixed_r <= 1'b1;
    end else if (i_hold != hold_last_r) begin
      hold_fixed_r <= 1'b0;
    end
  end

  assign hold_on = hold_fixed_r && (i_hold == hold_last_r) && (i_hold >= COINC_HOLD_W'(2));

  // Ages fall from the head to the tail and none passes the hold, and the
  // tracked copy's age counts from its entry.
  function automatic logic [AGE_W-1:0] age_of(int index);
    return AGE_W'(u_coinc.now_r - u_coinc.stamp_r[index]);
  endfunction

  logic inv_age;

  always_comb begin
    inv_age = 1'b1;
    if (hold_on) begin
      for (int offset = 0; offset < DEPTH; offset++) begin
        int index;
        int next;
        index = (int'(head) + offset) % DEPTH;
        next  = (index + 1) % DEPTH;
        if (offset < int'(u_coinc.count_r)) begin
          if ((age_of(index) == '0) || (age_of(index) > AGE_W'(i_hold))) inv_age = 1'b0;
          if ((offset + 1 < int'(u_coinc.count_r)) && (age_of(next) >= age_of(index))) begin
            inv_age = 1'b0;
          end
        end
      end
      if (track_held_r
          && (SINCE_W'(age_of(int'(track_slot_r))) != track_since_r - SINCE_W'(2))) begin
        inv_age = 1'b0;
      end
      if (((track_r == T_ENTRY) && (track_since_r != SINCE_W'(1)))
          || ((track_r == T_PROBE) && (track_since_r != SINCE_W'(2)))) begin
        inv_age = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  // way_ok   : an owed tracked copy leaves the line by one way at a time, and
  //            an expiring one always by one of them
  // once_ok  : nothing acts on the tracked copy once it has left, or ever
  //            when it is not owed
  // push_ok  : the tracked event is pushed unchanged
  // lost_ok  : a loss of the tracked event is reported the next cycle with
  //            its fields, and only behind a full output stage
  // where_ok : the tracked reject is decided in its own half and pixel
  // hold_ok  : under a fixed hold H the tracked copy leaves the line by the
  //            end of cycle c0 + H + 2
  // range_ok : a tracked event outside the coarse range is never a reject
  // pace_ok  : a filtered push spends a credit of the specified model, and
  //            the stage pushes whenever the model, the FIFO and an
  //            unfiltered event let it
  logic way_ok;
  logic once_ok;
  logic push_ok;
  logic lost_ok;
  logic where_ok;
  logic hold_ok;
  logic range_ok;

  assign range_ok = !(way_reject && track_outside_r);
  assign hold_ok = !(hold_on && track_held_r
                     && (track_since_r > SINCE_W'(i_hold) + SINCE_W'(2)));
  assign way_ok = !(in_line && track_owed_r)
                  || (($countones({slot_take, slot_retire, slot_expire && expire_reject,
                                   slot_lost}) <= 1)
                      && (!slot_expire || slot_take || expire_reject || expire_lost));
  assign once_ok = !((track_held_r && ((track_r != T_LINE) || !track_owed_r))
                     && (slot_take || slot_retire
                         || (slot_expire && (expire_reject || expire_lost))));
  assign push_ok = !way_push || (o_push_event == track_event_r);
  assign lost_ok = ((track_r != T_LOST) || (o_overrun && (o_overrun_event == track_event_r)))
                   && (!way_lost || (stage_count == STAGE_COUNT_W'(STAGE_DEPTH)));
  assign where_ok = !way_reject
                    || ((!slot_retire || (retire_half_d_r[2] == track_event_r.ctx.half))
                        && (!(slot_expire && expire_reject)
                            || ((head_event == track_event_r) && (head_local == track_local))));

  // ===========================================================================
  // Invariants of the tracked copy, for the induction
  // ===========================================================================
  logic inv_track;

  always_comb begin
    inv_track = 1'b1;
    case (track_r)
      T_IDLE: inv_track = !track_held_r;
      T_ENTRY:
      inv_track = !track_held_r && entry_valid && (entry_owed == track_owed_r)
                  && (entry_tag == track_tag_r) && (entry_event == track_event_r);
      T_PROBE:
      inv_track = !track_held_r && probe_valid && (probe_owed == track_owed_r)
                  && (probe_tag == track_tag_r) && (probe_event == track_event_r)
                  && (probe_local == track_local)
                  && (u_coinc.probe_outside_r == track_outside_r);
      T_LINE:
      inv_track = track_held_r && line_valid[track_slot_r]
                  && (line_owed[track_slot_r] == track_owed_r)
                  && (u_coinc.tag_r[track_slot_r] == track_tag_r)
                  && (u_coinc.local_r[track_slot_r] == track_local)
                  && (u_coinc.pixel_r[track_slot_r] == track_event_r.pixel)
                  && (u_coinc.ctime_r[track_slot_r] == track_event_r.ctime)
                  && (u_coinc.tot_r[track_slot_r] == track_event_r.tot)
                  && (u_coinc.ctx_r[track_slot_r] == track_event_r.ctx)
                  && (u_coinc.outside_r[track_slot_r] == track_outside_r);
      T_STAGE:
      inv_track = track_owed_r && (STAGE_COUNT_W'(track_ahead_r) < stage_count)
                  && (stage[AHEAD_W'(stage_rd + track_ahead_r)] == track_event_r);
      T_LOST:
      inv_track = track_owed_r && !track_held_r && overrun_held
                  && (overrun_event == track_event_r);
      default: ;
    endcase
    if (track_held_r && (track_r != T_LINE)
        && !(line_valid[track_slot_r] && !line_owed[track_slot_r])) begin
      inv_track = 1'b0;
    end
    if (track_r > T_DONE) begin
      inv_track = 1'b0;
    end
  end

  // The first retire of the tracked tag after its entry is in the marker's
  // retire pipeline with the tracked half, and once it has been counted a
  // closed copy still owed is coincident.
  logic inv_first;

  always_comb begin
    inv_first = 1'b1;
    for (int stage_index = 0; stage_index < 3; stage_index++) begin
      if (track_first_d_r[stage_index]
          && !(u_coinc.retire_d_r[stage_index]
               && (u_coinc.retire_tag_d_r[stage_index] == track_tag_r)
               && (retire_half_d_r[stage_index] == track_event_r.ctx.half))) begin
        inv_first = 1'b0;
      end
    end
    if ((track_r == T_LINE) && track_owed_r && track_closed_r && (track_first_d_r == '0)
        && !u_coinc.final_now[track_slot_r]) begin
      inv_first = 1'b0;
    end

    // only retires after the entry close the tracked copy
    if ((track_first_d_r != '0) && !track_closed_r) begin
      inv_first = 1'b0;
    end
    case (track_r)
      T_ENTRY: begin
        if (track_closed_r || (track_first_d_r != '0)) inv_first = 1'b0;
      end
      T_PROBE: begin
        if ((track_first_d_r[2:1] != '0) || (track_closed_r != track_first_d_r[0])) begin
          inv_first = 1'b0;
        end
        if (track_closed_r != (u_coinc.retire_d_r[0]
                               && (u_coinc.retire_tag_d_r[0] == track_tag_r))) begin
          inv_first = 1'b0;
        end
      end
      T_LINE: begin
        if (!track_closed_r && ((track_first_d_r != '0) || !u_coinc.open_r[track_slot_r])) begin
          inv_first = 1'b0;
        end
      end
      default: ;
    endcase
  end

  // the checker's copy of the retire halves against the marker's
  logic inv_halves;

  always_comb begin
    inv_halves = 1'b1;
    for (int stage_index = 0; stage_index < 3; stage_index++) begin
      if (u_coinc.retire_d_r[stage_index]
          && (retire_half_d_r[stage_index] != u_coinc.retire_half_d_r[stage_index])) begin
        inv_halves = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Completed checks
  // ===========================================================================
  logic [15:0] pushed_r;
  logic [15:0] rejected_r;
  logic [15:0] lost_r;
  logic [15:0] partner_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r   <= '0;
      rejected_r <= '0;
      lost_r     <= '0;
      partner_r  <= '0;
    end else begin
      pushed_r   <= pushed_r + 16'(way_push);
      rejected_r <= rejected_r + 16'(way_reject);
      lost_r     <= lost_r + 16'(way_lost);
      partner_r  <= partner_r + 16'(in_line && !track_owed_r && slot_expire);
    end
  end

  assign o_track_pushed   = pushed_r;
  assign o_track_rejected = rejected_r;
  assign o_track_lost     = lost_r;
  assign o_track_partner  = partner_r;

  // ===========================================================================
  // Environment and properties
  // ===========================================================================
  // p_track_way   : an owed tracked copy leaves by one way, and at expiry by
  //                 one of them
  // p_track_once  : a copy that left, or was never owed, is not acted on
  // p_track_push  : the tracked event is pushed unchanged
  // p_track_lost  : a tracked loss is reported once with its fields, behind a
  //                 full output stage
  // p_track_where : a tracked reject lands in its own half and pixel
  // p_count       : totals and decrement follow the rejects decided
`ifdef FORMAL
  // Reset is held in the first cycle only. The filter enables keep their
  // value from reset on, the strongest form of the rule that an enable never
  // falls under an owed event. A tag is not usable in its retire cycle, and
  // every event of a shot carries the shot's half, so the first retire of the
  // tracked event's tag after its entry names its half. Every other input is
  // free.
  logic       past_valid_r = 1'b0;
  logic [1:0] coinc_en_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    coinc_en_r   <= i_coinc_en;
  end

  always_comb begin
    if (!past_valid_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
      assume (i_coinc_en == coinc_en_r);
    end
    assume (!(i_valid && i_usable && i_retire && (i_event.tag == i_retire_tag)));
    if (track_retire && !track_closed_r) begin
      assume (i_retire_half == track_event_r.ctx.half);
    end
  end

  always_ff @(posedge i_clk) begin
    if (past_valid_r && i_rst_n) begin
      f_inv_track : assert (inv_track);
      f_inv_halves : assert (inv_halves);
      f_inv_first : assert (inv_first);
      f_inv_age : assert (inv_age);
      f_inv_credit : assert (inv_credit);
      p_track_hold : assert (hold_ok);
      p_track_range : assert (range_ok);
      p_pace : assert (pace_ok);
      p_track_way : assert (way_ok);
      p_track_once : assert (once_ok);
      p_track_push : assert (push_ok);
      p_track_lost : assert (lost_ok);
      p_track_where : assert (where_ok);
      p_count : assert (count_ok);
      c_track_push : cover (way_push && track_closed_r);
      c_track_reject : cover (way_reject && slot_retire);
      c_track_expire : cover (way_reject && slot_expire);
      c_track_lost : cover (track_r == T_LOST);
      c_track_outside : cover (way_push && track_outside_r);
      c_stage_full : cover (stage_count == STAGE_COUNT_W'(STAGE_DEPTH));
    end
  end
`else
  a_inv_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_track)
  else $error("tracked event not where its shadow holds it");
  a_inv_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_halves)
  else $error("checker's retire halves differ from the marker's");
  a_inv_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_first)
  else $error("first retire of the tracked tag lost from the pipeline");
  a_inv_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_age)
  else $error("copy ages out of order or past the hold");
  a_track_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_ok)
  else $error("tracked copy held past its hold");
  a_inv_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_credit)
  else $error("push credit differs from its model");
  a_track_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) range_ok)
  else $error("tracked event outside the coarse range rejected");
  a_pace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pace_ok)
  else $error("filtered push without credit, or none with credit and room");
  a_track_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) way_ok)
  else $error("tracked copy left by two ways or vanished at expiry");
  a_track_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) once_ok)
  else $error("tracked copy acted on after it left or while not owed");
  a_track_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_ok)
  else $error("tracked event pushed with changed fields");
  a_track_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_ok)
  else $error("tracked loss not reported, or lost with room in the output stage");
  a_track_where :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) where_ok)
  else $error("tracked reject counted in another half or pixel");
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok)
  else $error("reject totals or decrement differ from the rejects decided");
`endif

endmodule
