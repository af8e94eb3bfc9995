// =============================================================================
// mlh_model_pkg.sv : transaction model of rows, bins and records
// =============================================================================

package mlh_model_pkg;

  timeunit 1ns; timeprecision 1ps;

  import mlh_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_COMMIT_RULES = 12'h010;
  localparam logic [11:0] REG_COMMIT_ROW = 12'h014;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] REG_GLB_LINK = 12'h020;
  localparam logic [11:0] REG_GLB_ROWS = 12'h024;
  localparam logic [11:0] REG_GLB_DMA_BASE = 12'h028;
  localparam logic [11:0] REG_ROW_COARSE = 12'h040;
  localparam logic [11:0] REG_ROW_FINE = 12'h044;
  localparam logic [11:0] REG_ROW_TIMING = 12'h048;
  localparam logic [11:0] REG_ROW_REF = 12'h04C;
  localparam logic [11:0] REG_ROW_SHOT = 12'h050;
  localparam logic [11:0] REG_ROW_PILEUP = 12'h054;
  localparam logic [11:0] REG_ROW_AMBIENT = 12'h058;
  localparam logic [11:0] REG_ROW_PEAK = 12'h05C;
  localparam logic [11:0] REG_ROW_TAPS_LO = 12'h060;
  localparam logic [11:0] REG_ROW_TAPS_HI = 12'h064;
  localparam logic [11:0] REG_ROW_DUMP = 12'h068;
  localparam logic [11:0] REG_WALK = 12'h400;
  localparam logic [11:0] REG_STATS = 12'h600;
  localparam logic [11:0] REG_CAL = 12'h800;

  localparam logic [31:0] ID_VALUE = 32'h4D4C4801;

  localparam int CTRL_RUN_START = 0;
  localparam int CTRL_RUN_STOP = 1;
  localparam int CTRL_COMMIT = 2;
  localparam int CTRL_STATS_CLEAR = 3;

  localparam int STATUS_RUN_BUSY = 0;
  localparam int STATUS_COMMIT_CHECKING = 1;
  localparam int STATUS_COMMIT_PENDING = 2;
  localparam int STATUS_COMMIT_REFUSED = 3;

  localparam int STAT_SHOTS = 64;
  localparam int STAT_INVALID_SHOTS = 65;
  localparam int STAT_STRAY_STROBES = 66;
  localparam int STAT_LATE_EVENTS = 67;
  localparam int STAT_ORPHANS = 68;
  localparam int STAT_DISCARDS = 69;
  localparam int STAT_OUT_OF_WINDOW = 70;
  localparam int STAT_SATURATIONS = 71;
  localparam int STAT_BINNED = 72;
  localparam int STAT_ROWS = 73;
  localparam int STAT_DMA_ERRORS = 75;

  // ---------------------------------------------------------------------------
  // Stream beats
  // ---------------------------------------------------------------------------
  localparam logic [3:0] BEAT_HEADER = 4'hA;
  localparam logic [3:0] BEAT_ERROR = 4'hE;
  localparam logic [3:0] BEAT_TRAILER = 4'hF;

  localparam int FLAG_NO_DENOM = 7;
  localparam int FLAG_LIVE_CLAMP = 6;
  localparam int FLAG_FALLBACK = 5;
  localparam int FLAG_SATURATED = 4;
  localparam int FLAG_DISCARDED = 3;
  localparam int FLAG_OVERRUN = 2;
  localparam int FLAG_LINK_ERR = 1;
  localparam int FLAG_TRUNCATED = 0;

  localparam int COUNT_MAX = 4095;

  // ---------------------------------------------------------------------------
  // Row set
  // ---------------------------------------------------------------------------
  class mlh_row_cfg;
    int coarse_bins            = 256;
    int coarse_width           = 1;
    int coarse_shots           = 64;
    int fine_bins              = 32;
    int fine_width             = 1;
    int num_windows            = 4;
    int fine_shots             = 64;
    int shot_period            = 1800;
    int retire_time            = 1024;
    int ref_timeout            = 64;
    int ref_limit              = 1024;
    int dither_mask            = 255;
    int queue_threshold        = 32;
    int coarse_spads_log2      = 0;
    int fine_spads_log2        = 0;
    int fine_dead_span         = 0;
    int coarse_dead_span       = 0;
    int ambient_min_bins       = 32;
    int min_signal             = 1;
    int num_taps               = 3;
    bit interp_parabola        = 1'b0;
    int k_thresh               = 1024;
    int taps             [ 8]  = '{1, 2, 1, 0, 0, 0, 0, 0};
    bit dump_coarse            = 1'b0;
    bit dump_fine              = 1'b0;
    int walk             [64];
    int cal              [];

    function new(int num_pixels, int num_echoes);
      num_windows = num_echoes;
      cal         = new[num_pixels];
      foreach (cal[p]) cal[p] = 0;
      foreach (walk[i]) walk[i] = 0;
    endfunction

    function mlh_row_cfg copy();
      mlh_row_cfg c;
      c = new(cal.size(), num_windows);
      c.coarse_bins = coarse_bins;
      c.coarse_width = coarse_width;
      c.coarse_shots = coarse_shots;
      c.fine_bins = fine_bins;
      c.fine_width = fine_width;
      c.num_windows = num_windows;
      c.fine_shots = fine_shots;
      c.shot_period = shot_period;
      c.retire_time = retire_time;
      c.ref_timeout = ref_timeout;
      c.ref_limit = ref_limit;
      c.dither_mask = dither_mask;
      c.queue_threshold = queue_threshold;
      c.coarse_spads_log2 = coarse_spads_log2;
      c.fine_spads_log2 = fine_spads_log2;
      c.fine_dead_span = fine_dead_span;
      c.coarse_dead_span = coarse_dead_span;
      c.ambient_min_bins = ambient_min_bins;
      c.min_signal = min_signal;
      c.num_taps = num_taps;
      c.interp_parabola = interp_parabola;
      c.k_thresh = k_thresh;
      c.taps = taps;
      c.dump_coarse = dump_coarse;
      c.dump_fine = dump_fine;
      c.walk = walk;
      foreach (cal[p]) c.cal[p] = cal[p];
      return c;
    endfunction

    // register words of the row set
    function logic [31:0] word(logic [11:0] addr);
      case (addr)
        REG_ROW_COARSE:
        return {5'd0, 11'(coarse_shots), 2'd0, 2'(coarse_width), 2'd0, 10'(coarse_bins)};
        REG_ROW_FINE:
        return {
          5'd0, 11'(fine_shots), 1'b0, 3'(num_windows), 2'd0, 2'(fine_width), 1'b0, 7'(fine_bins)
        };
        REG_ROW_TIMING: return {16'(retire_time), 16'(shot_period)};
        REG_ROW_REF: return {1'b0, 15'(ref_limit), 16'(ref_timeout)};
        REG_ROW_SHOT: return {18'd0, 6'(queue_threshold), 8'(dither_mask)};
        REG_ROW_PILEUP:
        return {
          6'd0,
          10'(coarse_dead_span),
          1'b0,
          7'(fine_dead_span),
          1'b0,
          3'(fine_spads_log2),
          1'b0,
          3'(coarse_spads_log2)
        };
        REG_ROW_AMBIENT: return {16'(min_signal), 6'd0, 10'(ambient_min_bins)};
        REG_ROW_PEAK: return {16'(k_thresh), 7'd0, interp_parabola, 4'd0, 4'(num_taps)};
        REG_ROW_TAPS_LO: return {8'(taps[3]), 8'(taps[2]), 8'(taps[1]), 8'(taps[0])};
        REG_ROW_TAPS_HI: return {8'(taps[7]), 8'(taps[6]), 8'(taps[5]), 8'(taps[4])};
        REG_ROW_DUMP: return {30'd0, dump_fine, dump_coarse};
        default: return '0;
      endcase
    endfunction

    function int coarse_step();
      return 16 << coarse_width;
    endfunction

    function int coarse_range();
      return ((coarse_bins > 512) ? 512 : coarse_bins) << (4 + coarse_width);
    endfunction

    function int fine_span();
      return ((fine_bins > 64) ? 64 : fine_bins) << fine_width;
    endfunction

    function int cal_max();
      int m;
      m = 0;
      foreach (cal[p]) if (cal[p] > m) m = cal[p];
      return m;
    endfunction

    // commit rules, one bit a rule
    function int rules(int num_echoes);
      int r;
      r = 0;
      if (coarse_bins < 128 || coarse_bins > 512) r |= 1 << 0;
      if (fine_bins < 16 || fine_bins > 64) r |= 1 << 1;
      if (coarse_shots < 16 || coarse_shots > 1024) r |= 1 << 2;
      if (fine_shots < 16 || fine_shots > 1024) r |= 1 << 3;
      if (num_windows < 1 || num_windows > num_echoes) r |= 1 << 4;
      if (num_taps < 1 || num_taps > 8) r |= 1 << 5;
      if (coarse_spads_log2 > 4 || fine_spads_log2 > 4) r |= 1 << 6;
      if ((coarse_bins << (4 + coarse_width)) + dither_mask + ref_limit + cal_max() > 32768)
        r |= 1 << 7;
      if (ref_timeout >= shot_period) r |= 1 << 8;
      if (retire_time <= ref_timeout) r |= 1 << 9;
      if ((fine_bins << fine_width) < (16 << coarse_width)) r |= 1 << 10;
      if (coarse_dead_span > 128) r |= 1 << 11;
      if (min_signal == 0) r |= 1 << 12;
      return r;
    endfunction

    // smallest retire time of the sequencer rule, cycles at the testbench clock
    function int retire_minimum(int link_latency);
      real steps;
      steps = real'((coarse_bins << (4 + coarse_width)) + dither_mask + ref_limit + cal_max());
      return int'($ceil(steps / STEPS_PER_CYCLE)) + link_latency + 4 + 2 * (184 + 48);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Dither source of the sequencer
  // ---------------------------------------------------------------------------
  class mlh_dither_model;
    logic [15:0] lfsr = 16'hACE1;

    function void reset();
      lfsr = 16'hACE1;
    endfunction

    function void step();
      lfsr = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Row of the model
  // ---------------------------------------------------------------------------
  class mlh_row;
    int         number;
    mlh_row_cfg cfg;
    int         first_shot;
    int         coarse_valid;
    int         fine_valid;
    int         coarse_hist      [] [];
    int         coarse_oow       [];
    int         fine_events      [] [$ ];
    int         fine_tot         [] [$ ];
    bit         saturated        [];
    int         fine_start       [] [];
    bit         fine_found       [] [];
    longint     last_coarse_fire;
    longint     last_fine_fire;
    longint     first_fine_fire;

    function new(int number, mlh_row_cfg cfg, int num_pixels, int first_shot);
      this.number     = number;
      this.cfg        = cfg;
      this.first_shot = first_shot;
      coarse_hist     = new[num_pixels];
      coarse_oow      = new[num_pixels];
      fine_events     = new[num_pixels];
      fine_tot        = new[num_pixels];
      saturated       = new[num_pixels];
      fine_start      = new[num_pixels];
      fine_found      = new[num_pixels];
      foreach (coarse_hist[p]) begin
        coarse_hist[p] = new[512];
        foreach (coarse_hist[p][b]) coarse_hist[p][b] = 0;
        coarse_oow[p] = 0;
        saturated[p]  = 1'b0;
        fine_start[p] = new[4];
        fine_found[p] = new[4];
      end
      coarse_valid = cfg.coarse_shots;
      fine_valid   = cfg.fine_shots;
    endfunction

    function bit is_coarse(int shot);
      return shot >= first_shot && shot < first_shot + cfg.coarse_shots;
    endfunction

    function bit is_fine(int shot);
      return shot >= first_shot + cfg.coarse_shots
          && shot < first_shot + cfg.coarse_shots + cfg.fine_shots;
    endfunction

    // one event the block received, binned as in bin mapping
    function void bin_event(event_t e, shot_t s);
      int t;
      t = e.stamp - s.dither - s.ref_delay - cfg.cal[e.pixel];
      if (is_coarse(e.shot)) begin
        if (t >= 0 && t < cfg.coarse_range()) begin
          int b;
          b = t >> (4 + cfg.coarse_width);
          if (coarse_hist[e.pixel][b] == COUNT_MAX) saturated[e.pixel] = 1'b1;
          else coarse_hist[e.pixel][b]++;
        end else begin
          coarse_oow[e.pixel]++;
        end
      end else if (is_fine(e.shot)) begin
        fine_events[e.pixel].push_back(t);
        fine_tot[e.pixel].push_back(e.tot);
      end
    endfunction

    // fine histogram of one window start, as bin mapping forms it
    function void fine_hist(int pixel, int start, ref int hist[64]);
      int span;
      span = cfg.fine_span();
      foreach (hist[i]) hist[i] = 0;
      foreach (fine_events[pixel][i]) begin
        int t;
        t = fine_events[pixel][i];
        if (t >= start && t < start + span) begin
          int b;
          b = (t - start) >> cfg.fine_width;
          if (hist[b] < COUNT_MAX) hist[b]++;
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Header and framing
  // ---------------------------------------------------------------------------
  function automatic logic [127:0] header_beat(mlh_row row, int num_pixels, int num_echoes);
    logic [127:0] h;
    h          = '0;
    h[127:124] = BEAT_HEADER;
    h[123:108] = 16'(row.number);
    h[107]     = row.number[0];
    h[106:96]  = 11'(row.coarse_valid);
    h[95:85]   = 11'(row.fine_valid);
    h[84:75]   = 10'(row.cfg.coarse_bins);
    h[74:73]   = 2'(row.cfg.coarse_width);
    h[72:66]   = 7'(row.cfg.fine_bins);
    h[65:64]   = 2'(row.cfg.fine_width);
    h[63:56]   = 8'(num_pixels - 1);
    h[55:53]   = 3'(num_echoes);
    h[52]      = row.cfg.interp_parabola;
    return h;
  endfunction

  typedef struct {
    int range_mm;
    int intensity;
    int width;
    int confidence;
    bit at_edge;
    bit clamped;
    bit saturated;
  } echo_t;

  function automatic echo_t echo_of(logic [51:0] slot);
    echo_t e;
    e.range_mm   = int'(slot[51:33]);
    e.intensity  = int'(slot[32:17]);
    e.width      = int'(slot[16:11]);
    e.confidence = int'(slot[10:3]);
    e.at_edge    = slot[2];
    e.clamped    = slot[1];
    e.saturated  = slot[0];
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  // Compares one packet beat by beat and field by field. Fields the model
  // does not predict yet are checked only for their format.
  class mlh_scoreboard;
    int num_pixels;
    int num_echoes;
    int mismatches  = 0;
    int packets     = 0;
    int max_print   = 20;
    bit quiet       = 1'b0;

    function new(int num_pixels, int num_echoes);
      this.num_pixels = num_pixels;
      this.num_echoes = num_echoes;
    endfunction

    function void miss(int row, int pixel, string field, longint expected, longint seen);
      mismatches++;
      if (!quiet && mismatches <= max_print)
        $error(
            "row %0d pixel %0d %s: expected %0d (0x%0h), seen %0d (0x%0h)",
            row,
            pixel,
            field,
            expected,
            expected,
            seen,
            seen
        );
    endfunction

    function void field(int row, int pixel, string name, longint expected, longint seen);
      if (expected != seen) miss(row, pixel, name, expected, seen);
    endfunction

    function void check_packet(mlh_row row, ref logic [127:0] beats[$], ref bit lasts[$],
                               input int first, input int count);
      logic [127:0] h;
      logic [127:0] expected;
      int           errors_seen;
      int           r;
      packets++;
      r = row.number;
      if (count < 2 * num_pixels + 2) begin
        miss(r, -1, "packet beats", 2 * num_pixels + 2, count);
        return;
      end

      // header
      h        = beats[first];
      expected = header_beat(row, num_pixels, num_echoes);
      field(r, -1, "header type", expected[127:124], h[127:124]);
      field(r, -1, "header row", expected[123:108], h[123:108]);
      field(r, -1, "header parity", expected[107], h[107]);
      field(r, -1, "header coarse valid shots", expected[106:96], h[106:96]);
      field(r, -1, "header fine valid shots", expected[95:85], h[95:85]);
      field(r, -1, "header coarse bins", expected[84:75], h[84:75]);
      field(r, -1, "header coarse width", expected[74:73], h[74:73]);
      field(r, -1, "header fine bins", expected[72:66], h[72:66]);
      field(r, -1, "header fine width", expected[65:64], h[65:64]);
      field(r, -1, "header pixels", expected[63:56], h[63:56]);
      field(r, -1, "header echoes", expected[55:53], h[55:53]);
      field(r, -1, "header interpolation", expected[52], h[52]);
      field(r, -1, "header reserved", 0, h[51:0]);

      // pixel records
      for (int p = 0; p < num_pixels; p++) begin
        logic [127:0] b0;
        logic [127:0] b1;
        int           n;
        b0 = beats[first+1+2*p];
        b1 = beats[first+2+2*p];
        n  = int'(b0[120:118]);
        field(r, p, "record pixel", p, b0[127:121]);
        field(r, p, "record row bits", r & 8'hff, b0[117:110]);
        field(r, p, "record reserved", 0, b0[109:104]);
        if (n > num_echoes) miss(r, p, "echo count", num_echoes, n);
        for (int s = 0; s < 4; s++) begin
          logic [51:0] slot;
          slot = (s < 2) ? b0[52*s+:52] : b1[52*(s-2)+:52];
          if (s >= n && slot != '0) miss(r, p, $sformatf("empty slot %0d", s), 0, slot);
          if (s < n && slot[51:33] == 0 && !slot[1])
            miss(r, p, $sformatf("slot %0d range", s), 1, 0);
        end
        if (row.saturated[p]) field(r, p, "flag saturated", 1, b1[104+FLAG_SATURATED]);
        if (lasts[first+1+2*p] || lasts[first+2+2*p]) miss(r, p, "TLAST in a record", 0, 1);
      end

      // error records and trailer
      errors_seen = 0;
      for (int i = first + 1 + 2 * num_pixels; i < first + count - 1; i++) begin
        field(r, -1, "error record type", BEAT_ERROR, beats[i][127:124]);
        field(r, -1, "error record reserved", 0, beats[i][63:0]);
        if (lasts[i]) miss(r, -1, "TLAST in an error record", 0, 1);
        errors_seen++;
      end
      h = beats[first+count-1];
      field(r, -1, "trailer type", BEAT_TRAILER, h[127:124]);
      field(r, -1, "trailer row", r & 16'hffff, h[123:108]);
      field(r, -1, "trailer error records", errors_seen, h[107:92]);
      field(r, -1, "trailer reserved", 0, h[75:0]);
      field(r, -1, "trailer TLAST", 1, lasts[first+count-1]);
    endfunction
  endclass

endpackage
