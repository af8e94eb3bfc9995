// =============================================================================
// mlh_coinc_ref_pkg.sv : coincidence rule reference for the marker tests
// =============================================================================

package mlh_coinc_ref_pkg;

  import mlh_pkg::*;

  localparam int TOTAL_MAX = (1 << PIX_TOTAL_W) - 1;
  localparam longint STAT_MAX = (64'd1 << 32) - 1;

  // ---------------------------------------------------------------------------
  // Cycles after c0, the cycle an event is presented to admission
  // ---------------------------------------------------------------------------
  localparam int TAKE_AFTER_FINAL = 4;  // a final event enters the output stage
  localparam int STAGE_DEPTH = 4;
  localparam int STAGE_LOW = 2;  // stage level below which any final event is taken
  localparam int CREDIT_MAX = 2;
  localparam int LEAVE_AFTER = 2;  // after c0 + H, the copy leaves the line
  localparam int EXPIRE_SEEN = 4;  // after c0 + H, reject decrement seen
  localparam int RETIRE_SEEN = 6;  // after the retire pulse

  // ---------------------------------------------------------------------------
  // One event seen at the marker input
  // ---------------------------------------------------------------------------
  class coinc_event;
    int      id;
    int      port;
    int      pixel;
    int      tag;
    int      caltime;
    bit      half;
    bit      parity;
    bit      filtered;
    bit      admitted;
    int      cycle;  // c0
    bevent_t out;

    // marks
    bit      lower_hit     = 1'b0;
    bit      upper_hit     = 1'b0;
    bit      coincident    = 1'b0;
    bit      outside       = 1'b0;  // outside the coarse range, final at entry
    int      final_cycle   = -1;  // c0 of the event that completed the mark

    // fate
    bit      open          = 1'b0;  // copy open to later events
    bit      owed          = 1'b0;  // admitted and not yet pushed, rejected or lost
    bit      pushed        = 1'b0;
    int      push_cycle    = -1;
    bit      left          = 1'b0;  // seen at the bank output
    bit      rejected      = 1'b0;
    bit      lost          = 1'b0;
    bit      overrun       = 1'b0;  // unfiltered, found the port FIFO full
    bit      cleared       = 1'b0;  // dropped by a reset
  endclass

  // ---------------------------------------------------------------------------
  // Expected reject or loss, due in one cycle
  // ---------------------------------------------------------------------------
  class coinc_due;
    coinc_event source;
    int         seen;  // cycle in which the decrement or overrun is high
    int         group;  // retire that counted it, -1 otherwise
  endclass

  // ---------------------------------------------------------------------------
  // Rule of the filter, from the events alone
  // ---------------------------------------------------------------------------
  class coinc_ref;
    int         num_pixels;
    int         num_ports;
    int         pix_per_port;
    int         hold;

    // row settings and calibration of each parity
    bit         enable          [ 2];
    int         minimum         [ 2];
    int         window          [ 2];
    int         coarse_bins     [ 2];
    int         coarse_width    [ 2];
    int         cal             [ 2] [];

    // push credit of each port, and the cycle whose end released the reset
    int         credit          [];
    int         reset_cycle                = 0;

    // copies in arrival order, and the open copies by tag and pixel
    coinc_event order           [ $];
    coinc_event held[int]            [$ ];

    // admitted filtered events owed to the port FIFO, per port, oldest first,
    // and the events of each port's output stage
    coinc_event owed            [ ]  [$ ];
    coinc_event stage           [ ]  [$ ];

    // owed events whose marks are final, per port, oldest first
    coinc_event finals          [ ]  [$ ];

    coinc_event all_events      [ $];
    // rejects and losses not yet seen, by the cycle they are due
    coinc_due   rejects[int]         [$ ];
    coinc_due   losses[int]          [$ ];
    int         rejects_left               = 0;
    int         losses_left                = 0;
    int         next_id                    = 0;
    int         next_group                 = 0;

    // totals as the rule gives them, counted when their decrement is due
    int         totals          [ 2] [];
    longint     stat                       = 0;

    longint     n_arrived                  = 0;
    longint     n_filtered                 = 0;
    longint     n_rejects                  = 0;
    longint     n_coincident               = 0;
    longint     n_partner_only             = 0;
    longint     n_outside                  = 0;
    longint     n_pushed                   = 0;
    longint     n_lost                     = 0;
    longint     n_retire_rejects           = 0;

    function new(int num_pixels, int num_ports);
      this.num_pixels   = num_pixels;
      this.num_ports    = num_ports;
      this.pix_per_port = num_pixels / num_ports;
      owed              = new[num_ports];
      stage             = new[num_ports];
      finals            = new[num_ports];
      credit            = new[num_ports];
      foreach (credit[port]) credit[port] = CREDIT_MAX;
      for (int parity = 0; parity < 2; parity++) begin
        cal[parity]          = new[num_pixels];
        totals[parity]       = new[num_pixels];
        enable[parity]       = 1'b0;
        minimum[parity]      = 1;
        window[parity]       = 0;
        coarse_bins[parity]  = COARSE_BINS_MAX;
        coarse_width[parity] = 3;
        foreach (cal[parity][pixel]) cal[parity][pixel] = 0;
        foreach (totals[parity][pixel]) totals[parity][pixel] = 0;
      end
      hold = COINC_HOLD_MIN;
    endfunction

    static function int key(int tag, int pixel);
      return tag * 256 + pixel;
    endfunction

    static function int abs(int value);
      return (value < 0) ? -value : value;
    endfunction

    // reset clears copies, marks and totals, and fills the push credit
    function void reset(int cycle);
      reset_cycle = cycle;
      foreach (credit[port]) credit[port] = CREDIT_MAX;
      foreach (order[k]) begin
        if (order[k].owed) order[k].cleared = 1'b1;
        order[k].open = 1'b0;
        order[k].owed = 1'b0;
      end
      foreach (owed[port]) begin
        foreach (owed[port][k]) begin
          if (owed[port][k].owed) owed[port][k].cleared = 1'b1;
          owed[port][k].owed = 1'b0;
        end
      end
      foreach (rejects[seen]) begin
        foreach (rejects[seen][k]) rejects[seen][k].source.cleared = 1'b1;
      end
      foreach (finals[port]) finals[port].delete();
      n_rejects -= rejects_left;
      n_lost -= losses_left;
      rejects_left = 0;
      losses_left  = 0;
      order.delete();
      held.delete();
      foreach (owed[port]) owed[port].delete();
      foreach (stage[port]) begin
        foreach (stage[port][k]) stage[port][k].cleared = 1'b1;
        stage[port].delete();
      end
      rejects.delete();
      losses.delete();
      for (int half = 0; half < 2; half++) begin
        foreach (totals[half][pixel]) totals[half][pixel] = 0;
      end
      stat = 0;
    endfunction

    function int needed(coinc_event entry);
      if (entry.pixel == 0 || entry.pixel == num_pixels - 1) return 1;
      return minimum[entry.parity];
    endfunction

    function void mark(coinc_event entry, bit upper, int cycle);
      if (upper) entry.upper_hit = 1'b1;
      else entry.lower_hit = 1'b1;
      if (!entry.coincident && (int'(entry.lower_hit) + int'(entry.upper_hit) >= needed(
              entry
          ))) begin
        entry.coincident = 1'b1;
        if (entry.admitted) n_coincident++;
        // an event outside the coarse range was final at entry
        if (!entry.outside) begin
          entry.final_cycle = cycle;
          if (entry.owed) add_final(entry);
        end
      end
    endfunction

    // end of the coarse range, L = B << (4 + coarse_width) with B at most 512
    function int range_end(bit parity);
      int used_bins;
      used_bins = (coarse_bins[parity] > COARSE_BINS_MAX) ? COARSE_BINS_MAX : coarse_bins[parity];
      return used_bins << (4 + coarse_width[parity]);
    endfunction

    function bit is_final(coinc_event entry);
      return entry.coincident || entry.outside;
    endfunction

    // pace bit of a cycle, 0 in the first cycle after reset
    function bit pace(int cycle);
      return 1'((cycle - reset_cycle - 1) % 2);
    endfunction

    function void add_final(coinc_event entry);
      int place;
      place = finals[entry.port].size();
      while (place > 0 && finals[entry.port][place-1].cycle > entry.cycle) place--;
      finals[entry.port].insert(place, entry);
    endfunction

    // -------------------------------------------------------------------------
    // An event with its admission outcome. Only an event with a usable tag
    // reaches the line; every delivered event is kept so that its output can
    // be matched.
    // -------------------------------------------------------------------------
    function coinc_event arrive(int port, cevent_t event_in, bit usable, bit deliver, int cycle);
      coinc_event entry;
      int         pair;
      entry           = new();
      entry.id        = next_id++;
      entry.port      = port;
      entry.pixel     = int'(event_in.pixel);
      entry.tag       = int'(event_in.tag);
      entry.caltime   = int'(event_in.ctime) - cal[event_in.ctx.parity][event_in.pixel];
      entry.half      = event_in.ctx.half;
      entry.parity    = event_in.ctx.parity;
      entry.filtered  = enable[event_in.ctx.parity];
      entry.admitted  = usable && deliver;
      entry.outside   = entry.caltime < 0 || entry.caltime >= range_end(entry.parity);
      entry.cycle     = cycle;
      entry.out.pixel = event_in.pixel;
      entry.out.ctime = event_in.ctime;
      entry.out.tot   = event_in.tot;
      entry.out.ctx   = event_in.ctx;
      n_arrived++;
      all_events.push_back(entry);
      if (!entry.filtered || !usable) return entry;

      n_filtered++;
      if (!entry.admitted) n_partner_only++;
      if (entry.admitted && entry.outside) n_outside++;

      // the later event of a pair tests the earlier one, same cycle included
      for (int side = -1; side <= 1; side += 2) begin
        pair = key(entry.tag, entry.pixel + side);
        if (entry.pixel + side < 0 || entry.pixel + side >= num_pixels) continue;
        if (!held.exists(pair)) continue;
        foreach (held[pair][k]) begin
          coinc_event other;
          other = held[pair][k];
          if (!other.open || cycle - other.cycle >= hold) continue;
          if (abs(other.caltime - entry.caltime) > window[entry.parity]) continue;
          mark(entry, side > 0, cycle);
          mark(other, side < 0, cycle);
        end
      end

      entry.open = 1'b1;
      order.push_back(entry);
      held[key(entry.tag, entry.pixel)].push_back(entry);
      if (entry.outside) entry.final_cycle = cycle;
      if (entry.admitted) begin
        entry.owed = 1'b1;
        owed[port].push_back(entry);
        if (is_final(entry)) add_final(entry);
      end
      return entry;
    endfunction

    function void count_reject(coinc_event entry, int seen, int group);
      coinc_due item;
      entry.rejected = 1'b1;
      entry.owed     = 1'b0;
      item           = new();
      item.source    = entry;
      item.seen      = seen;
      item.group     = group;
      rejects[seen].push_back(item);
      rejects_left++;
      n_rejects++;
      if (group >= 0) n_retire_rejects++;
    endfunction

    // -------------------------------------------------------------------------
    // Copies whose hold is over can match no event of this cycle. An owed
    // copy that is not coincident is a reject; a final one stays owed until
    // the end of cycle c0 + H + 1.
    // -------------------------------------------------------------------------
    function void expire(int cycle);
      while (order.size() > 0 && cycle - order[0].cycle >= hold) begin
        coinc_event gone;
        gone = order.pop_front();
        if (!gone.open) continue;
        gone.open = 1'b0;
        void'(held[key(gone.tag, gone.pixel)].pop_front());
        if (gone.owed && !is_final(gone)) begin
          count_reject(gone, gone.cycle + hold + EXPIRE_SEEN, -1);
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Retire: copies of the tag close, and owed ones that are not coincident
    // are counted together, unless their own hold ends first
    // -------------------------------------------------------------------------
    function int retire(int tag, int cycle);
      int count;
      int group;
      count = 0;
      group = next_group++;
      for (int pixel = 0; pixel < num_pixels; pixel++) begin
        if (!held.exists(key(tag, pixel))) continue;
        foreach (held[key(
            tag, pixel
        )][k]) begin
          coinc_event copy;
          copy      = held[key(tag, pixel)][k];
          copy.open = 1'b0;
          if (copy.owed && !is_final(copy)) begin
            if (copy.cycle + hold + EXPIRE_SEEN < cycle + RETIRE_SEEN) begin
              count_reject(copy, copy.cycle + hold + EXPIRE_SEEN, -1);
            end else begin
              count_reject(copy, cycle + RETIRE_SEEN, group);
              count++;
            end
          end
        end
        held.delete(key(tag, pixel));
      end
      return count;
    endfunction

    // -------------------------------------------------------------------------
    // Push of one port in one cycle: an unfiltered delivered event of this
    // cycle, else the head of the output stage if the FIFO has room and the
    // port has push credit. The credit loses one for a filtered push and then
    // gains one if the pace bit is set, up to two. A final event whose copy
    // leaves the line in this cycle, with the marks of its last compare, is
    // taken while the stage held fewer than four at the start of the cycle,
    // and is lost otherwise. In any other cycle a stage that held fewer than
    // two takes the oldest owed final event.
    // -------------------------------------------------------------------------
    function coinc_event push(int port, coinc_event unfiltered, bit fifo_full, int cycle);
      coinc_event chosen;
      coinc_event expiring;
      coinc_event kept          [$];
      int         held;
      bit         filtered_push;
      chosen        = null;
      expiring      = null;
      filtered_push = 1'b0;
      held          = stage[port].size();
      if (unfiltered != null) begin
        chosen = unfiltered;
      end else if (!fifo_full && held > 0 && credit[port] >= 1) begin
        chosen        = stage[port].pop_front();
        filtered_push = 1'b1;
      end
      if (chosen != null) begin
        chosen.pushed     = 1'b1;
        chosen.push_cycle = cycle;
        n_pushed++;
      end
      credit[port] -= int'(filtered_push);
      if (pace(cycle) && credit[port] < CREDIT_MAX) credit[port]++;

      foreach (finals[port][k]) begin
        if (finals[port][k].owed && finals[port][k].cycle + hold + LEAVE_AFTER == cycle) begin
          expiring = finals[port][k];
          break;
        end
      end
      if (expiring != null) begin
        if (held < STAGE_DEPTH) begin
          expiring.owed = 1'b0;
          stage[port].push_back(expiring);
        end
      end else if (held < STAGE_LOW) begin
        foreach (finals[port][k]) begin
          coinc_event entry;
          entry = finals[port][k];
          if (!entry.owed || entry.final_cycle + TAKE_AFTER_FINAL > cycle) continue;
          entry.owed = 1'b0;
          stage[port].push_back(entry);
          break;
        end
      end

      // a final event still in the line when its copy leaves is lost
      foreach (finals[port][k]) begin
        coinc_event entry;
        entry = finals[port][k];
        if (!entry.owed) continue;
        if (cycle >= entry.cycle + hold + LEAVE_AFTER) begin
          coinc_due item;
          entry.owed  = 1'b0;
          entry.lost  = 1'b1;
          item        = new();
          item.source = entry;
          item.seen   = cycle + 1;
          item.group  = -1;
          losses[item.seen].push_back(item);
          losses_left++;
          n_lost++;
          continue;
        end
        kept.push_back(entry);
      end
      finals[port] = kept;
      return chosen;
    endfunction

    // -------------------------------------------------------------------------
    // Rejects and losses seen in a cycle; rejects also enter the totals
    // -------------------------------------------------------------------------
    function void due_rejects(int cycle, ref coinc_due found[$]);
      found.delete();
      if (!rejects.exists(cycle)) return;
      found = rejects[cycle];
      rejects.delete(cycle);
      rejects_left -= found.size();
      foreach (found[k]) begin
        coinc_event source;
        source = found[k].source;
        if (totals[source.half][source.pixel] < TOTAL_MAX) totals[source.half][source.pixel]++;
        if (stat < STAT_MAX) stat++;
      end
    endfunction

    function void due_losses(int cycle, ref coinc_due found[$]);
      found.delete();
      if (!losses.exists(cycle)) return;
      found = losses[cycle];
      losses.delete(cycle);
      losses_left -= found.size();
    endfunction

    function void pass_start(bit half);
      foreach (totals[half][pixel]) totals[half][pixel] = 0;
    endfunction

    // an admitted event must leave exactly when it is pushed
    function bit must_leave(coinc_event entry);
      return entry.admitted && (!entry.filtered || is_final(entry)) && !entry.lost &&
          !entry.overrun;
    endfunction
  endclass

endpackage
