// =============================================================================
// tb_range.sv : range estimator against an arithmetic model of its spec
// =============================================================================

module tb_range;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

  localparam int NUM_ECHOES = 4;
  localparam int LATENCY = 26;
  localparam int WATCHDOG = 200000;
  localparam int PIX_PER_BANK = 16;
  localparam int STUCK_LIMIT = 4000;
  localparam int RATE_CYCLES = 2000;

  logic                                     clk = 1'b0;
  logic                                     rst_n;
  row_cfg_t [1:0]                           row_cfg;
  logic [1:0][WALK_ENTRIES-1:0][WALK_W-1:0] walk;
  logic [NUM_BANKS-1:0]                     in_valid;
  echo_meas_t [NUM_BANKS-1:0]               in_meas;
  logic [NUM_BANKS-1:0]                     in_ready;
  logic                                     out_valid;
  range_out_t                               out_echo;
  logic                                     out_ready;
  logic                                     stats_clear;
  logic [31:0]                              stat_echoes;

  always #1 clk = ~clk;

  mlh_range #(
    .NUM_ECHOES(NUM_ECHOES)
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_row_cfg     (row_cfg),
    .i_walk        (walk),
    .i_valid       (in_valid),
    .i_meas        (in_meas),
    .o_ready       (in_ready),
    .o_valid       (out_valid),
    .o_echo        (out_echo),
    .i_ready       (out_ready),
    .i_stats_clear (stats_clear),
    .o_stat_echoes (stat_echoes)
  );

  // ---------------------------------------------------------------------------
  // Reference model, from the range estimator section of the specification
  // ---------------------------------------------------------------------------
  int fallbacks  = 0;   // parabola mode that used the centroid
  int parabolas  = 0;
  int clamps     = 0;
  int range_sats = 0;
  int int_sats   = 0;

  function automatic longint isqrt_model(input longint x);
    longint low;
    longint high;
    longint mid;
    low  = 0;
    high = 64'd1 << 32;
    while (high - low > 1) begin
      mid = (low + high) / 2;
      if (mid * mid <= x) low = mid;
      else high = mid;
    end
    return low;
  endfunction

  function automatic range_out_t model(input echo_meas_t m, input int bank);
    range_out_t out;
    longint     y0;
    longint     y1;
    longint     y2;
    longint     curv;
    longint     num;
    longint     den;
    bit         negative;
    longint     off;
    longint     mean;
    longint     walk_entry;
    longint     base;
    longint     t;
    longint     range_mm;
    longint     intensity;
    longint     u;
    longint     root;
    longint     conf;
    longint     cen_num;
    bit         clamp;
    bit         rsat;
    bit         isat;

    out          = '0;
    out.pixel    = PIXEL_W'(8 * m.lpix + bank);
    out.window   = m.window;
    out.parity   = m.parity;
    out.pix_last = m.pix_last;
    out.found    = m.found;
    out.ambient  = m.ambient;
    out.flags    = m.flags;
    out.totals   = m.totals;
    out.retro    = m.retro;
    out.ghosts   = m.ghosts;
    if (!m.found) return out;

    // offset
    y0      = longint'(m.y_prev);
    y1      = longint'(m.y_peak);
    y2      = longint'(m.y_next);
    cen_num = longint'(m.cen_num);
    curv    = 2 * y1 - y0 - y2;
    if (row_cfg[m.parity].interp_parabola && curv > 0) begin
      num      = ((y2 >= y0) ? (y2 - y0) : (y0 - y2)) * 128;
      den      = curv;
      negative = (y2 < y0);
      parabolas++;
    end else begin
      if (row_cfg[m.parity].interp_parabola) fallbacks++;
      num      = ((cen_num >= 0) ? cen_num : -cen_num) * 256;
      den      = longint'(m.cen_den);
      negative = (cen_num < 0);
    end
    if (den == 0) begin
      off = 0;
    end else begin
      off = num / den;
      if (off > 128) off = 128;
      if (negative) off = -off;
    end

    // walk
    if (m.tot_count == 0) mean = 0;
    else begin
      mean = longint'(m.tot_sum) / longint'(m.tot_count);
      if (mean > 63) mean = 63;
    end
    walk_entry = longint'($signed(walk[m.parity][mean]));

    // time and range
    base  = longint'(m.peak_bin) * 256 + 128 + off;
    t     = longint'(m.win_start) * 256 + base * (longint'(1) << m.fine_width) - walk_entry * 16;
    clamp = (t < 0);
    if (clamp) begin
      t = 0;
      clamps++;
    end
    range_mm = (t * 613974 + (longint'(1) << 23)) >> 24;
    rsat     = range_mm > (1 << 19) - 1;
    if (rsat) begin
      range_mm = (1 << 19) - 1;
      range_sats++;
    end

    // intensity
    if (m.denom == 0) begin
      intensity = 0;
      isat      = 0;
    end else begin
      intensity = longint'(m.cen_den) / (4 * longint'(m.denom));
      isat      = intensity > 65535;
      if (isat) begin
        intensity = 65535;
        int_sats++;
      end
    end

    // confidence
    u    = (longint'(m.cen_den) + longint'(m.noise)) / 256;
    root = isqrt_model(u);
    if (root == 0) conf = 0;
    else begin
      conf = longint'(m.cen_den) / (16 * root);
      if (conf > 255) conf = 255;
    end

    out.echo.range_mm    = RANGE_W'(range_mm);
    out.echo.intensity   = INTENSITY_W'(intensity);
    out.echo.pulse_width = (m.width > 63) ? 6'd63 : m.width[5:0];
    out.echo.confidence  = CONF_W'(conf);
    out.echo.at_edge     = m.at_edge;
    out.echo.clamped     = clamp;
    out.echo.saturated   = rsat || isat;
    return out;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  // a filtered peak and its neighbours, mostly a maximum
  function automatic echo_meas_t random_meas(input int window, input int windows, input int pixel);
    echo_meas_t m;
    longint     scale;
    longint     peak;
    longint     prev;
    longint     next;
    m          = '0;
    m.lpix     = LPIX_W'(pixel % PIX_PER_BANK);
    m.window   = WIN_W'(window);
    m.parity   = 1'((pixel / PIX_PER_BANK) % 2);
    m.pix_last = (window == windows - 1);
    m.found    = ($urandom_range(0, 9) != 0);
    m.peak_bin = 6'($urandom);
    scale      = longint'(1) << $urandom_range(4, 36);
    peak       = longint'(rand64() % 64'(scale)) + 1;
    prev       = longint'(rand64() % 64'(peak + 1));
    next       = longint'(rand64() % 64'(peak + 1));
    case ($urandom_range(
      0, 7
    ))
      0: begin
        prev = peak;
        next = peak;
      end
      1: prev = -prev;
      2: next = peak + longint'($urandom_range(0, 100));
      default: ;
    endcase
    m.y_prev     = (FILT_W + 1)'(prev);
    m.y_peak     = (FILT_W + 1)'(peak);
    m.y_next     = (FILT_W + 1)'(next);
    m.cen_den    = CSUM_W'(rand64() >> $urandom_range(32, 63));
    m.cen_num    = CNUM_W'($signed(rand64()) >>> $urandom_range(28, 63));
    m.width      = 7'($urandom_range(0, 70));
    m.at_edge    = 1'($urandom);
    m.tot_count  = (BIN_W + 6)'($urandom_range(0, 4) == 0 ? 0 : $urandom_range(1, 5000));
    m.tot_sum    = TOTSUM_W'(longint'(m.tot_count) * $urandom_range(0, 63)
                             + $urandom_range(0, m.tot_count == 0 ? 0 : m.tot_count - 1));
    m.win_start  = STAMP_W'($urandom);
    m.fine_width = 2'($urandom);
    m.denom      = SHOTS_W'($urandom_range(0, 9) == 0 ? 0 : $urandom_range(1, 1024));
    m.noise      = CBIN_W'(rand64() >> $urandom_range(36, 63));
    m.ambient    = AMBIENT_W'($urandom);
    m.flags      = pix_flags_t'($urandom);
    m.totals     = pix_totals_t'({$urandom, $urandom});
    m.retro      = 1'($urandom);
    m.ghosts     = GHOST_CNT_W'($urandom_range(0, NUM_CANDS));
    return m;
  endfunction

  // per-lane send queues and expected results
  echo_meas_t send_q[NUM_BANKS][$];
  range_out_t expect_q[NUM_BANKS][$];
  int         order_q[$];
  longint     take_cycle_q[NUM_BANKS][$];

  longint cycle = 0;
  int     errors = 0;
  int     sent = 0;
  int     received = 0;
  int     found_out = 0;
  int     lost = 0;
  int     valid_percent = 70;
  int     ready_percent = 75;
  int     min_latency = 1 << 30;
  int     max_wait = 0;
  int     wait_count[NUM_BANKS];
  bit     hold_ready_low = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Formatter input, from the output stream section
  // ---------------------------------------------------------------------------
  // A two-place input buffer whose ready is the registered inverse of full,
  // one slot a bank, and records of two beats sent in pixel order on a stream
  // that alternates ready runs of 1 to 400 cycles with stalls of 1 to 300.
  // Header and trailer beats are left out.
  localparam int NUM_PIXELS = NUM_BANKS * PIX_PER_BANK;
  localparam int SLOT_EMPTY = 0;
  localparam int SLOT_OPEN = 1;
  localparam int SLOT_DONE = 2;

  bit         use_sink = 0;
  bit         drift = 0;
  int         lane_pause          [NUM_BANKS];
  range_out_t sink_in_q           [        $];
  bit         sink_ready = 1'b1;
  int         slot_state          [NUM_BANKS];
  int         slot_pixel          [NUM_BANKS];
  int         emit_pixel = 0;
  int         emit_beat = 0;
  int         records_sent = 0;
  bit         stream_ready = 1'b0;
  int         stream_left = 0;
  longint     last_move = 0;

  task automatic sink_step();
    range_out_t head;
    int         slot;
    if (out_valid && out_ready) begin
      sink_in_q.push_back(out_echo);
    end
    if (stream_left == 0) begin
      stream_ready = !stream_ready;
      stream_left  = stream_ready ? $urandom_range(1, 400) : $urandom_range(1, 300);
    end
    stream_left--;
    slot = emit_pixel % NUM_BANKS;
    if (stream_ready && (slot_state[slot] == SLOT_DONE) && (slot_pixel[slot] == emit_pixel)) begin
      emit_beat++;
      last_move = cycle;
      if (emit_beat == 2) begin
        slot_state[slot] = SLOT_EMPTY;
        emit_beat        = 0;
        emit_pixel       = (emit_pixel + 1) % NUM_PIXELS;
        records_sent++;
      end
    end
    if (sink_in_q.size() != 0) begin
      head = sink_in_q[0];
      slot = int'(head.pixel) % NUM_BANKS;
      if ((slot_state[slot] == SLOT_EMPTY)
          || ((slot_state[slot] == SLOT_OPEN) && (slot_pixel[slot] == int'(head.pixel)))) begin
        slot_state[slot] = head.pix_last ? SLOT_DONE : SLOT_OPEN;
        slot_pixel[slot] = int'(head.pixel);
        void'(sink_in_q.pop_front());
        last_move = cycle;
      end
    end
    sink_ready = (sink_in_q.size() < 2);
  endtask

  // drivers hold valid and data until taken, also through a reset, so that a
  // measurement waits at the first cycle after reset
  always @(posedge clk) begin
    if (in_valid !== '0 || rst_n) begin
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        if (in_valid[lane] && in_ready[lane]) begin
          void'(send_q[lane].pop_front());
          in_valid[lane] <= 1'b0;
        end
      end
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        logic keep;
        keep = in_valid[lane] && !in_ready[lane];
        if (lane_pause[lane] > 0) begin
          lane_pause[lane]--;
        end else if (!keep) begin
          // the item taken at this edge has already left the queue
          if (send_q[lane].size() > 0 && $urandom_range(1, 100) <= valid_percent) begin
            in_valid[lane] <= 1'b1;
            in_meas[lane]  <= send_q[lane][0];
            if (drift && ($urandom_range(1, 40) == 1)) begin
              lane_pause[lane] = $urandom_range(20, 250);
            end
          end
        end
      end
      if (use_sink) begin
        sink_step();
        out_ready <= sink_ready;
      end else begin
        out_ready <= !hold_ready_low && ($urandom_range(1, 100) <= ready_percent);
      end
    end
  end

  // Pixels whose last item was taken, by lane. A lane may be taken when every
  // lower lane has finished as many pixels and every higher lane one fewer, or
  // as many when the item starts a row.
  int done_count[NUM_BANKS];
  int held_cycles = 0;
  int max_spread = 0;
  bit allowed_q[NUM_BANKS] = '{default: 1'b1};

  function automatic bit order_allows(input int lane, input bit row_start);
    for (int other = 0; other < NUM_BANKS; other++) begin
      if ((other < lane) && (done_count[other] < done_count[lane])) return 1'b0;
      if ((other > lane) && (done_count[other] + (row_start ? 0 : 1) < done_count[lane])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // model at the handshake, order and fairness
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        if (in_valid[lane] && in_ready[lane]) begin
          expect_q[lane].push_back(model(in_meas[lane], lane));
          take_cycle_q[lane].push_back(cycle);
          order_q.push_back(lane);
          sent++;
        end
      end
      // a lane that the pixel order lets go sees at most seven grants to others
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        logic eligible;
        eligible = in_valid[lane] && allowed_q[lane];
        if (eligible && !in_ready[lane] && (|in_ready)) begin
          wait_count[lane]++;
          if (wait_count[lane] > max_wait) max_wait = wait_count[lane];
          if (wait_count[lane] > NUM_BANKS - 1) begin
            $error("lane %0d passed over %0d times", lane, wait_count[lane]);
            errors++;
          end
        end else if (!eligible || in_ready[lane]) begin
          wait_count[lane] = 0;
        end
      end

      // taking order, and the order decision for the next cycle
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        if (in_valid[lane] && in_ready[lane] && !order_allows(lane, in_meas[lane].lpix == '0)) begin
          $error("lane %0d pixel %0d taken with pixels finished %p", lane,
                 8 * in_meas[lane].lpix + lane, done_count);
          errors++;
        end
      end
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        allowed_q[lane] = order_allows(lane, !in_valid[lane] || (in_meas[lane].lpix == '0)) &&
          !(in_valid[lane] && in_ready[lane] && in_meas[lane].pix_last);
      end
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        if (in_valid[lane] && in_ready[lane] && in_meas[lane].pix_last) done_count[lane]++;
        if (in_valid[lane] && !allowed_q[lane]) held_cycles++;
      end
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        for (int other = 0; other < NUM_BANKS; other++) begin
          if (done_count[lane] - done_count[other] > max_spread) begin
            max_spread = done_count[lane] - done_count[other];
          end
        end
      end
      if ($countones(in_ready) > 1 || (in_ready & ~in_valid) != 0) begin
        $error("ready %b with valid %b", in_ready, in_valid);
        errors++;
      end
    end
  end

  // nothing moves while in reset
  int reset_edges = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges++;
      if (in_ready !== '0) begin
        $error("ready %b in reset", in_ready);
        errors++;
      end
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        wait_count[lane] = 0;
        done_count[lane] = 0;
        allowed_q[lane]  = 1'b1;
      end
      if (reset_edges > 1 && out_valid !== 1'b0) begin
        $error("output valid in reset");
        errors++;
      end
    end else begin
      reset_edges = 0;
    end
  end

  // Output order contract: no item of a pixel already done in the row, and
  // none of pixel p + 8 or later before the last item of pixel p.
  bit [NUM_PIXELS-1:0] out_done = '0;
  int                  order_errors = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_done = '0;
    end else if (out_valid && out_ready) begin
      int pixel;
      pixel = int'(out_echo.pixel);
      for (int low = 0; low < NUM_PIXELS; low++) begin
        if ((out_done[low] && (low == pixel)) || (!out_done[low] && (low + NUM_BANKS <= pixel))) begin
          if (order_errors < 5) begin
            $error("item of pixel %0d window %0d leaves before pixel %0d is done", pixel,
                   out_echo.window, low);
          end
          order_errors++;
          errors++;
          break;
        end
      end
      if (out_echo.pix_last) out_done[pixel] = 1'b1;
      if (out_done == '1) out_done = '0;
    end
  end

  // checker at the output handshake
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      int lane;
      lane = int'(out_echo.pixel[BANK_W-1:0]);
      if (order_q.size() == 0 || expect_q[lane].size() == 0) begin
        $error("output with nothing expected: %p", out_echo);
        errors++;
      end else begin
        range_out_t want;
        longint     taken;
        int         first_lane;
        first_lane = order_q.pop_front();
        want       = expect_q[lane].pop_front();
        taken      = take_cycle_q[lane].pop_front();
        received++;
        if (out_echo.found) found_out++;
        if (first_lane != lane) begin
          $error("output from lane %0d, taken order expects lane %0d", lane, first_lane);
          errors++;
        end
        if (out_echo !== want) begin
          $error("lane %0d pixel %0d window %0d:\n  got  %p\n  want %p", lane, out_echo.pixel,
                 out_echo.window, out_echo, want);
          errors++;
        end
        if (int'(cycle - taken) < min_latency) min_latency = int'(cycle - taken);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Directed measurements
  // ---------------------------------------------------------------------------
  function automatic echo_meas_t base_meas();
    echo_meas_t m;
    m            = '0;
    m.found      = 1'b1;
    m.peak_bin   = 6'd20;
    m.y_prev     = 40'sd3000;
    m.y_peak     = 40'sd5000;
    m.y_next     = 40'sd4000;
    m.cen_num    = 37'sd1000;
    m.cen_den    = 32'd12000;
    m.width      = 7'd5;
    m.tot_sum    = 22'd300;
    m.tot_count  = 18'd10;
    m.win_start  = 15'd5000;
    m.fine_width = 2'd1;
    m.denom      = 11'd512;
    m.noise      = 28'd2560;
    return m;
  endfunction

  task automatic queue_meas(input int lane, input echo_meas_t m);
    send_q[lane].push_back(m);
  endtask

  task automatic directed();
    echo_meas_t m;

    // parabola plateau falls back to the centroid
    m = base_meas();
    m.parity = 1'b1;
    m.y_prev = 40'sd7000;
    m.y_peak = 40'sd7000;
    m.y_next = 40'sd7000;
    m.cen_num = -37'sd2500;
    queue_meas(0, m);

    // three points rising, not a maximum
    m = base_meas();
    m.parity = 1'b1;
    m.y_prev = 40'sd1000;
    m.y_peak = 40'sd2000;
    m.y_next = 40'sd4000;
    queue_meas(1, m);

    // true maximum in parabola mode, and the same in centroid mode
    m = base_meas();
    m.parity = 1'b1;
    queue_meas(2, m);
    m.parity = 1'b0;
    queue_meas(2, m);

    // first fine bin with the largest walk entry clamps at zero
    m = base_meas();
    m.parity    = 1'b0;
    m.peak_bin  = 6'd0;
    m.win_start = 15'd0;
    m.cen_num   = -37'sd6000;
    m.tot_sum   = 22'd630;
    m.tot_count = 18'd10;
    m.at_edge   = 1'b1;
    queue_meas(3, m);

    // largest time that the inputs allow, just below range saturation
    m = base_meas();
    m.parity     = 1'b0;
    m.win_start  = 15'h7fff;
    m.peak_bin   = 6'd63;
    m.fine_width = 2'd3;
    m.cen_num    = 37'sd6000;
    m.tot_sum    = 22'd10;
    m.tot_count  = 18'd10;
    queue_meas(4, m);

    // 64-event burst every shot for 1,024 shots, 311,000 corrected counts
    m = base_meas();
    m.cen_den = 32'd79616000;
    m.denom   = 11'd1024;
    queue_meas(5, m);

    // intensity beyond the field saturates
    m = base_meas();
    m.cen_den = 32'hffffffff;
    m.denom   = 11'd16;
    queue_meas(5, m);

    // no echo, zero denominator, empty time over threshold
    m = base_meas();
    m.found = 1'b0;
    queue_meas(6, m);
    m = base_meas();
    m.denom     = '0;
    m.tot_count = '0;
    m.tot_sum   = '0;
    m.cen_den   = '0;
    m.noise     = '0;
    queue_meas(7, m);
  endtask

  // Every lane delivers the pixels of its bank in order, each with the same
  // number of windows, rows of PIX_PER_BANK pixels one after the other.
  int next_pixel[NUM_BANKS];
  int next_window[NUM_BANKS];
  int windows = NUM_ECHOES;

  function automatic echo_meas_t next_meas(input int lane);
    echo_meas_t m;
    m = random_meas(next_window[lane], windows, next_pixel[lane]);
    if (next_window[lane] == windows - 1) begin
      next_window[lane] = 0;
      next_pixel[lane]++;
    end else begin
      next_window[lane]++;
    end
    return m;
  endfunction

  task automatic random_load(input int count);
    for (int idx = 0; idx < count; idx++) begin
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        queue_meas(lane, next_meas(lane));
      end
    end
  endtask

  task automatic row_load(input int rows);
    for (int idx = 0; idx < rows * PIX_PER_BANK * windows; idx++) begin
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        queue_meas(lane, next_meas(lane));
      end
    end
  endtask

  // Ghost fields that differ from item to item, with the found bit and the
  // retroreflector bit in all four combinations, so that an item that took a
  // neighbour's fields is seen.
  int carry_retro = 0;
  int carry_ghosts = 0;

  task automatic carry_load(input int count);
    echo_meas_t m;
    for (int idx = 0; idx < count; idx++) begin
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        m        = next_meas(lane);
        m.found  = ((idx + lane) % 3) != 0;
        m.retro  = ((idx + lane) % 2) != 0;
        m.ghosts = GHOST_CNT_W'((idx * NUM_BANKS + lane) % (NUM_CANDS + 1));
        if (m.retro) carry_retro++;
        if (m.ghosts != 0) carry_ghosts++;
        queue_meas(lane, m);
      end
    end
  endtask

  task automatic drain();
    int idle;
    idle = 0;
    while (idle < 200) begin
      @(posedge clk);
      idle = (sent == received && order_q.size() == 0) ? idle + 1 : 0;
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        if (send_q[lane].size() != 0) idle = 0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  int     takes;
  longint start_cycle;
  int     echoes_before;
  string  test_name;

  initial begin
    void'($value$plusargs("test=%s", test_name));
    rst_n       = 1'b0;
    stats_clear = 1'b0;
    in_meas     = '0;
    in_valid    = '0;
    out_ready   = 1'b0;
    row_cfg     = '0;
    row_cfg[0].interp_parabola = 1'b0;
    row_cfg[1].interp_parabola = 1'b1;
    for (int par = 0; par < 2; par++) begin
      for (int idx = 0; idx < WALK_ENTRIES; idx++) begin
        walk[par][idx] = WALK_W'($urandom_range(0, 3) == 0 ? $urandom : $urandom_range(0, 400));
      end
    end
    walk[0][63] = 16'sh7fff;  // largest entry for the first-bin clamp
    walk[0][1]  = 16'sh8000;  // most negative, for the longest time
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "directed": begin
        valid_percent = 100;
        ready_percent = 100;
        directed();
        drain();
        if (fallbacks < 2 || parabolas < 1 || clamps < 1 || int_sats < 1) begin
          $error("directed cases not reached: fallbacks %0d parabolas %0d clamps %0d int_sats %0d",
                 fallbacks, parabolas, clamps, int_sats);
          errors++;
        end
        if (min_latency != LATENCY) begin
          $error("latency %0d, specified %0d", min_latency, LATENCY);
          errors++;
        end
      end
      "reset": begin
        // resets in mid-traffic lose what was taken and not yet delivered, and
        // the measurement waiting at each release is taken normally
        random_load(80);
        for (int pulse = 0; pulse < 4; pulse++) begin
          repeat ($urandom_range(40, 200)) @(posedge clk);
          rst_n <= 1'b0;
          repeat ($urandom_range(1, 4)) @(posedge clk);
          #0.1;
          for (int lane = 0; lane < NUM_BANKS; lane++) begin
            expect_q[lane].delete();
            take_cycle_q[lane].delete();
          end
          order_q.delete();
          lost += sent - received;
          sent = received;
          found_out = 0;
          // the lanes are reset too and start again at the first pixel of a
          // row, whose first item waits at the release
          for (int lane = 0; lane < NUM_BANKS; lane++) begin
            send_q[lane].delete();
            next_pixel[lane]  = 0;
            next_window[lane] = 0;
          end
          random_load(80);
          for (int lane = 0; lane < NUM_BANKS; lane++) begin
            in_valid[lane] = 1'b1;
            in_meas[lane]  = send_q[lane][0];
          end
          @(posedge clk);
          rst_n <= 1'b1;
          @(posedge clk);
          @(posedge clk);
          if (stat_echoes != 0) begin
            $error("echo count %0d after reset", stat_echoes);
            errors++;
          end
        end
        drain();
        if (stat_echoes != 32'(found_out)) begin
          $error("echo count %0d, found %0d since the last reset", stat_echoes, found_out);
          errors++;
        end
      end
      "fair": begin
        // every lane always valid, output always ready: one a cycle
        valid_percent = 100;
        ready_percent = 100;
        random_load(150);
        repeat (60) @(posedge clk);
        takes = 0;
        start_cycle = cycle;
        repeat (800) begin
          @(posedge clk);
          if (|(in_valid & in_ready)) takes++;
        end
        if (takes < 795) begin
          $error("%0d measurements taken in 800 cycles", takes);
          errors++;
        end
        // long stalls on the output fill the FIFO, nothing may be lost
        random_load(60);
        repeat (10) begin
          hold_ready_low = 1;
          repeat ($urandom_range(20, 120)) @(posedge clk);
          hold_ready_low = 0;
          repeat ($urandom_range(5, 40)) @(posedge clk);
        end
        ready_percent = 25;
        random_load(40);
        drain();
        if (max_wait == 0) begin
          $error("no lane ever waited, fairness not exercised");
          errors++;
        end
      end
      "carry": begin
        // ghost fields ride with their own item through backpressure and a
        // full buffer
        carry_load(40);
        repeat (100) @(posedge clk);
        hold_ready_low = 1;
        repeat (80) @(posedge clk);
        hold_ready_low = 0;
        carry_load(40);
        valid_percent = 100;
        ready_percent = 40;
        drain();
        if (carry_retro == 0 || carry_ghosts == 0) begin
          $error("no ghost fields sent");
          errors++;
        end
      end
      "drift": begin
        // Lanes pause at random and drift apart by whole pixels while the
        // stream stalls for long runs. Four rows of three windows a pixel.
        windows  = 3;
        drift    = 1'b1;
        use_sink = 1'b1;
        start_cycle = cycle;
        row_load(4);
        while ((records_sent < 4 * NUM_PIXELS) && (cycle - last_move < STUCK_LIMIT)) begin
          @(posedge clk);
        end
        if (records_sent < 4 * NUM_PIXELS) begin
          $error("nothing moved for %0d cycles: %0d records sent, %0d items taken, %0d left",
                 STUCK_LIMIT, records_sent, sent, sent - received);
          for (int lane = 0; lane < NUM_BANKS; lane++) begin
            $display("  lane %0d: %0d pixels finished, %0d items waiting, slot %0d state %0d", lane,
                     done_count[lane], send_q[lane].size(), slot_pixel[lane], slot_state[lane]);
          end
          errors++;
        end
        if (order_errors != 0) begin
          $error("%0d items left out of pixel order", order_errors);
        end
        $display(
          "drift: %0d cycles, lanes held by the pixel order %0d lane-cycles, spread %0d pixels",
          cycle - start_cycle, held_cycles, max_spread);
      end
      "rate": begin
        // every lane always valid and the output always ready, three windows
        windows       = 3;
        valid_percent = 100;
        ready_percent = 100;
        row_load(6);
        repeat (60) @(posedge clk);
        takes = 0;
        repeat (RATE_CYCLES) begin
          @(posedge clk);
          if (|(in_valid & in_ready)) takes++;
        end
        $display("rate: %0d measurements taken in %0d cycles", takes, RATE_CYCLES);
        // one idle cycle at the start of each row
        if (takes + RATE_CYCLES / (NUM_PIXELS * windows) + 1 < RATE_CYCLES) begin
          $error("%0d measurements taken in %0d cycles", takes, RATE_CYCLES);
          errors++;
        end
        drain();
      end
      "random": begin
        // random centroid and parabola measurements under backpressure
        echoes_before = 0;
        random_load(120);
        drain();
        valid_percent = 30;
        ready_percent = 90;
        random_load(60);
        drain();
        if (parabolas < 50 || fallbacks < 10) begin
          $error("parabola %0d and fallback %0d cases too few", parabolas, fallbacks);
          errors++;
        end
        if (stat_echoes != 32'(found_out)) begin
          $error("echo count %0d, found %0d", stat_echoes, found_out);
          errors++;
        end
        stats_clear <= 1'b1;
        @(posedge clk);
        stats_clear <= 1'b0;
        @(posedge clk);
        @(posedge clk);
        if (stat_echoes != 0) begin
          $error("echo count not cleared");
          errors++;
        end
      end
      default: $fatal(1, "no case selected, +test=NAME expected");
    endcase

    if (sent != received || sent == 0) begin
      $error("sent %0d, received %0d", sent, received);
      errors++;
    end
    $display(
      "sent %0d, found %0d, parabola %0d, fallback %0d, clamp %0d, intensity sat %0d, max wait %0d",
      sent, found_out, parabolas, fallbacks, clamps, int_sats, max_wait);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("watchdog: %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
