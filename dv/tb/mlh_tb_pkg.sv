// =============================================================================
// mlh_tb_pkg.sv : testbench constants, random source, scene and records
// =============================================================================

package mlh_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  // ---------------------------------------------------------------------------
  // Port widths and timing
  // ---------------------------------------------------------------------------
  localparam int TB_HALF_W = 16;
  localparam int TB_STAMP_W = 15;
  localparam int TB_DITHER_W = 8;
  localparam int TB_APB_ADDR_W = 12;
  localparam int TB_APB_DATA_W = 32;
  localparam int TB_AXIS_W = 128;
  localparam int TB_AXI_ID_W = 4;
  localparam int TB_AXI_ADDR_W = 32;
  localparam int TB_AXI_DATA_W = 128;
  localparam int TB_TAGS = 8;
  localparam int TB_PIX_PER_PORT = 16;
  localparam int TB_STAMP_RANGE = 1 << TB_STAMP_W;

  localparam real CLK_PERIOD_NS = 2.222;
  localparam real STEP_NS = 0.0625;
  localparam real STEPS_PER_CYCLE = CLK_PERIOD_NS / STEP_NS;
  localparam real MM_PER_STEP = 9.3685;

  // ---------------------------------------------------------------------------
  // Link error classes
  // ---------------------------------------------------------------------------
  typedef enum int {
    INJ_NONE,
    INJ_SINGLE_HI,
    INJ_SINGLE_LO,
    INJ_MULTI,
    INJ_SLIP,
    INJ_DOWN,
    INJ_SLIP_HI
  } inject_e;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef struct {
    int     index;
    int     tag;
    int     dither;
    int     ref_delay;
    longint fire_cycle;
    longint strobe_cycle;
    bit     strobe_dropped;
    int     row;
  } shot_t;

  typedef struct {
    int      shot;
    int      tag;
    int      pixel;
    int      port;
    int      stamp;
    int      tot;
    bit      first;
    int      kind;
    longint  ready_cycle;
    longint  sent_cycle;
    inject_e fault;
    bit      lost;
  } event_t;

  localparam int KIND_AMBIENT = 0;
  localparam int KIND_SIGNAL = 1;
  localparam int KIND_BURST = 2;

  // ghost decisions sampled for the cover points, from the model's notes
  localparam int GHOST_COVER_ROW = 0;
  localparam int GHOST_COVER_DISTANCE = 1;
  localparam int GHOST_COVER_TOL_EDGE = 2;
  localparam int GHOST_COVER_CAPPED_SOURCE = 3;
  localparam int GHOST_COVER_CAPPED_KEPT = 4;
  localparam int GHOST_COVER_ALL_GHOSTS = 5;
  localparam int GHOST_COVER_OTHER_GROUP = 6;

  // ---------------------------------------------------------------------------
  // Word helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] event_word(int pixel, int stamp, int tot, int tag, bit first);
    return {7'(pixel), 15'(stamp), 6'(tot), 3'(tag), first};
  endfunction

  function automatic logic even_parity(logic [TB_HALF_W-1:0] data);
    return ^data;
  endfunction

  // PRBS-15, x^15 + x^14 + 1, sixteen bits a step, first bit in bit 15
  function automatic logic [14:0] prbs15_next(logic [14:0] state, output logic [15:0] bits);
    logic [14:0] s;
    s = state;
    for (int i = 15; i >= 0; i--) begin
      logic b;
      b       = s[14] ^ s[13];
      bits[i] = b;
      s       = {s[13:0], b};
    end
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  // xorshift64* keeps the photon draws identical in every simulator, so a
  // seed reproduces the same scene wherever the test runs
  class mlh_tb_rng;
    longint unsigned state;

    function new(longint unsigned seed = 64'h9e37_79b9_7f4a_7c15);
      state = (seed == 0) ? 64'h1 : seed;
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function real uniform();
      longint unsigned v;
      v = next() >> 11;
      return (real'(v) + 0.5) / 9007199254740992.0;
    endfunction

    function int range(int lo, int hi);
      longint unsigned span;
      span = longint'(hi - lo + 1);
      return lo + int'(next() % span);
    endfunction

    function real gauss();
      real u1;
      real u2;
      u1 = uniform();
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction

    function int poisson(real mean);
      real limit;
      real prod;
      int  n;
      if (mean <= 0.0) return 0;
      if (mean > 40.0) begin
        n = int'(mean + $sqrt(mean) * gauss() + 0.5);
        return (n < 0) ? 0 : n;
      end
      limit = $exp(-mean);
      prod  = uniform();
      n     = 0;
      while (prod > limit) begin
        n++;
        prod *= uniform();
      end
      return n;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scene
  // ---------------------------------------------------------------------------
  // Target times are corrected round-trip times in TDC steps, measured from
  // the laser emission. Signal is the mean photon count a shot on the pixel.
  // A bloom is scattered light of the retroreflector on pixel bloom_of, and a
  // real target has bloom_of -1.
  class mlh_tb_target;
    real time_steps;
    real signal;
    int  bloom_of;
    function new(real time_steps, real signal, int bloom_of = -1);
      this.time_steps = time_steps;
      this.signal     = signal;
      this.bloom_of   = bloom_of;
    endfunction
  endclass

  class mlh_tb_scene;
    int           num_pixels;
    mlh_tb_target targets      [] [$];
    real          ambient      [];
    int           cal          [];
    real          pulse_sigma;
    int           spads;
    int           dead_steps;
    int           gate_steps;
    int           link_latency;
    real          tot_gain;

    // burst of events at consecutive steps on one pixel
    int           burst_pixel;
    int           burst_start;
    int           burst_events;
    int           burst_every;

    // pile-up statistics of the last shots, for the self-test
    longint       photons_seen;
    longint       photons_dead;

    function new(int num_pixels);
      this.num_pixels = num_pixels;
      targets         = new[num_pixels];
      ambient         = new[num_pixels];
      cal             = new[num_pixels];
      foreach (ambient[p]) begin
        ambient[p] = 0.0;
        cal[p]     = 0;
      end
      pulse_sigma  = 4.0;
      spads        = 16;
      dead_steps   = 160;
      gate_steps   = TB_STAMP_RANGE;
      link_latency = 4;
      tot_gain     = 12.0;
      burst_pixel  = -1;
      burst_start  = 0;
      burst_events = 64;
      burst_every  = 1;
    endfunction

    function mlh_tb_scene copy();
      mlh_tb_scene c;
      c = new(num_pixels);
      foreach (targets[p])
      foreach (targets[p][k])
      c.add_bloom(p, targets[p][k].bloom_of, targets[p][k].time_steps, targets[p][k].signal);
      c.ambient      = ambient;
      c.cal          = cal;
      c.pulse_sigma  = pulse_sigma;
      c.spads        = spads;
      c.dead_steps   = dead_steps;
      c.gate_steps   = gate_steps;
      c.link_latency = link_latency;
      c.tot_gain     = tot_gain;
      c.burst_pixel  = burst_pixel;
      c.burst_start  = burst_start;
      c.burst_events = burst_events;
      c.burst_every  = burst_every;
      return c;
    endfunction

    function void add_target(int pixel, real time_steps, real signal);
      mlh_tb_target t;
      t = new(time_steps, signal);
      targets[pixel].push_back(t);
    endfunction

    // one target over a span of pixels, its time moving by slope steps a pixel;
    // a slope of zero is a wall
    function void add_span(int first, int last, real time_steps, real slope, real signal);
      for (int p = first; p <= last && p < num_pixels; p++)
      add_target(p, time_steps + slope * real'(p - first), signal);
    endfunction

    // scattered light of the retroreflector on pixel source; a pixel outside
    // the row is skipped
    function void add_bloom(int pixel, int source, real time_steps, real signal);
      mlh_tb_target t;
      if (pixel < 0 || pixel >= num_pixels) return;
      t = new(time_steps, signal, source);
      targets[pixel].push_back(t);
    endfunction

    // retroreflector on one pixel, blooming into the pixels up to spread away
    // with a fraction of its photons at the same time
    function void add_retro(int pixel, real time_steps, real signal, int spread, real fraction);
      add_target(pixel, time_steps, signal);
      for (int d = 1; d <= spread; d++) begin
        add_bloom(pixel - d, pixel, time_steps, signal * fraction);
        add_bloom(pixel + d, pixel, time_steps, signal * fraction);
      end
    endfunction

    // a bloom only at the listed pixel distances, on both sides
    function void add_retro_at(int pixel, real time_steps, real signal, int distances[$],
                               real fraction);
      add_target(pixel, time_steps, signal);
      foreach (distances[i]) begin
        add_bloom(pixel - distances[i], pixel, time_steps, signal * fraction);
        add_bloom(pixel + distances[i], pixel, time_steps, signal * fraction);
      end
    endfunction

    function void clear_targets();
      foreach (targets[p]) targets[p].delete();
    endfunction

    // ToT as a logarithmic amplitude, larger for laser returns
    function int tot_of(mlh_tb_rng rng, int kind);
      real amp;
      int  tot;
      amp = (kind == KIND_AMBIENT) ? 1.0 + 2.0 * rng.uniform() : 4.0 + 12.0 * rng.uniform();
      tot = int'(tot_gain * $ln(1.0 + amp));
      return (tot > 63) ? 63 : tot;
    endfunction

    // Raw stamps of one pixel in one shot, sorted, one detection per live
    // SPAD. Dead time is non-paralyzable and starts at each detection.
    function void shoot_pixel(mlh_tb_rng rng, int pixel, int shot, int emission, ref int stamps[$],
                              ref int kinds[$]);
      real times     [ $];
      int  tkind     [ $];
      int  spad_of   [ $];
      real dead_until[];
      int  order     [ $];
      int  n;

      stamps.delete();
      kinds.delete();
      dead_until = new[spads];
      foreach (dead_until[s]) dead_until[s] = -1.0e9;

      // ambient photons, uniform over the gate
      n = rng.poisson(ambient[pixel] * real'(gate_steps));
      for (int i = 0; i < n; i++) begin
        times.push_back(rng.uniform() * real'(gate_steps));
        tkind.push_back(KIND_AMBIENT);
      end

      // laser returns, gaussian pulse
      for (int k = 0; k < targets[pixel].size(); k++) begin
        n = rng.poisson(targets[pixel][k].signal);
        for (int i = 0; i < n; i++) begin
          times.push_back(
              real'(emission) + targets[pixel][k].time_steps + pulse_sigma * rng.gauss());
          tkind.push_back(KIND_SIGNAL);
        end
      end

      // sort by arrival, then apply dead time per SPAD
      for (int i = 0; i < times.size(); i++) order.push_back(i);
      order.sort() with (times[item]);
      foreach (order[j]) begin
        int  i;
        int  s;
        real t;
        i = order[j];
        t = times[i] + real'(cal[pixel]);
        s = rng.range(0, spads - 1);
        photons_seen++;
        if (t < dead_until[s]) begin
          photons_dead++;
          continue;
        end
        dead_until[s] = t + real'(dead_steps);
        if (t < 0.0 || t >= real'(gate_steps)) continue;
        stamps.push_back(int'($floor(t)));
        kinds.push_back(tkind[i]);
      end

      // burst, one event a step
      if (pixel == burst_pixel && burst_every > 0 && (shot % burst_every) == 0) begin
        int merged[$];
        int mkind [$];
        int b;
        int i;
        b = 0;
        i = 0;
        while (b < burst_events || i < stamps.size()) begin
          int bt;
          bt = emission + burst_start + b + cal[pixel];
          if (b < burst_events && (i >= stamps.size() || bt <= stamps[i])) begin
            if (bt >= 0 && bt < gate_steps) begin
              merged.push_back(bt);
              mkind.push_back(KIND_BURST);
            end
            b++;
          end else begin
            merged.push_back(stamps[i]);
            mkind.push_back(kinds[i]);
            i++;
          end
        end
        stamps = merged;
        kinds  = mkind;
      end
    endfunction
  endclass

endpackage
