// =============================================================================
// tb_event_rx.sv : receiver link checks, lock and PRBS against the spec
// =============================================================================

module tb_event_rx;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

  localparam int PORT = 2;
  localparam int WATCHDOG = 200000;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     valid;
  logic                     seg;
  logic       [ HALF_W-1:0] data;
  logic                     parity;
  glb_cfg_t                 glb_cfg;
  logic                     stats_clear;
  logic       [        1:0] err_parities;
  logic                     rx_valid;
  event_t                   rx_event;
  logic                     port_down;
  logic                     link_err;
  logic       [PIXEL_W-1:0] link_err_pixel;
  logic       [       31:0] cnt_single;
  logic       [       31:0] cnt_multi;
  logic       [       31:0] cnt_slip;
  logic       [       31:0] cnt_down;
  logic       [       31:0] cnt_prbs_single;
  logic       [       31:0] cnt_prbs_multi;
  logic                     err_valid;
  err_event_t               err;
  logic       [        1:0] err_lost;

  always #1 clk = ~clk;

  mlh_event_rx #(
    .PORT        (PORT),
    .PIX_PER_PORT(16)
  ) dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_valid          (valid),
    .i_seg            (seg),
    .i_data           (data),
    .i_parity         (parity),
    .i_glb_cfg        (glb_cfg),
    .i_stats_clear    (stats_clear),
    .i_err_parities   (err_parities),
    .o_valid          (rx_valid),
    .o_event          (rx_event),
    .o_port_down      (port_down),
    .o_link_err       (link_err),
    .o_link_err_pixel (link_err_pixel),
    .o_cnt_single     (cnt_single),
    .o_cnt_multi      (cnt_multi),
    .o_cnt_slip       (cnt_slip),
    .o_cnt_down       (cnt_down),
    .o_cnt_prbs_single(cnt_prbs_single),
    .o_cnt_prbs_multi (cnt_prbs_multi),
    .o_err_valid      (err_valid),
    .o_err            (err),
    .o_err_lost       (err_lost)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int                       errors = 0;
  int                       checks = 0;
  string                    test_name;
  event_t                   expected        [$];
  int                       forwarded = 0;
  int                       link_pulses = 0;
  logic       [PIXEL_W-1:0] link_pixels     [$];
  err_event_t               err_seen        [$];
  int                       cycles = 0;
  bit                       ignore_forward = 1'b0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycles);
      $finish;
    end
    if (rst_n && rx_valid && !ignore_forward) begin
      forwarded++;
      if (expected.size() == 0) begin
        $error("unexpected event %h", rx_event);
        errors++;
      end else begin
        event_t exp_event;
        exp_event = expected.pop_front();
        if (rx_event !== exp_event) begin
          $error("event %h, expected %h", rx_event, exp_event);
          errors++;
        end
      end
    end
    if (rst_n && link_err) begin
      link_pulses++;
      link_pixels.push_back(link_err_pixel);
    end
    if (rst_n && err_valid) err_seen.push_back(err);
  end

  // ---------------------------------------------------------------------------
  // Error event model, one place a parity
  // ---------------------------------------------------------------------------
  // A change of o_port_down between two cycles is a change in the earlier one,
  // reported to the parities driven in that cycle.
  bit         m_valid     [2];
  bit         m_relock    [2];
  bit         prev_down;
  logic [1:0] prev_parities;
  int         m_lost      [2];
  int         m_events    [2];

  always @(posedge clk) begin
    bit         lost_now[2];
    int         present;
    err_event_t exp_err;
    if (!rst_n) begin
      m_valid       = '{default: 1'b0};
      prev_down     = 1'b0;
      prev_parities = err_parities;
    end else begin
      // event presented in the previous cycle leaves
      present = m_valid[0] ? 0 : 1;
      if (m_valid[present]) m_valid[present] = 1'b0;

      // change of the previous cycle
      lost_now = '{default: 1'b0};
      if (port_down != prev_down) begin
        for (int p = 0; p < 2; p++) begin
          if (prev_parities[p]) begin
            if (m_valid[p]) begin
              lost_now[p] = 1'b1;
              m_lost[p]++;
            end else begin
              m_valid[p]  = 1'b1;
              m_relock[p] = !port_down;
              m_events[p]++;
            end
          end
        end
      end

      // this cycle's outputs
      checks++;
      present = m_valid[0] ? 0 : 1;
      if (err_valid !== (m_valid[0] || m_valid[1])) begin
        $error("error valid %b, model %b", err_valid, m_valid[0] || m_valid[1]);
        errors++;
      end else if (err_valid) begin
        exp_err        = '0;
        exp_err.source = ERR_SRC_RX;
        exp_err.code   = m_relock[present] ? 8'd2 : 8'd1;
        exp_err.parity = 1'(present);
        exp_err.unit   = 8'(PORT);
        if (err !== exp_err) begin
          $error("error event %h, model %h", err, exp_err);
          errors++;
        end
      end
      if (err_lost !== {lost_now[1], lost_now[0]}) begin
        $error("lost %b, model %b%b", err_lost, lost_now[1], lost_now[0]);
        errors++;
      end
      prev_down     = port_down;
      prev_parities = err_parities;
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers, on the falling edge to keep clear of the sampling edge
  // ---------------------------------------------------------------------------
  task automatic drive_half(input logic s, input logic [HALF_W-1:0] d, input logic bad);
    valid  = 1'b1;
    seg    = s;
    data   = d;
    parity = (^d) ^ bad;
    @(negedge clk);
    valid = 1'b0;
  endtask

  task automatic idle(input int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic event_t make_event(input int pixel);
    event_t ev;
    ev       = event_t'($urandom);
    ev.pixel = PIXEL_W'(pixel);
    return ev;
  endfunction

  function automatic int own_pixel();
    return PORT * 16 + $urandom_range(0, 15);
  endfunction

  // one event, optional bad halves, gap idle cycles between them
  task automatic send_event(input event_t ev, input logic bad_upper, input logic bad_lower,
                            input int gap);
    drive_half(1'b0, ev[31:16], bad_upper);
    idle(gap);
    drive_half(1'b1, ev[15:0], bad_lower);
  endtask

  typedef struct {
    int single;
    int multi;
    int slip;
    int down;
    int prbs_single;
    int prbs_multi;
    int fwd;
    int link;
  } counts_t;

  counts_t base;

  task automatic snapshot();
    idle(6);
    base.single      = cnt_single;
    base.multi       = cnt_multi;
    base.slip        = cnt_slip;
    base.down        = cnt_down;
    base.prbs_single = cnt_prbs_single;
    base.prbs_multi  = cnt_prbs_multi;
    base.fwd         = forwarded;
    base.link        = link_pulses;
  endtask

  task automatic expect_delta(input string name, input int single, input int multi, input int slip,
                              input int fwd, input int link);
    idle(6);
    checks++;
    if (cnt_single - base.single != single || cnt_multi - base.multi != multi
        || cnt_slip - base.slip != slip || forwarded - base.fwd != fwd
        || link_pulses - base.link != link) begin
      $error("%s: single %0d/%0d multi %0d/%0d slip %0d/%0d forwarded %0d/%0d link %0d/%0d", name,
             cnt_single - base.single, single, cnt_multi - base.multi, multi, cnt_slip - base.slip,
             slip, forwarded - base.fwd, fwd, link_pulses - base.link, link);
      errors++;
    end
    if (expected.size() != 0) begin
      $error("%s: %0d expected events not forwarded", name, expected.size());
      errors++;
      expected.delete();
    end
  endtask

  task automatic expect_link_pixel(input string name, input int pixel);
    if (link_pixels.size() == 0 || link_pixels[$] != PIXEL_W'(pixel)) begin
      $error("%s: link error pixel missing or wrong, expected %0d", name, pixel);
      errors++;
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    idle(2);
  endtask

  // ---------------------------------------------------------------------------
  // Segment and parity cases, each fault once in one class
  // ---------------------------------------------------------------------------
  task automatic run_segment_cases();
    event_t a, b, c;
    glb_cfg.link_err_limit = 8'd0;

    for (int rep = 0; rep < 4; rep++) begin
      // clean event with and without a gap
      a = make_event(own_pixel());
      snapshot();
      expected.push_back(a);
      send_event(a, 1'b0, 1'b0, rep);
      expect_delta("clean", 0, 0, 0, 1, 0);

      // parity error on the upper half, lower dropped silently
      a = make_event(own_pixel());
      snapshot();
      send_event(a, 1'b1, 1'b0, rep);
      expect_delta("bad upper", 1, 0, 0, 0, 0);

      // parity error on the lower half, pixel known
      a = make_event(own_pixel());
      snapshot();
      send_event(a, 1'b0, 1'b1, rep);
      expect_delta("bad lower", 1, 0, 0, 0, 1);
      expect_link_pixel("bad lower", a.pixel);

      // both halves bad: the partner is dropped with no second count
      a = make_event(own_pixel());
      snapshot();
      send_event(a, 1'b1, 1'b1, rep);
      expect_delta("both bad", 1, 0, 0, 0, 0);

      // lost lower half: the next event still arrives
      a = make_event(own_pixel());
      b = make_event(own_pixel());
      snapshot();
      drive_half(1'b0, a[31:16], 1'b0);
      idle(rep);
      expected.push_back(b);
      send_event(b, 1'b0, 1'b0, rep);
      expect_delta("lost lower", 0, 0, 1, 1, 1);
      expect_link_pixel("lost lower", a.pixel);

      // lost upper half
      a = make_event(own_pixel());
      b = make_event(own_pixel());
      snapshot();
      drive_half(1'b1, a[15:0], 1'b0);
      idle(rep);
      expected.push_back(b);
      send_event(b, 1'b0, 1'b0, rep);
      expect_delta("lost upper", 0, 0, 1, 1, 0);

      // bad lower half that stands alone: parity only
      a = make_event(own_pixel());
      snapshot();
      drive_half(1'b1, a[15:0], 1'b1);
      expect_delta("bad lone lower", 1, 0, 0, 0, 0);

      // bad upper half while an upper half is held: parity only
      a = make_event(own_pixel());
      b = make_event(own_pixel());
      c = make_event(own_pixel());
      snapshot();
      drive_half(1'b0, a[31:16], 1'b0);
      drive_half(1'b0, b[31:16], 1'b1);
      drive_half(1'b1, b[15:0], 1'b0);
      expected.push_back(c);
      send_event(c, 1'b0, 1'b0, 0);
      expect_delta("bad upper after upper", 1, 0, 0, 1, 1);
      expect_link_pixel("bad upper after upper", a.pixel);

      // pixel of another port
      a = make_event(((PORT + 1 + rep) % 8) * 16 + rep);
      snapshot();
      send_event(a, 1'b0, 1'b0, rep);
      expect_delta("foreign pixel", 0, 1, 0, 0, 0);
    end

    // back to back at one half a cycle
    snapshot();
    for (int i = 0; i < 200; i++) begin
      a = make_event(own_pixel());
      expected.push_back(a);
      send_event(a, 1'b0, 1'b0, 0);
    end
    expect_delta("back to back", 0, 0, 0, 200, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Port down and relock with programmed counts
  // ---------------------------------------------------------------------------
  task automatic link_error(input logic on_lower);
    event_t ev;
    ev = make_event(own_pixel());
    send_event(ev, !on_lower, on_lower, 0);
  endtask

  task automatic good_event(input logic fwd);
    event_t ev;
    ev = make_event(own_pixel());
    if (fwd) expected.push_back(ev);
    send_event(ev, 1'b0, 1'b0, 0);
  endtask

  task automatic run_down_cases(input logic on_lower, input int limit, input int recover);
    int down0;
    int events0;
    glb_cfg.link_err_limit = 8'(limit);
    glb_cfg.link_recover   = 8'(recover);
    down0                  = cnt_down;
    events0                = err_seen.size();

    // a good event clears the error run
    for (int i = 0; i < limit - 1; i++) link_error(on_lower);
    good_event(1'b1);
    idle(4);
    if (port_down) begin
      $error("port down before the limit");
      errors++;
    end

    // limit errors in a row take the port down
    for (int i = 0; i < limit - 1; i++) link_error(on_lower);
    idle(4);
    if (port_down) begin
      $error("port down one error early");
      errors++;
    end
    link_error(on_lower);
    idle(4);
    if (!port_down) begin
      $error("port not down after %0d errors", limit);
      errors++;
    end

    // while down nothing is forwarded, and an error restarts the good run
    for (int i = 0; i < recover - 1; i++) good_event(1'b0);
    link_error(!on_lower);
    for (int i = 0; i < recover - 1; i++) good_event(1'b0);
    idle(4);
    if (!port_down) begin
      $error("port relocked early");
      errors++;
    end
    good_event(1'b0);
    idle(4);
    if (port_down) begin
      $error("port not relocked after %0d good events", recover);
      errors++;
    end
    good_event(1'b1);
    idle(6);

    checks++;
    if (cnt_down - down0 != 1) begin
      $error("port-down count %0d, expected 1", cnt_down - down0);
      errors++;
    end
    if (err_seen.size() - events0 != 2) begin
      $error("error events %0d, expected 2", err_seen.size() - events0);
      errors++;
    end else begin
      if (err_seen[events0].code != 8'd1 || err_seen[events0+1].code != 8'd2
          || err_seen[events0].unit != 8'(PORT) || err_seen[events0].source != ERR_SRC_RX) begin
        $error("error event codes %0d %0d", err_seen[events0].code, err_seen[events0+1].code);
        errors++;
      end
    end
    if (expected.size() != 0) begin
      $error("%0d expected events not forwarded", expected.size());
      errors++;
      expected.delete();
    end
  endtask

  // ---------------------------------------------------------------------------
  // PRBS15 reference, bit-serial
  // ---------------------------------------------------------------------------
  logic [14:0] prbs_state;

  function automatic logic [HALF_W-1:0] prbs_word();
    logic [HALF_W-1:0] word;
    logic              bit_out;
    for (int i = 0; i < HALF_W; i++) begin
      // state[14] is s[n-15] and state[13] is s[n-14]
      bit_out    = prbs_state[14] ^ prbs_state[13];
      prbs_state = {prbs_state[13:0], bit_out};
      word[15-i] = bit_out;
    end
    return word;
  endfunction

  task automatic run_prbs_cases();
    int                exp_single = 0;
    int                exp_multi = 0;
    int                single0;
    int                multi0;
    logic [HALF_W-1:0] word;
    logic [      16:0] flip;
    int                nbits;

    glb_cfg.link_err_limit = 8'd0;
    glb_cfg.prbs_mode      = 1'b1;
    idle(4);
    single0    = cnt_prbs_single;
    multi0     = cnt_prbs_multi;
    prbs_state = 15'($urandom_range(1, 32767));
    repeat ($urandom_range(0, 40)) void'(prbs_word());

    for (int k = 0; k < 3000; k++) begin
      word = prbs_word();
      flip = '0;
      // the seed word stays clean, so the errors land on compared words
      if (k > 2 && k < 2900 && $urandom_range(0, 19) == 0) begin
        nbits = ($urandom_range(0, 1) == 0) ? 1 : $urandom_range(2, 6);
        while ($countones(flip) < nbits) flip[$urandom_range(0, 16)] = 1'b1;
        if (nbits == 1) exp_single++;
        else exp_multi++;
      end
      valid  = 1'b1;
      seg    = k[0];
      data   = word ^ flip[16:1];
      parity = (^word) ^ flip[0];
      @(negedge clk);
      valid = 1'b0;
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
    end

    idle(6);
    $display("random phase: single %0d/%0d multi %0d/%0d", cnt_prbs_single - single0, exp_single,
             cnt_prbs_multi - multi0, exp_multi);

    // four errored words in a row drop the sync, and the next word reseeds
    for (int k = 0; k < 4; k++) begin
      word = prbs_word();
      drive_half(1'b0, word ^ 16'h0101, 1'b0);  // two data bits, parity kept
      exp_multi++;
    end
    prbs_state = 15'($urandom_range(1, 32767));
    for (int k = 0; k < 200; k++) begin
      word = prbs_word();
      flip = '0;
      if (k == 50) begin
        flip[3] = 1'b1;
        exp_single++;
      end
      // parity stays that of the clean word, so the flip is the only difference
      drive_half(k[0], word ^ flip[16:1], ^flip);
    end
    idle(6);

    // an errored seed word after a mode change: the local generator runs from
    // the bad seed until four errored words drop the sync
    begin
      logic [      14:0] true_state;
      logic [      14:0] bad_state;
      logic [HALF_W-1:0] seed;
      logic [HALF_W-1:0] model_word;
      int                differ;
      glb_cfg.prbs_mode = 1'b0;
      idle(3);
      glb_cfg.prbs_mode = 1'b1;
      idle(3);
      seed = prbs_word() ^ (16'h1 << $urandom_range(0, 15));
      drive_half(1'b0, seed, ^seed ^ 1'b0);
      true_state = prbs_state;
      bad_state  = seed[14:0];
      for (int k = 0; k < 4; k++) begin
        prbs_state = bad_state;
        model_word = prbs_word();
        bad_state  = prbs_state;
        prbs_state = true_state;
        word       = prbs_word();
        true_state = prbs_state;
        differ     = $countones(word ^ model_word) + ((^word) != (^model_word));
        if (differ == 1) exp_single++;
        else exp_multi++;
        drive_half(k[0], word, 1'b0);
      end
      for (int k = 0; k < 100; k++) drive_half(k[0], prbs_word(), 1'b0);
    end
    idle(6);

    // port down and relock in PRBS mode: three errored words, then two good
    begin
      int down0;
      int events0;
      down0                  = cnt_down;
      events0                = err_seen.size();
      glb_cfg.link_err_limit = 8'd3;
      glb_cfg.link_recover   = 8'd2;
      for (int k = 0; k < 3; k++) begin
        drive_half(1'b0, prbs_word() ^ 16'h8000, 1'b1);
        exp_single++;
      end
      idle(4);
      if (!port_down) begin
        $error("port not down after three errored PRBS words");
        errors++;
      end
      drive_half(1'b0, prbs_word(), 1'b0);
      idle(4);
      if (!port_down) begin
        $error("port relocked after one good PRBS word");
        errors++;
      end
      drive_half(1'b0, prbs_word(), 1'b0);
      idle(4);
      if (port_down || cnt_down - down0 != 1 || err_seen.size() - events0 != 2) begin
        $error("PRBS relock: down %b count %0d events %0d", port_down, cnt_down - down0,
               err_seen.size() - events0);
        errors++;
      end
      glb_cfg.link_err_limit = 8'd0;
    end
    idle(6);


    checks++;
    if (cnt_prbs_single - single0 != exp_single || cnt_prbs_multi - multi0 != exp_multi) begin
      $error("PRBS single %0d/%0d multi %0d/%0d", cnt_prbs_single - single0, exp_single,
             cnt_prbs_multi - multi0, exp_multi);
      errors++;
    end
    if (cnt_single != cnt_prbs_single || cnt_multi != cnt_prbs_multi) begin
      $error("class counters %0d %0d differ from PRBS counters", cnt_single, cnt_multi);
      errors++;
    end
    if (forwarded != 0) begin
      $error("%0d events forwarded in PRBS mode", forwarded);
      errors++;
    end
    $display("PRBS: %0d single-bit and %0d multi-bit word errors", exp_single, exp_multi);
  endtask

  // ---------------------------------------------------------------------------
  // Down and relock with two live parities
  // ---------------------------------------------------------------------------
  task automatic expect_events(input string name, input int first, input int n,
                               input int codes[$], input int parities[$]);
    checks++;
    if (err_seen.size() - first != n) begin
      $error("%s: %0d error events, expected %0d", name, err_seen.size() - first, n);
      errors++;
      return;
    end
    for (int i = 0; i < n; i++) begin
      if (err_seen[first+i].code != 8'(codes[i]) || err_seen[first+i].parity != 1'(parities[i]))
      begin
        $error("%s: event %0d code %0d parity %0d, expected %0d %0d", name, i,
               err_seen[first+i].code, err_seen[first+i].parity, codes[i], parities[i]);
        errors++;
      end
    end
  endtask

  task automatic run_parity_cases();
    int first;
    event_t a, b;

    // both parities at the down and at the relock
    glb_cfg.link_err_limit = 8'd2;
    glb_cfg.link_recover   = 8'd2;
    err_parities           = 2'b11;
    first                  = err_seen.size();
    link_error(1'b0);
    link_error(1'b1);
    idle(2);
    good_event(1'b0);
    good_event(1'b0);
    idle(3);
    err_parities = 2'b01;
    good_event(1'b1);
    idle(6);
    expect_events("both parities", first, 4, '{1, 1, 2, 2}, '{0, 1, 0, 1});

    // parity change between the down and the relock
    for (int i = 0; i < 4; i++) begin
      logic [1:0] at_down;
      logic [1:0] at_relock;
      int         codes[$];
      int         parities[$];
      at_down   = (i == 0) ? 2'b01 : (i == 1) ? 2'b10 : (i == 2) ? 2'b11 : 2'b01;
      at_relock = (i == 0) ? 2'b10 : (i == 1) ? 2'b11 : (i == 2) ? 2'b01 : 2'b11;
      first        = err_seen.size();
      err_parities = at_down;
      link_error(1'b1);
      link_error(1'b0);
      idle(3);
      err_parities = at_relock;
      good_event(1'b0);
      good_event(1'b0);
      idle(3);
      err_parities = 2'b01;
      good_event(1'b1);
      idle(6);
      for (int p = 0; p < 2; p++) begin
        if (at_down[p]) begin
          codes.push_back(1);
          parities.push_back(p);
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (at_relock[p]) begin
          codes.push_back(2);
          parities.push_back(p);
        end
      end
      expect_events($sformatf("parity change %0d", i), first, codes.size(), codes, parities);
    end

    // down and relock in consecutive cycles: a slip on a held upper half,
    // then its lower half, so the parity 1 copy of the down still waits
    glb_cfg.link_err_limit = 8'd1;
    glb_cfg.link_recover   = 8'd1;
    err_parities           = 2'b11;
    first                  = err_seen.size();
    a                      = make_event(own_pixel());
    b                      = make_event(own_pixel());
    drive_half(1'b0, a[31:16], 1'b0);
    drive_half(1'b0, b[31:16], 1'b0);
    drive_half(1'b1, b[15:0], 1'b0);
    idle(6);
    expect_events("changes back to back", first, 3, '{1, 2, 1}, '{0, 0, 1});
    if (m_lost[1] != 1) begin
      $error("back to back: %0d parity 1 events lost, expected 1", m_lost[1]);
      errors++;
    end

    // PRBS words at limits of 1 change the port every cycle
    glb_cfg.prbs_mode = 1'b1;
    idle(4);
    prbs_state = 15'($urandom_range(1, 32767));
    for (int k = 0; k < 600; k++) begin
      logic [HALF_W-1:0] word;
      word         = prbs_word();
      err_parities = 2'($urandom_range(1, 3));
      drive_half(k[0], word ^ (($urandom_range(0, 2) == 0 && k > 4) ? 16'h0010 : 16'h0), 1'b0);
      if ($urandom_range(0, 5) == 0) idle($urandom_range(1, 2));
    end
    glb_cfg.prbs_mode      = 1'b0;
    glb_cfg.link_err_limit = 8'd0;
    idle(8);

    // random link traffic with random parities and limits, events not checked
    ignore_forward = 1'b1;
    for (int k = 0; k < 400; k++) begin
      event_t ev;
      ev                     = make_event(own_pixel());
      glb_cfg.link_err_limit = 8'($urandom_range(1, 3));
      glb_cfg.link_recover   = 8'($urandom_range(0, 2));
      err_parities           = 2'($urandom_range(1, 3));
      case ($urandom_range(0, 4))
        0: link_error(1'($urandom_range(0, 1)));
        1: drive_half(1'b0, ev[31:16], 1'b0);
        2: drive_half(1'b1, ev[15:0], 1'b0);
        default: send_event(ev, 1'b0, 1'b0, 0);
      endcase
      if ($urandom_range(0, 3) == 0) idle(1);
    end
    glb_cfg.link_err_limit = 8'd0;
    idle(8);
    ignore_forward = 1'b0;
    expected.delete();
    $display("parities: %0d/%0d events, %0d/%0d lost (parity 0/1)", m_events[0], m_events[1],
             m_lost[0], m_lost[1]);
    if (m_lost[1] < 2 || m_events[1] < 10) begin
      $error("parity cases lost too few events to exercise the places");
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic, and an event in the first cycle after it
  // ---------------------------------------------------------------------------
  task automatic run_reset_cases();
    event_t a, b;
    glb_cfg.link_err_limit = 8'd2;
    glb_cfg.link_recover   = 8'd3;

    // port down, some counts, and an upper half held when reset comes
    link_error(1'b0);
    link_error(1'b1);
    drive_half(1'b0, 16'hFFFF, 1'b0);
    idle(4);
    if (!port_down || cnt_single != 2) begin
      $error("setup: down %b single %0d", port_down, cnt_single);
      errors++;
    end
    a = make_event(own_pixel());
    drive_half(1'b0, a[31:16], 1'b0);
    rst_n = 1'b0;
    drive_half(1'b1, a[15:0], 1'b0);
    idle(2);

    // halves on the port while in reset are ignored
    b      = make_event(own_pixel());
    valid  = 1'b1;
    seg    = 1'b0;
    data   = b[31:16];
    parity = ^b[31:16];
    @(negedge clk);
    rst_n = 1'b1;
    valid = 1'b0;
    @(negedge clk);
    checks++;
    if (port_down || rx_valid || cnt_single != 0 || cnt_slip != 0 || cnt_down != 0) begin
      $error("after reset: down %b valid %b single %0d slip %0d down %0d", port_down, rx_valid,
             cnt_single, cnt_slip, cnt_down);
      errors++;
    end

    // first cycle after reset: a full event with no gap
    snapshot();
    a = make_event(own_pixel());
    expected.push_back(a);
    send_event(a, 1'b0, 1'b0, 0);
    expect_delta("after reset", 0, 0, 0, 1, 0);

    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    a     = make_event(own_pixel());
    expected.push_back(a);
    drive_half(1'b0, a[31:16], 1'b0);
    drive_half(1'b1, a[15:0], 1'b0);
    idle(6);
    checks++;
    if (forwarded != base.fwd + 2 || cnt_slip != 0 || cnt_single != 0) begin
      $error("event right after reset: forwarded %0d slip %0d", forwarded - base.fwd, cnt_slip);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n       = 1'b0;
    valid       = 1'b0;
    seg         = 1'b0;
    data        = '0;
    parity      = 1'b0;
    glb_cfg     = '0;
    stats_clear = 1'b0;
    err_parities = 2'b01;
    reset_dut();

    void'($value$plusargs("test=%s", test_name));
    case (test_name)
      "segment": run_segment_cases();
      "down": begin
        run_down_cases(1'b0, 3, 4);
        run_down_cases(1'b1, 3, 4);
        run_down_cases(1'b0, 1, 1);
        run_down_cases(1'b1, 5, 2);
      end
      "reset": run_reset_cases();
      "prbs": run_prbs_cases();
      "parities": run_parity_cases();
      default: begin
        $error("no case selected, +test=segment, down, reset, prbs or parities expected");
        errors++;
      end
    endcase

    idle(10);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
