// =============================================================================
// tb_coinc.sv : coincidence markers of every port against the rule
// =============================================================================

module tb_coinc;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;
  import mlh_coinc_pkg::*;
  import mlh_coinc_ref_pkg::*;

`ifdef MLH_SMALL
  localparam int NP = 2;
`else
  localparam int NP = 8;
`endif
  localparam int PPP = 16;
  localparam int NPIX = NP * PPP;
  localparam int WATCHDOG = 400000;

  // ---------------------------------------------------------------------------
  // Markers, chained as in the router
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  logic [1:0] coinc_en;
  logic [1:0][1:0] coinc_min;
  logic [1:0][COINC_WINDOW_W-1:0] coinc_window;
  logic [1:0][COARSE_BINS_W-1:0] coarse_bins;
  logic [1:0][1:0] coarse_width;
  logic [1:0][NPIX-1:0][CAL_W-1:0] cal;
  logic [COINC_HOLD_W-1:0] hold;
  logic [NP-1:0] ev_valid;
  cevent_t [NP-1:0] ev;
  logic [NP-1:0] usable;
  logic [NP-1:0] deliver;
  logic retire;
  logic [TAG_W-1:0] retire_tag;
  logic retire_half;
  logic pass_start;
  logic pass_half;
  logic [NP-1:0] push;
  bevent_t [NP-1:0] push_event;
  logic [NP-1:0] fifo_full;
  coinc_probe_t [NP-1:0] probe_lower;
  coinc_probe_t [NP-1:0] probe_upper;
  logic [NP-1:0] hit_lower;
  logic [NP-1:0] hit_upper;
  logic [NP-1:0][1:0][PPP-1:0][PIX_TOTAL_W-1:0] reject;
  logic [NP-1:0][1:0][REJECT_DEC_W-1:0] reject_dec;
  logic [NP-1:0] overrun;
  bevent_t [NP-1:0] overrun_event;
  int stage_peak[NP] = '{default: 0};

  always #1 clk = ~clk;

  for (genvar port = 0; port < NP; port++) begin : g_port
    logic         [1:0][PPP-1:0][CAL_W-1:0] port_cal;
    coinc_probe_t                           lower_in;
    coinc_probe_t                           upper_in;
    logic                                   hit_lower_in;
    logic                                   hit_upper_in;

    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      for (genvar local_pixel = 0; local_pixel < PPP; local_pixel++) begin : g_pixel
        assign port_cal[parity][local_pixel] = cal[parity][port*PPP+local_pixel];
      end
    end

    if (port > 0) begin : g_lower
      assign lower_in     = probe_upper[port-1];
      assign hit_lower_in = hit_upper[port-1];
    end else begin : g_lower_tie
      assign lower_in     = '0;
      assign hit_lower_in = 1'b0;
    end

    if (port < NP - 1) begin : g_upper
      assign upper_in     = probe_lower[port+1];
      assign hit_upper_in = hit_lower[port+1];
    end else begin : g_upper_tie
      assign upper_in     = '0;
      assign hit_upper_in = 1'b0;
    end

    mlh_coinc #(
        .PORT        (port),
        .NUM_PORTS   (NP),
        .PIX_PER_PORT(PPP),
        .DEPTH       (COINC_DEPTH)
    ) u_coinc (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_coinc_en     (coinc_en),
        .i_coinc_min    (coinc_min),
        .i_coinc_window (coinc_window),
        .i_coarse_bins  (coarse_bins),
        .i_coarse_width (coarse_width),
        .i_cal          (port_cal),
        .i_hold         (hold),
        .i_valid        (ev_valid[port]),
        .i_event        (ev[port]),
        .i_usable       (usable[port]),
        .i_deliver      (deliver[port]),
        .i_retire       (retire),
        .i_retire_tag   (retire_tag),
        .i_retire_half  (retire_half),
        .i_pass_start   (pass_start),
        .i_pass_half    (pass_half),
        .o_push         (push[port]),
        .o_push_event   (push_event[port]),
        .i_fifo_full    (fifo_full[port]),
        .o_probe_lower  (probe_lower[port]),
        .o_probe_upper  (probe_upper[port]),
        .i_probe_lower  (lower_in),
        .i_probe_upper  (upper_in),
        .o_hit_lower    (hit_lower[port]),
        .o_hit_upper    (hit_upper[port]),
        .i_hit_lower    (hit_lower_in),
        .i_hit_upper    (hit_upper_in),
        .o_reject       (reject[port]),
        .o_reject_dec   (reject_dec[port]),
        .o_overrun      (overrun[port]),
        .o_overrun_event(overrun_event[port])
    );

    // largest output stage level, printed at the end
    always @(posedge clk) begin
      if (rst_n && int'(u_coinc.stage_count_r) > stage_peak[port]) begin
        stage_peak[port] <= int'(u_coinc.stage_count_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  coinc_ref model;
  int       errors = 0;
  string    test_name;
  int       cycle = 0;
  bit       checking = 1'b0;

  // shots, as the sequencer would show them
  bit       live            [NUM_TAGS];
  bit       tag_half        [NUM_TAGS];
  bit       tag_parity      [NUM_TAGS];
  int       tag_shot        [NUM_TAGS];
  int       shots_fired = 0;

  // scheduled inputs, each with the cycle it is presented
  typedef struct {
    int      at;
    cevent_t event_in;
    bit      deliver;
    bit      force_unusable;
    int      shot;            // serial of the shot, -1 for any
  } slot_t;

  typedef struct {
    int at;
    int tag;
    bit half;
    bit parity;
  } shot_t;

  slot_t      plan                [NP]  [   $];
  shot_t      fires               [ $];
  shot_t      retires             [ $];
  shot_t      passes              [ $];
  int         reset_from = -1;
  int         reset_to = -1;
  int         serial = 0;
  bit         backpressure = 1'b0;
  int         full_left           [NP];

  // per-cycle record
  coinc_event arrived             [NP];
  int         pushes_seen = 0;
  int         losses_seen = 0;
  int         decs_seen = 0;
  int         pushed_pixel        [ 2]  [NPIX];
  int         group_cycle         [int];
  bit         pass_pending = 1'b0;
  bit         pass_pending_half;

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers, inputs change at the falling edge
  // ---------------------------------------------------------------------------
  function automatic bit tag_usable(int tag);
    return live[tag] && !(retire && int'(retire_tag) == tag);
  endfunction

  always @(negedge clk) begin
    rst_n      = !(cycle >= reset_from && cycle < reset_to);

    // shots and pass starts of this cycle
    retire     = 1'b0;
    pass_start = 1'b0;
    if (retires.size() > 0 && retires[0].at == cycle) begin
      shot_t shot;
      shot        = retires.pop_front();
      retire      = 1'b1;
      retire_tag  = TAG_W'(shot.tag);
      retire_half = tag_half[shot.tag];
    end
    while (fires.size() > 0 && fires[0].at == cycle) begin
      shot_t shot;
      shot                 = fires.pop_front();
      live[shot.tag]       = 1'b1;
      tag_shot[shot.tag]   = shots_fired++;
      tag_half[shot.tag]   = shot.half;
      tag_parity[shot.tag] = shot.parity;
    end
    if (passes.size() > 0 && passes[0].at == cycle) begin
      shot_t pass;
      pass       = passes.pop_front();
      pass_start = 1'b1;
      pass_half  = pass.half;
    end

    // events
    for (int port = 0; port < NP; port++) begin
      ev_valid[port] = 1'b0;
      usable[port]   = 1'b0;
      deliver[port]  = 1'b0;
      if (rst_n && plan[port].size() > 0 && plan[port][0].at <= cycle) begin
        slot_t slot;
        slot = plan[port].pop_front();
        ev_valid[port] = 1'b1;
        ev[port] = slot.event_in;
        usable[port] = !slot.force_unusable && tag_usable(int'(slot.event_in.tag)) &&
            (slot.shot < 0 || slot.shot == tag_shot[slot.event_in.tag]) &&
            (int'(slot.event_in.pixel) / PPP == port);
        deliver[port] = usable[port] && slot.deliver;
      end
    end

    // port FIFO full in stretches
    for (int port = 0; port < NP; port++) begin
      if (!backpressure) begin
        full_left[port] = 0;
      end else if (full_left[port] > 0) begin
        full_left[port]--;
      end else if ($urandom_range(0, 99) < 3) begin
        full_left[port] = $urandom_range(1, 40);
      end
      if (backpressure) fifo_full[port] = (full_left[port] > 0);
    end
  end

  // live falls in the cycle after the retire pulse
  always @(posedge clk) begin
    if (retire && rst_n) live[retire_tag] <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Reference, stepped at each rising edge
  // ---------------------------------------------------------------------------
  task automatic model_step();
    coinc_due found     [ $];
    int       expect_dec[NP] [2];

    // clear of the previous cycle, then the rejects seen in this one
    if (pass_pending) model.pass_start(pass_pending_half);
    pass_pending = 1'b0;
    foreach (expect_dec[port]) expect_dec[port] = '{0, 0};
    model.due_rejects(cycle, found);
    foreach (found[k]) begin
      coinc_event source;
      source = found[k].source;
      expect_dec[source.port][source.half]++;
      if (found[k].group >= 0) begin
        if (group_cycle.exists(found[k].group) && group_cycle[found[k].group] != cycle) begin
          $error("rejects of one retire seen in cycles %0d and %0d", group_cycle[found[k].group],
                 cycle);
          errors++;
        end
        group_cycle[found[k].group] = cycle;
      end
    end
    for (int port = 0; port < NP; port++) begin
      for (int half = 0; half < 2; half++) begin
        if (int'(reject_dec[port][half]) != expect_dec[port][half]) begin
          $error("cycle %0d port %0d: reject decrement of half %0d is %0d, expected %0d", cycle,
                 port, half, reject_dec[port][half], expect_dec[port][half]);
          errors++;
        end
        decs_seen += int'(reject_dec[port][half]);
        for (int local_pixel = 0; local_pixel < PPP; local_pixel++) begin
          int pixel;
          pixel = port * PPP + local_pixel;
          if (int'(reject[port][half][local_pixel]) != model.totals[half][pixel]) begin
            $error("cycle %0d: reject total of half %0d pixel %0d is %0d, expected %0d", cycle,
                   half, pixel, reject[port][half][local_pixel], model.totals[half][pixel]);
            errors++;
          end
        end
      end
    end

    // losses at expiry
    model.due_losses(cycle, found);
    for (int port = 0; port < NP; port++) begin
      coinc_event lost;
      lost = null;
      foreach (found[k]) begin
        if (found[k].source.port == port) begin
          if (lost != null) begin
            $error("cycle %0d port %0d: two final events lost in one cycle", cycle, port);
            errors++;
          end
          lost = found[k].source;
        end
      end
      if (overrun[port] != (lost != null)) begin
        $error("cycle %0d port %0d: overrun %0b, expected %0b", cycle, port, overrun[port],
               lost != null);
        errors++;
      end else if (lost != null && overrun_event[port] != lost.out) begin
        $error("cycle %0d port %0d: lost event %p, expected %p", cycle, port, overrun_event[port],
               lost.out);
        errors++;
      end
      if (overrun[port]) losses_seen++;
    end

    // copies whose hold is over
    model.expire(cycle);

    // arrivals of this cycle
    for (int port = 0; port < NP; port++) begin
      arrived[port] = null;
      if (ev_valid[port]) begin
        arrived[port] = model.arrive(port, ev[port], usable[port], deliver[port], cycle);
      end
    end

    // pushes of this cycle
    for (int port = 0; port < NP; port++) begin
      coinc_event unfiltered;
      coinc_event chosen;
      unfiltered = null;
      // an unfiltered event that finds the FIFO full is an overrun of
      // admission and is not pushed
      if (arrived[port] != null && arrived[port].admitted && !arrived[port].filtered) begin
        if (!fifo_full[port]) unfiltered = arrived[port];
        else arrived[port].overrun = 1'b1;
      end
      chosen = model.push(port, unfiltered, fifo_full[port], cycle);
      if (push[port] != (chosen != null)) begin
        $error("cycle %0d port %0d: push %0b, expected %0b%s", cycle, port, push[port],
               chosen != null, (chosen != null) ? $sformatf(" of pixel %0d from cycle %0d",
                                                            chosen.pixel, chosen.cycle) : "");
        errors++;
      end else if (chosen != null && push_event[port] != chosen.out) begin
        $error("cycle %0d port %0d: pushed %p, expected %p (pixel %0d from cycle %0d)", cycle,
               port, push_event[port], chosen.out, chosen.pixel, chosen.cycle);
        errors++;
      end
      if (push[port]) begin
        pushes_seen++;
        if (int'(push_event[port].pixel) < NPIX) begin
          pushed_pixel[push_event[port].ctx.half][push_event[port].pixel]++;
        end
      end
    end

    if (retire) void'(model.retire(int'(retire_tag), cycle));
    if (pass_start) begin
      pass_pending      = 1'b1;
      pass_pending_half = pass_half;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model.reset(cycle);
      pass_pending = 1'b0;
    end else if (checking) begin
      model_step();
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  // schedules are kept in cycle order
  task automatic fire_in(int tag, bit half, bit parity, int at);
    shot_t shot;
    int    place;
    shot  = '{at, tag, half, parity};
    place = fires.size();
    while (place > 0 && fires[place-1].at > at) place--;
    fires.insert(place, shot);
    tag_half[tag]   = half;
    tag_parity[tag] = parity;
  endtask

  task automatic retire_in(int tag, int at);
    shot_t shot;
    int    place;
    shot  = '{at, tag, 1'b0, 1'b0};
    place = retires.size();
    while (place > 0 && retires[place-1].at > at) place--;
    retires.insert(place, shot);
  endtask

  task automatic pass_in(bit half, int at);
    shot_t pass;
    int    place;
    pass  = '{at, 0, half, 1'b0};
    place = passes.size();
    while (place > 0 && passes[place-1].at > at) place--;
    passes.insert(place, pass);
  endtask

  function automatic cevent_t make_event(int pixel, int tag, int ctime, bit half, bit parity);
    cevent_t event_out;
    event_out            = '0;
    event_out.pixel      = PIXEL_W'(pixel);
    event_out.ctime      = CTIME_W'(ctime);
    event_out.tot        = TOT_W'(serial);
    event_out.tag        = TAG_W'(tag);
    event_out.first      = 1'b0;
    event_out.ctx.half   = half;
    event_out.ctx.pass   = half ? PASS_FINE : PASS_COARSE;
    event_out.ctx.parity = parity;
    serial++;
    return event_out;
  endfunction

  // one event of pixel at cycle 'at', on the pixel's own port
  task automatic put_event(int pixel, int tag, int ctime, int at, bit half, bit parity,
                           bit admit = 1'b1, bit force_unusable = 1'b0, int shot = -1);
    slot_t slot;
    int    port;
    port                = pixel / PPP;
    slot.shot           = shot;
    slot.at             = at;
    slot.event_in       = make_event(pixel, tag, ctime, half, parity);
    slot.deliver        = admit;
    slot.force_unusable = force_unusable;
    if (plan[port].size() > 0 && plan[port][$].at >= at) begin
      $fatal(1, "events of port %0d planned out of order at cycle %0d", port, at);
    end
    plan[port].push_back(slot);
  endtask

  // an event of a directed test, with the half and parity of its tag
  task automatic put(int pixel, int tag, int ctime, int at, bit admit = 1'b1,
                     bit force_unusable = 1'b0);
    put_event(pixel, tag, ctime, at, tag_half[tag], tag_parity[tag], admit, force_unusable);
  endtask

  task automatic wait_plans();
    for (int port = 0; port < NP; port++) begin
      while (plan[port].size() > 0) @(negedge clk);
    end
  endtask

  // every copy has expired and every reject and loss has been seen
  task automatic settle();
    wait_plans();
    while (retires.size() > 0 || fires.size() > 0 || passes.size() > 0) @(negedge clk);
    idle(int'(hold) + 12);
  endtask

  task automatic set_row(int parity, bit enable, int minimum, int window);
    coinc_en[parity]      = enable;
    coinc_min[parity]     = 2'(minimum);
    coinc_window[parity]  = COINC_WINDOW_W'(window);
    model.enable[parity]  = enable;
    model.minimum[parity] = minimum;
    model.window[parity]  = window;
  endtask

  task automatic set_coarse(int parity, int bin_count, int width);
    coarse_bins[parity]        = COARSE_BINS_W'(bin_count);
    coarse_width[parity]       = 2'(width);
    model.coarse_bins[parity]  = bin_count;
    model.coarse_width[parity] = width;
  endtask

  task automatic set_cal(int parity, int pixel, int offset);
    cal[parity][pixel]       = CAL_W'(offset);
    model.cal[parity][pixel] = offset;
  endtask

  task automatic set_hold(int cycles);
    hold       = COINC_HOLD_W'(cycles);
    model.hold = cycles;
  endtask

  task automatic expect_eq(string what, longint got, longint expected);
    if (got != expected) begin
      $error("%s = %0d, expected %0d", what, got, expected);
      errors++;
    end
  endtask

  function automatic longint total_of(int half, int pixel);
    return longint'(reject[pixel/PPP][half][pixel%PPP]);
  endfunction

  function automatic int pushes_of(int half, int pixel);
    return pushed_pixel[half][pixel];
  endfunction

  task automatic expect_pushed(int half, int pixels[], int count);
    foreach (pixels[k]) begin
      expect_eq($sformatf("pushes of half %0d pixel %0d", half, pixels[k]), pushes_of(
                half, pixels[k]), count);
    end
  endtask

  task automatic expect_rejected(int half, int pixels[], int count);
    foreach (pixels[k]) begin
      expect_eq($sformatf("reject total of half %0d pixel %0d", half, pixels[k]), total_of(
                half, pixels[k]), count);
    end
  endtask

  // every admitted event pushed or counted once, nothing else
  task automatic closing_checks();
    int owed_left;
    foreach (model.all_events[k]) begin
      coinc_event entry;
      entry = model.all_events[k];
      if (entry.cleared) continue;
      if (model.must_leave(entry) && !entry.pushed) begin
        $error("pixel %0d event of cycle %0d never pushed", entry.pixel, entry.cycle);
        errors++;
      end
      if (entry.admitted && entry.filtered && !model.is_final(entry) && !entry.rejected) begin
        $error("pixel %0d event of cycle %0d neither pushed nor rejected", entry.pixel,
               entry.cycle);
        errors++;
      end
      if (entry.outside && entry.rejected) begin
        $error("pixel %0d event of cycle %0d outside the coarse range was rejected", entry.pixel,
               entry.cycle);
        errors++;
      end
      if (!entry.admitted && (entry.pushed || entry.rejected)) begin
        $error("pixel %0d event of cycle %0d was not admitted but pushed or counted", entry.pixel,
               entry.cycle);
        errors++;
      end
    end
    owed_left = 0;
    foreach (model.owed[port]) begin
      foreach (model.owed[port][k]) owed_left += int'(model.owed[port][k].owed);
      owed_left += model.stage[port].size();
    end
    expect_eq("rejects not yet seen", model.rejects_left, 0);
    expect_eq("losses not yet seen", model.losses_left, 0);
    expect_eq("events still owed", owed_left, 0);
    expect_eq("pushes", pushes_seen, model.n_pushed);
    expect_eq("reject decrements", decs_seen, model.n_rejects);
    expect_eq("losses", losses_seen, model.n_lost);
  endtask

  `include "tb_coinc_tests.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("test=%s", test_name));
    model        = new(NPIX, NP);
    rst_n        = 1'b0;
    coinc_en     = '0;
    coinc_min    = '{default: 2'd1};
    coinc_window = '0;
    coarse_bins  = '{default: COARSE_BINS_W'(COARSE_BINS_MAX)};
    coarse_width = '{default: 2'd3};
    cal          = '0;
    hold         = COINC_HOLD_W'(COINC_HOLD_MIN);
    ev_valid     = '0;
    ev           = '0;
    usable       = '0;
    deliver      = '0;
    retire       = 1'b0;
    retire_tag   = '0;
    retire_half  = 1'b0;
    pass_start   = 1'b0;
    pass_half    = 1'b0;
    fifo_full    = '0;
    foreach (full_left[port]) full_left[port] = 0;
    foreach (live[tag]) begin
      live[tag]       = 1'b0;
      tag_half[tag]   = 1'b0;
      tag_parity[tag] = 1'b0;
      tag_shot[tag]   = -1;
    end
    reset_from = 0;
    reset_to   = 5;
    repeat (6) @(negedge clk);
    checking = 1'b1;
    idle(3);

    case (test_name)
      "adjacent":        test_adjacent();
      "boundary":        test_boundary();
      "back_to_back":    test_back_to_back();
      "window_edge":     test_window_edge();
      "hold_edge":       test_hold_edge();
      "hold_edge_mixed": test_hold_edge_mixed();
      "minimum":         test_minimum();
      "row_end":         test_row_end();
      "burst":           test_burst();
      "retire":          test_retire();
      "tag_reuse":       test_tag_reuse();
      "saturate":        test_saturate();
      "pass_start":      test_pass_start();
      "unfiltered":      test_unfiltered();
      "mixed":           test_mixed();
      "reset":           test_reset();
      "partner_only":    test_partner_only();
      "loss":            test_loss();
      "late_burst":      test_late_burst();
      "coarse_range":    test_coarse_range();
      "paced_mixed":     test_paced_mixed();
      "random":          test_random(1'b0, 1'b0);
      "random_bp":       test_random(1'b1, 1'b0);
      "random_il":       test_random(1'b1, 1'b1);
      default:           $fatal(1, "no test selected, +test=NAME expected");
    endcase

    settle();
    closing_checks();
    $display(
        "%0d events, %0d filtered, %0d partner only, %0d coincident, %0d outside the range, %0d rejects (%0d at a retire), %0d pushes, %0d lost",
        model.n_arrived, model.n_filtered, model.n_partner_only, model.n_coincident,
        model.n_outside, model.n_rejects, model.n_retire_rejects, model.n_pushed, model.n_lost);
    begin
      int peak;
      peak = 0;
      foreach (stage_peak[port]) peak = (stage_peak[port] > peak) ? stage_peak[port] : peak;
      $display("largest output stage level %0d", peak);
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
