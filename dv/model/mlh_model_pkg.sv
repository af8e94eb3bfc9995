// =============================================================================
// mlh_model_pkg.sv : transaction model of the block and its scoreboard
// =============================================================================

package mlh_model_pkg;

  timeunit 1ns; timeprecision 1ps;

  import mlh_tb_pkg::*;
  import mlh_lane_model_pkg::*;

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
  localparam logic [11:0] REG_GLB_COINC = 12'h02C;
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
  localparam logic [11:0] REG_ROW_COINC = 12'h06C;
  localparam logic [11:0] REG_ROW_GHOST = 12'h070;
  localparam logic [11:0] REG_WALK = 12'h400;
  localparam logic [11:0] REG_STATS = 12'h600;
  localparam logic [11:0] REG_CAL = 12'h800;

  localparam logic [11:0] ROW_REGS[11] = '{
      REG_ROW_COARSE,
      REG_ROW_FINE,
      REG_ROW_TIMING,
      REG_ROW_REF,
      REG_ROW_SHOT,
      REG_ROW_PILEUP,
      REG_ROW_AMBIENT,
      REG_ROW_PEAK,
      REG_ROW_TAPS_LO,
      REG_ROW_TAPS_HI,
      REG_ROW_DUMP
  };

  localparam logic [31:0] ID_VALUE = 32'h4D4C4801;

  localparam int CTRL_RUN_START = 0;
  localparam int CTRL_RUN_STOP = 1;
  localparam int CTRL_COMMIT = 2;
  localparam int CTRL_STATS_CLEAR = 3;
  localparam int CTRL_INTERLEAVE = 4;

  localparam int STATUS_RUN_BUSY = 0;
  localparam int STATUS_COMMIT_CHECKING = 1;
  localparam int STATUS_COMMIT_PENDING = 2;
  localparam int STATUS_COMMIT_REFUSED = 3;
  localparam int STATUS_RUN_INTERLEAVED = 4;

  localparam int NUM_STAT_SLOTS = 96;
  localparam int STAT_P_SINGLE = 0;
  localparam int STAT_P_MULTI = 1;
  localparam int STAT_P_SLIP = 2;
  localparam int STAT_P_DOWN = 3;
  localparam int STAT_P_PRBS_SINGLE = 4;
  localparam int STAT_P_PRBS_MULTI = 5;
  localparam int STAT_P_OVERRUN = 6;
  localparam int STAT_P_DOWN_SHOTS = 7;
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
  localparam int STAT_ERR_DROPPED = 74;
  localparam int STAT_DMA_ERRORS = 75;
  localparam int STAT_INVALID_EVENTS = 76;
  localparam int STAT_ECHOES = 77;
  localparam int STAT_PASS_WAIT = 78;
  localparam int STAT_COINC_REJECTS = 79;
  localparam int STAT_GHOSTS = 80;

  localparam int IRQ_ROW_DONE = 0;
  localparam int IRQ_RUN_DONE = 1;
  localparam int IRQ_COMMIT_REFUSED = 2;
  localparam int IRQ_COMMIT_DONE = 3;
  localparam int IRQ_PORT_DOWN = 4;
  localparam int IRQ_ERR_OVERFLOW = 5;
  localparam int IRQ_DMA_ERROR = 6;
  localparam int IRQ_OVERRUN = 7;

  // ---------------------------------------------------------------------------
  // Stream beats and error sources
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

  localparam int SRC_RX = 1;
  localparam int SRC_SEQ = 2;
  localparam int SRC_ROUTER = 3;
  localparam int SRC_LANE = 5;
  localparam int SRC_DMA = 8;

  localparam int COUNT_MAX = 4095;
  localparam int TOT_SUM_MAX = 4194303;
  localparam int PIX_TOTAL_MAX = 65535;

  // coincidence filter settings and their reset values
  localparam int COINC_HOLD_MIN = 464;
  localparam int COINC_HOLD_MAX = 480;
  localparam int COINC_HOLD_RESET = 472;
  localparam logic [31:0] ROW_COINC_RESET = 32'h0000_1010;
  localparam int ERR_QUEUE_DEPTH = 16;

  // ghost rejection settings
  localparam logic [31:0] ROW_GHOST_RESET = 32'h4004_0210;
  localparam int ROW_GHOST_SPAN_MAX = 8;
  localparam int RULE_GHOST = 14;

  // Pipeline offsets from the pins, in cycles. The spec gives the lookup two
  // cycles after the lower half and the router two cycles after the lookup;
  // the others are the nominal ones, and the model reports any decision that
  // falls within MARGIN cycles of them.
  localparam int LOOKUP_DELAY = 2;
  localparam int ROUTER_DELAY = 2;
  localparam int DOWN_DELAY = 3;
  localparam int ROW_START_LEAD = 3;
  localparam int MARGIN = 4;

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
    int queue_threshold        = 48;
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
    bit coinc_en               = 1'b0;
    int coinc_min              = 1;
    int coinc_window           = 16;
    bit totals_beat            = 1'b0;
    bit ghost_en               = 1'b0;
    int ghost_thresh           = 1024;
    int ghost_ratio            = 64;
    int ghost_span             = 2;
    int ghost_tol              = 1;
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
      c.coinc_en = coinc_en;
      c.coinc_min = coinc_min;
      c.coinc_window = coinc_window;
      c.totals_beat = totals_beat;
      c.ghost_en = ghost_en;
      c.ghost_thresh = ghost_thresh;
      c.ghost_ratio = ghost_ratio;
      c.ghost_span = ghost_span;
      c.ghost_tol = ghost_tol;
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
        REG_ROW_COINC:
        return {15'd0, totals_beat, 8'(coinc_window), 2'd0, 2'(coinc_min), 3'd0, coinc_en};
        REG_ROW_GHOST:
        return {
          12'(ghost_thresh), 8'(ghost_ratio), 4'(ghost_span), 1'b0, 3'(ghost_tol), 3'd0, ghost_en
        };
        default: return '0;
      endcase
    endfunction

    // fields of one written row register word
    function void set_word(logic [11:0] addr, logic [31:0] w);
      case (addr)
        REG_ROW_COARSE: begin
          coarse_bins  = int'(w[9:0]);
          coarse_width = int'(w[13:12]);
          coarse_shots = int'(w[26:16]);
        end
        REG_ROW_FINE: begin
          fine_bins   = int'(w[6:0]);
          fine_width  = int'(w[9:8]);
          num_windows = int'(w[14:12]);
          fine_shots  = int'(w[26:16]);
        end
        REG_ROW_TIMING: begin
          shot_period = int'(w[15:0]);
          retire_time = int'(w[31:16]);
        end
        REG_ROW_REF: begin
          ref_timeout = int'(w[15:0]);
          ref_limit   = int'(w[30:16]);
        end
        REG_ROW_SHOT: begin
          dither_mask     = int'(w[7:0]);
          queue_threshold = int'(w[13:8]);
        end
        REG_ROW_PILEUP: begin
          coarse_spads_log2 = int'(w[2:0]);
          fine_spads_log2   = int'(w[6:4]);
          fine_dead_span    = int'(w[14:8]);
          coarse_dead_span  = int'(w[25:16]);
        end
        REG_ROW_AMBIENT: begin
          ambient_min_bins = int'(w[9:0]);
          min_signal       = int'(w[31:16]);
        end
        REG_ROW_PEAK: begin
          num_taps        = int'(w[3:0]);
          interp_parabola = w[8];
          k_thresh        = int'(w[31:16]);
        end
        REG_ROW_TAPS_LO: for (int k = 0; k < 4; k++) taps[k] = int'(w[8*k+:8]);
        REG_ROW_TAPS_HI: for (int k = 0; k < 4; k++) taps[4+k] = int'(w[8*k+:8]);
        REG_ROW_DUMP: begin
          dump_coarse = w[0];
          dump_fine   = w[1];
        end
        REG_ROW_COINC: begin
          coinc_en     = w[0];
          coinc_min    = int'(w[5:4]);
          coinc_window = int'(w[15:8]);
          totals_beat  = w[16];
        end
        REG_ROW_GHOST: begin
          ghost_en     = w[0];
          ghost_tol    = int'(w[6:4]);
          ghost_span   = int'(w[11:8]);
          ghost_ratio  = int'(w[19:12]);
          ghost_thresh = int'(w[31:20]);
        end
        default: ;
      endcase
    endfunction

    function int coarse_step();
      return 16 << coarse_width;
    endfunction

    function int coarse_count();
      return (coarse_bins > 512) ? 512 : coarse_bins;
    endfunction

    function int fine_count();
      return (fine_bins > 64) ? 64 : fine_bins;
    endfunction

    function int windows();
      return (num_windows > 4) ? 4 : num_windows;
    endfunction

    function int coarse_range();
      return coarse_count() << (4 + coarse_width);
    endfunction

    function int fine_span();
      return fine_count() << fine_width;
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
      if (coinc_en && (coinc_min == 0 || coinc_min == 3 || coarse_dead_span == 0
          || fine_dead_span == 0))
        r |= 1 << 13;
      if (ghost_en && (ghost_span == 0 || ghost_span > ROW_GHOST_SPAN_MAX)) r |= 1 << RULE_GHOST;
      return r;
    endfunction

    // smallest retire time of the sequencer rule, cycles at the testbench clock
    function int retire_minimum(int link_latency);
      real steps;
      steps = real'((coarse_bins << (4 + coarse_width)) + dither_mask + ref_limit + cal_max());
      return int'($ceil(steps / STEPS_PER_CYCLE)) + link_latency + 4 + 2 * (184 + 48);
    endfunction

    function mlh_lane_cfg lane();
      mlh_lane_cfg l;
      l                   = new();
      l.coarse_bins       = coarse_count();
      l.coarse_width      = coarse_width;
      l.fine_bins         = fine_count();
      l.fine_width        = fine_width;
      l.num_windows       = num_windows;
      l.coarse_spads_log2 = coarse_spads_log2;
      l.fine_spads_log2   = fine_spads_log2;
      l.coarse_dead_span  = coarse_dead_span;
      l.fine_dead_span    = fine_dead_span;
      l.ambient_min_bins  = ambient_min_bins;
      l.min_signal        = min_signal;
      l.num_taps          = num_taps;
      l.taps              = taps;
      l.k_thresh          = k_thresh;
      l.interp_parabola   = interp_parabola;
      l.walk              = walk;
      l.coinc_en          = coinc_en;
      l.coinc_min         = coinc_min;
      l.ghost_en          = ghost_en;
      l.ghost_thresh      = ghost_thresh;
      l.ghost_ratio       = ghost_ratio;
      l.ghost_span        = ghost_span;
      l.ghost_tol         = ghost_tol;
      return l;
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
  // Pin records
  // ---------------------------------------------------------------------------
  // Every record carries the cycle in which the signal was high, counted as
  // the testbench cycle counters count the edge that samples it.
  typedef struct {
    longint      cycle;
    int          port;
    bit          seg;
    logic [15:0] data;
    bit          parity;
  } pin_half_t;

  typedef struct {
    longint cycle;
    int     ref_time;
  } pin_strobe_t;

  typedef struct {
    longint cycle;
    int     dither;
    int     row;
  } pin_fire_t;

  typedef struct {
    longint      cycle;
    bit          write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
    bit          slverr;
    logic [31:0] rdata;
  } pin_apb_t;

  typedef struct {
    longint       cycle;
    logic [3:0]   id;
    logic [31:0]  addr;
    int           beats;
    logic [1:0]   resp;
    longint       b_cycle;
    logic [127:0] data[16];
    logic [15:0]  strb[16];
  } pin_burst_t;

  class mlh_pin_log;
    pin_half_t   halves   [$];
    pin_strobe_t strobes  [$];
    pin_fire_t   fires    [$];
    pin_apb_t    apb      [$];
    pin_burst_t  bursts   [$];
    longint      reset_end     = 0;

    // trailer cycle of every packet, added by the testbench before scoring
    longint      closes   [$];

    function void clear(longint cycle);
      closes.delete();
      halves.delete();
      strobes.delete();
      fires.delete();
      apb.delete();
      bursts.delete();
      reset_end = cycle;
    endfunction
  endclass

  // Port overruns as the router pulses them, from mlh_tb_overrun_monitor:
  // the cycle in which the lost event was presented, its port and half, and
  // whether an event was presented on the port in that cycle.
  typedef struct {
    longint cycle;
    int     port;
    int     half;
    bit     presented;
  } pin_overrun_t;

  pin_overrun_t overrun_pins[$];

  // rises of the router's per-half overrun flags, with their cycle
  typedef struct {
    longint cycle;
    int     half;
    int     pixel;
  } pin_overrun_flag_t;

  pin_overrun_flag_t overrun_flag_pins[$];

  typedef struct {
    longint cycle;
    int     port;
    int     half;
    int     pass;
    int     parity;
    int     pixel;
  } overrun_first_t;

  // Pass starts as the router takes them, from the interleaved tests' tap.
  // The pins do not show when an interleaved pass starts, and the parity of
  // a stray strobe and the owner of a tagless fault depend on it.
  typedef struct {
    longint cycle;
    int     row;
    int     pass;
    int     half;
  } pin_pass_start_t;

  pin_pass_start_t pass_start_pins[$];

  // ---------------------------------------------------------------------------
  // Admission decisions seen at the router
  // ---------------------------------------------------------------------------
  typedef struct {
    longint cycle;
    int     port;
    int     pixel;
    int     tag;
    bit     first;
    int     parity;
    int     level;
    int     threshold;
    bit     dropped;
    bit     overrun;
  } admit_rec_t;

  localparam int ADMIT_BANKS = 8;

  class mlh_admit_log;
    admit_rec_t recs        [$];
    int         index       [longint];
    string      level_faults[$];
    longint     takes       [ADMIT_BANKS];
    longint     pops        [ADMIT_BANKS];
    int         max_level   [ADMIT_BANKS];

    function void clear();
      recs.delete();
      index.delete();
      level_faults.delete();
      foreach (takes[b]) begin
        takes[b]     = 0;
        pops[b]      = 0;
        max_level[b] = 0;
      end
    endfunction

    function void add(admit_rec_t r);
      index[r.cycle*16+r.port] = recs.size();
      recs.push_back(r);
    endfunction

    function int at(longint cycle, int port);
      return index.exists(cycle * 16 + port) ? index[cycle*16+port] : -1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Error record
  // ---------------------------------------------------------------------------
  class mlh_err_rec;
    longint        cycle;
    int            source;
    int            code;
    int            parity;
    bit            pixel_ok;
    int            pixel;
    int            unit;
    logic   [31:0] info;
    bit            loose;  // within MARGIN cycles of a snapshot, here or in the next packet
    bit            unordered;  // its cycle is not known from the pins, any place in the packet
    bit            optional;  // may be lost to a full queue or sent

    function new(longint cycle, int source, int code, int parity, int unit, logic [31:0] info,
                 bit pixel_ok = 1'b0, int pixel = 0);
      this.cycle     = cycle;
      this.source    = source;
      this.code      = code;
      this.parity    = parity;
      this.unit      = unit;
      this.info      = info;
      this.pixel_ok  = pixel_ok;
      this.pixel     = pixel;
      this.loose     = 1'b0;
      this.unordered = 1'b0;
      this.optional  = 1'b0;
    endfunction

    function logic [127:0] beat();
      logic [127:0] b;
      b          = '0;
      b[127:124] = BEAT_ERROR;
      b[123:120] = 4'(source);
      b[119:112] = 8'(code);
      b[111:105] = 7'(pixel);
      b[104]     = pixel_ok;
      b[103:96]  = 8'(unit);
      b[95:64]   = info;
      return b;
    endfunction

    function string name();
      return $sformatf(
          "source %0d code %0d unit %0d info 0x%0h parity %0d cycle %0d",
          source,
          code,
          unit,
          info,
          parity,
          cycle
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------
  // Replays the APB transfers seen at the pins against the shadow set, the
  // commit states and the two active sets, one row start at a time.
  class mlh_reg_model;
    int                num_pixels;
    int                num_ports;
    int                num_echoes;
    mlh_row_cfg        shadow;
    mlh_row_cfg        active             [2];
    mlh_row_cfg        checked;
    pin_apb_t          apb                [$];
    int                next;

    // commit state, cycles of the check and of the pending state
    bit                checking;
    bit                pending;
    longint            check_start;
    longint            check_end;
    int                rules_seen;
    int                commit_rules;
    bit                commit_refused;
    int                commit_row;
    longint            commit_start_cycle;
    int                latest_parity;

    // global settings with the cycle they take effect
    longint            link_cycle         [$];
    logic       [31:0] link_value         [$];
    int                row_count;
    logic       [31:0] dma_base;
    int                coinc_hold;
    int                coinc_hold_run;
    logic       [31:0] irq_enable;
    longint            run_start_cycle;
    longint            stats_clear_cycle;

    // expected answers and interrupt events
    int                slverr_errors;
    string             slverr_notes       [$];
    longint            irq_set            [8] [$];
    longint            irq_clear          [8] [$];
    int                ambiguous;

    function new(int num_pixels, int num_ports, int num_echoes);
      this.num_pixels = num_pixels;
      this.num_ports  = num_ports;
      this.num_echoes = num_echoes;
    endfunction

    function void reset(ref pin_apb_t log[$]);
      shadow            = new(num_pixels, num_echoes);
      active[0]         = shadow.copy();
      active[1]         = shadow.copy();
      checked           = null;
      apb               = log;
      next              = 0;
      checking          = 1'b0;
      pending           = 1'b0;
      commit_rules      = 0;
      commit_refused    = 1'b0;
      commit_row        = 0;
      latest_parity     = 1;
      row_count         = 0;
      dma_base          = '0;
      coinc_hold        = COINC_HOLD_RESET;
      coinc_hold_run    = COINC_HOLD_RESET;
      irq_enable        = '0;
      run_start_cycle   = -1;
      stats_clear_cycle = -1;
      slverr_errors     = 0;
      ambiguous         = 0;
      link_cycle.delete();
      link_value.delete();
      link_cycle.push_back(0);
      link_value.push_back(32'h0020_0800);
      foreach (irq_set[i]) begin
        irq_set[i].delete();
        irq_clear[i].delete();
      end
      slverr_notes.delete();
    endfunction

    function bit mapped(logic [11:0] a);
      if (a[1:0] != 0) return 1'b0;
      if (a <= REG_GLB_COINC) return 1'b1;
      if (a >= REG_ROW_COARSE && a <= REG_ROW_GHOST) return 1'b1;
      if (a >= REG_WALK && a < REG_WALK + 12'h100) return 1'b1;
      if (a >= REG_STATS && a < REG_STATS + 12'(4 * NUM_STAT_SLOTS)) return 1'b1;
      if (a >= REG_CAL && int'(a) < int'(REG_CAL) + 4 * num_pixels) return 1'b1;
      return 1'b0;
    endfunction

    function bit read_only(logic [11:0] a);
      return a == REG_ID || a == REG_BUILD || a == REG_STATUS || a == REG_COMMIT_RULES
          || a == REG_COMMIT_ROW || (a >= REG_STATS && a < REG_STATS + 12'(4 * NUM_STAT_SLOTS));
    endfunction

    function bit shadow_reg(logic [11:0] a);
      return (a >= REG_ROW_COARSE && a <= REG_ROW_GHOST)
          || (a >= REG_WALK && a < REG_WALK + 12'h100) || (a >= REG_CAL);
    endfunction

    // commit state at the start of cycle c
    function void settle(longint c);
      if (checking && c > check_end) begin
        checking = 1'b0;
        if (rules_seen != 0) begin
          commit_refused = 1'b1;
          commit_rules   = rules_seen;
          irq_set[IRQ_COMMIT_REFUSED].push_back(check_end);
        end else begin
          pending = 1'b1;
        end
      end
    endfunction

    function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
      logic [31:0] w;
      w = old;
      for (int b = 0; b < 4; b++) if (strb[b]) w[8*b+:8] = data[8*b+:8];
      return w;
    endfunction

    // hold field of a GLB_COINC value that a write may leave
    function bit hold_legal(logic [31:0] value);
      return int'(value[9:0]) >= COINC_HOLD_MIN && int'(value[9:0]) <= COINC_HOLD_MAX;
    endfunction

    // one transfer, completed in cycle t.cycle
    function void transfer(pin_apb_t t);
      bit          refuse;
      logic [11:0] a;
      a = t.addr;
      settle(t.cycle);
      refuse = !mapped(a);
      if (t.write) begin
        if (read_only(a)) refuse = 1'b1;
        if ((checking || pending) && shadow_reg(a)) refuse = 1'b1;
        if ((checking || pending) && a == REG_CTRL && t.strb[0] && t.wdata[CTRL_COMMIT])
          refuse = 1'b1;
        if (a == REG_GLB_COINC && !hold_legal(merge(32'(coinc_hold), t.wdata, t.strb)))
          refuse = 1'b1;
      end
      if (refuse != t.slverr) begin
        slverr_errors++;
        slverr_notes.push_back($sformatf(
                               "%s of 0x%03h in cycle %0d: PSLVERR %0d expected, %0d seen",
                               t.write ? "write" : "read",
                               a,
                               t.cycle,
                               refuse,
                               t.slverr
                               ));
      end
      if (!t.write && !refuse) begin
        logic [31:0] expected;
        bit          known;
        read_value(a, expected, known);
        if (known && expected !== t.rdata) begin
          slverr_errors++;
          slverr_notes.push_back($sformatf(
                                 "read of 0x%03h in cycle %0d: 0x%08h expected, 0x%08h seen",
                                 a,
                                 t.cycle,
                                 expected,
                                 t.rdata
                                 ));
        end
      end
      if (refuse && !t.write) begin
        if (t.rdata !== '0) begin
          slverr_errors++;
          slverr_notes.push_back($sformatf("refused read of 0x%03h returned 0x%08h", a, t.rdata));
        end
      end
      if (!t.write || refuse) return;

      if (a >= REG_ROW_COARSE && a <= REG_ROW_GHOST) begin
        shadow.set_word(a, merge(shadow.word(a), t.wdata, t.strb));
      end else if (a >= REG_WALK && a < REG_WALK + 12'h100) begin
        logic [15:0] old;
        int          i;
        i   = int'(a - REG_WALK) / 4;
        old = 16'(shadow.walk[i]);
        if (t.strb[0]) old[7:0] = t.wdata[7:0];
        if (t.strb[1]) old[15:8] = t.wdata[15:8];
        shadow.walk[i] = int'($signed(old));
      end else if (a >= REG_CAL) begin
        logic [11:0] old;
        int          i;
        i   = int'(a - REG_CAL) / 4;
        old = 12'(shadow.cal[i]);
        if (t.strb[0]) old[7:0] = t.wdata[7:0];
        if (t.strb[1]) old[11:8] = t.wdata[11:8];
        shadow.cal[i] = int'($signed(old));
      end else begin
        case (a)
          REG_CTRL: begin
            if (t.strb[0] && t.wdata[CTRL_RUN_START] && run_start_cycle < 0) begin
              run_start_cycle = t.cycle + 1;
              coinc_hold_run  = coinc_hold;
            end
            if (t.strb[0] && t.wdata[CTRL_STATS_CLEAR]) stats_clear_cycle = t.cycle + 1;
            if (t.strb[0] && t.wdata[CTRL_COMMIT]) begin
              checking           = 1'b1;
              check_start        = t.cycle + 1;
              check_end          = t.cycle + num_pixels + 4;
              commit_start_cycle = t.cycle;
              commit_refused     = 1'b0;
              commit_rules       = 0;
              checked            = shadow.copy();
              rules_seen         = checked.rules(num_echoes);
            end
          end
          REG_IRQ_STATUS: begin
            for (int b = 0; b < 8; b++)
            if (t.strb[0] && t.wdata[b]) irq_clear[b].push_back(t.cycle);
          end
          REG_GLB_LINK: begin
            link_cycle.push_back(t.cycle + 1);
            link_value.push_back(merge(link_value[$], t.wdata, t.strb));
          end
          REG_GLB_ROWS: row_count = int'(merge(32'(row_count), t.wdata, t.strb) & 32'hffff);
          REG_IRQ_ENABLE: irq_enable = merge(irq_enable, t.wdata, t.strb) & 32'hff;
          REG_GLB_DMA_BASE: dma_base = merge(dma_base, t.wdata, t.strb) & 32'hffff_fff0;
          REG_GLB_COINC: coinc_hold = int'(merge(32'(coinc_hold), t.wdata, t.strb) & 32'h3ff);
          default: ;
        endcase
      end
    endfunction

    // read data of the registers whose value does not depend on the datapath
    function void read_value(logic [11:0] a, output logic [31:0] v, output bit known);
      int entry;
      int value;
      known = 1'b1;
      v     = '0;
      entry = (int'(a) & 12'h1ff) / 4;
      if (a >= REG_ROW_COARSE && a <= REG_ROW_GHOST) v = shadow.word(a);
      else if (a >= REG_WALK && a < REG_WALK + 12'h100) begin
        value = shadow.walk[entry];
        v     = value;
      end else if (a >= REG_CAL && int'(a) < int'(REG_CAL) + 4 * num_pixels) begin
        value = shadow.cal[entry];
        v     = value;
      end else
        case (a)
          REG_ID:           v = 32'h4D4C_4801;
          REG_BUILD:        v = {8'd0, 8'd96, 1'b0, 3'(num_echoes), 4'(num_ports), 8'(num_pixels)};
          REG_CTRL:         v = '0;
          REG_IRQ_ENABLE:   v = irq_enable;
          REG_GLB_LINK:     v = link_value[$] & 32'h00ff_ff01;
          REG_GLB_ROWS:     v = 32'(row_count);
          REG_GLB_DMA_BASE: v = dma_base;
          REG_GLB_COINC:    v = 32'(coinc_hold);
          default:          known = 1'b0;
        endcase
    endfunction

    // every transfer that completed before cycle c
    function void advance(longint c);
      while (next < apb.size() && apb[next].cycle < c) begin
        transfer(apb[next]);
        next++;
      end
      settle(c);
    endfunction

    // active set loaded by the row start in cycle c
    function mlh_row_cfg row_start(int row, longint c);
      int parity;
      advance(c);
      parity = row % 2;
      if (checking && check_end + 1 >= c - MARGIN) ambiguous++;
      if (pending && check_end + 1 >= c - MARGIN) ambiguous++;
      if (pending) begin
        active[parity] = checked.copy();
        pending        = 1'b0;
        commit_row     = row;
        irq_set[IRQ_COMMIT_DONE].push_back(c);
      end else begin
        // the set of the latest row start, which is the other parity's inside
        // a run, so a commit holds for every later row of later runs too
        active[parity] = active[latest_parity].copy();
      end
      latest_parity = parity;
      return active[parity];
    endfunction

    function logic [31:0] glb_link(longint c);
      logic [31:0] v;
      v = link_value[0];
      foreach (link_cycle[i]) if (link_cycle[i] <= c) v = link_value[i];
      return v;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Event receiver of one port
  // ---------------------------------------------------------------------------
  typedef enum int {
    RX_EXPECT_UPPER,
    RX_EXPECT_LOWER,
    RX_DROP_LOWER
  } rx_state_e;

  typedef struct {
    longint      cycle;  // lower half on the port
    int          port;
    logic [31:0] word;
  } rx_event_t;

  typedef struct {
    longint cycle;
    int     pixel;
  } rx_pulse_t;

  class mlh_rx_model;
    int               port;
    int               num_pixels;
    rx_state_e        state;
    logic      [15:0] held;
    bit               up;
    int               err_run;
    int               good_run;
    bit               prbs;
    bit               seeded;
    logic      [14:0] prbs_state;
    int               prbs_bad_run;

    int               single;
    int               multi;
    int               slip;
    int               down;
    int               prbs_single;
    int               prbs_multi;

    rx_event_t        forwarded    [$];
    rx_pulse_t        pulses       [$];
    longint           down_at      [$];
    longint           up_at        [$];

    function new(int port, int num_pixels);
      this.port       = port;
      this.num_pixels = num_pixels;
      state           = RX_EXPECT_UPPER;
      up              = 1'b1;
      err_run         = 0;
      good_run        = 0;
      prbs            = 1'b0;
      seeded          = 1'b0;
      prbs_bad_run    = 0;
      single          = 0;
      multi           = 0;
      slip            = 0;
      down            = 0;
      prbs_single     = 0;
      prbs_multi      = 0;
    endfunction

    function bit own(int pixel);
      return pixel < num_pixels && pixel / TB_PIX_PER_PORT == port;
    endfunction

    function void link(longint c, bit error, logic [31:0] glb);
      int limit;
      int recover;
      limit   = int'(glb[15:8]);
      recover = (glb[23:16] == 0) ? 1 : int'(glb[23:16]);
      if (up) begin
        if (error) begin
          err_run++;
          if (limit != 0 && err_run >= limit) begin
            up       = 1'b0;
            err_run  = 0;
            good_run = 0;
            down++;
            down_at.push_back(c);
          end
        end else err_run = 0;
      end else begin
        if (error) good_run = 0;
        else begin
          good_run++;
          if (good_run >= recover) begin
            up       = 1'b1;
            err_run  = 0;
            good_run = 0;
            up_at.push_back(c);
          end
        end
      end
    endfunction

    function void drop_held(longint c);
      int pixel;
      pixel = int'(held[15:9]);
      if (own(pixel)) pulses.push_back('{c, pixel});
    endfunction

    function void half(pin_half_t h, logic [31:0] glb);
      bit good;
      bit mode;
      mode = glb[0];
      if (mode != prbs) begin
        prbs   = mode;
        state  = RX_EXPECT_UPPER;
        seeded = 1'b0;
      end

      if (prbs) begin
        logic [15:0] predicted;
        int          diff;
        if (!seeded) begin
          seeded       = 1'b1;
          prbs_state   = h.data[14:0];
          prbs_bad_run = 0;
          return;
        end
        prbs_state = prbs15_next(prbs_state, predicted);
        diff       = $countones(h.data ^ predicted) + ((^predicted) != h.parity);
        if (diff == 1) begin
          single++;
          prbs_single++;
        end else if (diff > 1) begin
          multi++;
          prbs_multi++;
        end
        link(h.cycle, diff != 0, glb);
        prbs_bad_run = (diff != 0) ? prbs_bad_run + 1 : 0;
        if (prbs_bad_run >= 4) seeded = 1'b0;
        return;
      end

      good = ((^h.data) ^ h.parity) == 1'b0;
      case (state)
        RX_EXPECT_UPPER: begin
          if (!h.seg && good) begin
            held  = h.data;
            state = RX_EXPECT_LOWER;
          end else if (!h.seg) begin
            single++;
            link(h.cycle, 1'b1, glb);
            state = RX_DROP_LOWER;
          end else if (good) begin
            slip++;
            link(h.cycle, 1'b1, glb);
          end else begin
            single++;
            link(h.cycle, 1'b1, glb);
          end
        end
        RX_EXPECT_LOWER: begin
          if (h.seg && good) begin
            logic [31:0] w;
            int          pixel;
            w     = {held, h.data};
            pixel = int'(w[31:25]);
            state = RX_EXPECT_UPPER;
            if (pixel / TB_PIX_PER_PORT != port) begin
              multi++;
              link(h.cycle, 1'b1, glb);
            end else begin
              if (up) forwarded.push_back('{h.cycle, port, w});
              link(h.cycle, 1'b0, glb);
            end
          end else if (h.seg) begin
            single++;
            drop_held(h.cycle);
            link(h.cycle, 1'b1, glb);
            state = RX_EXPECT_UPPER;
          end else if (good) begin
            slip++;
            drop_held(h.cycle);
            link(h.cycle, 1'b1, glb);
            held = h.data;
          end else begin
            single++;
            drop_held(h.cycle);
            link(h.cycle, 1'b1, glb);
            state = RX_DROP_LOWER;
          end
        end
        default: begin
          if (h.seg) state = RX_EXPECT_UPPER;
          else if (good) begin
            held  = h.data;
            state = RX_EXPECT_LOWER;
          end else begin
            single++;
            link(h.cycle, 1'b1, glb);
          end
        end
      endcase
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Shot
  // ---------------------------------------------------------------------------
  class mlh_shot;
    int     index;
    int     tag;
    longint fire;
    int     dither;
    int     row;
    int     pass;
    int     half;
    int     parity;
    int     retire;  // retire time, cycles
    int     timeout;
    int     ref_limit;
    bit     has_strobe;
    longint strobe;
    int     ref_time;
    bit     invalid;
    longint invalid_at;
    int     reason;
    longint live_end;

    // Tags retire in fire order, one a cycle, so a tag that comes due
    // before the one fired ahead of it stays live one cycle past that one.
    function longint last_live();
      return live_end;
    endfunction

    function bit valid();
      return !invalid;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Row of the model
  // ---------------------------------------------------------------------------
  class mlh_row;
    int                     number;
    int                     parity;
    int                     index;
    int                     run;
    mlh_row_cfg             cfg;
    int                     first_shot;
    int                     shots       [ 2];
    int                     valid       [ 2];
    longint                 pass_start  [ 2];
    longint                 first_fire  [ 2];
    longint                 last_fire   [ 2];
    int                     fired       [ 2];
    int                     half        [ 2];

    // per pass and pixel
    int                     hist        [ ]  [LM_COARSE_BINS];
    int                     fine        [ ]  [    LM_WINDOWS] [LM_FINE_BINS];
    int                     tot_sum     [ ]  [    LM_WINDOWS];
    int                     discards    [ 2] [            ];
    bit                     saturated   [ 2] [            ];
    bit                     link_err    [ 2] [            ];
    bit                     overrun     [ 2] [            ];
    int                     denom       [ 2] [            ];
    int                     reject      [ 2] [            ];
    int                     oow         [ 2] [            ];

    // lanes and record
    mlh_lane_coarse         zoom        [];
    mlh_lane_record         record      [];
    int                     found_items;
    logic           [127:0] rec0        [];
    logic           [127:0] rec1        [];
    logic           [127:0] rec2        [];

    function new(int number, mlh_row_cfg cfg, int num_pixels, int first_shot);
      this.number     = number;
      this.parity     = number % 2;
      this.index      = number;
      this.run        = 0;
      this.cfg        = cfg;
      this.first_shot = first_shot;
      shots[0]        = cfg.coarse_shots;
      shots[1]        = cfg.fine_shots;
      hist            = new[num_pixels];
      fine            = new[num_pixels];
      tot_sum         = new[num_pixels];
      zoom            = new[num_pixels];
      record          = new[num_pixels];
      rec0            = new[num_pixels];
      rec1            = new[num_pixels];
      rec2            = new[num_pixels];
      foreach (hist[p]) begin
        foreach (hist[p][b]) hist[p][b] = 0;
        foreach (fine[p][w]) begin
          tot_sum[p][w] = 0;
          foreach (fine[p][w][i]) fine[p][w][i] = 0;
        end
      end
      for (int pass = 0; pass < 2; pass++) begin
        discards[pass]   = new[num_pixels];
        saturated[pass]  = new[num_pixels];
        link_err[pass]   = new[num_pixels];
        overrun[pass]    = new[num_pixels];
        denom[pass]      = new[num_pixels];
        reject[pass]     = new[num_pixels];
        oow[pass]        = new[num_pixels];
        valid[pass]      = 0;
        fired[pass]      = 0;
        pass_start[pass] = -1;
        half[pass]       = pass;
        foreach (discards[pass][p]) begin
          discards[pass][p]  = 0;
          saturated[pass][p] = 1'b0;
          link_err[pass][p]  = 1'b0;
          overrun[pass][p]   = 1'b0;
          reject[pass][p]    = 0;
          oow[pass][p]       = 0;
        end
      end
      found_items = 0;
    endfunction

    function int beats_per_pixel();
      return (cfg.totals_beat || cfg.ghost_en) ? 3 : 2;
    endfunction

    function void add_reject(int pass, int p);
      if (reject[pass][p] < PIX_TOTAL_MAX) reject[pass][p]++;
    endfunction

    function void add_oow(int pass, int p);
      if (oow[pass][p] < PIX_TOTAL_MAX) oow[pass][p]++;
    endfunction

    function bit [7:0] ctx_flags(int pass, int p);
      bit [7:0] f;
      f                 = '0;
      f[FLAG_SATURATED] = saturated[pass][p];
      f[FLAG_DISCARDED] = discards[pass][p] != 0;
      f[FLAG_OVERRUN]   = overrun[pass][p];
      f[FLAG_LINK_ERR]  = link_err[pass][p];
      return f;
    endfunction

    // fine bins of the used window that starts at a step
    function void fine_hist(int p, int start, ref int h[64]);
      foreach (h[i]) h[i] = 0;
      for (int w = 0; w < cfg.windows(); w++)
      if (zoom[p].win_valid[w] && zoom[p].win_start[w] == start)
        foreach (h[i]) h[i] = fine[p][w][i];
    endfunction

    // window of a fine corrected time, -1 when outside every window
    function int window_of(int p, int t);
      int span;
      span = cfg.fine_span();
      for (int w = 0; w < cfg.windows(); w++)
      if (zoom[p].win_valid[w] && t >= zoom[p].win_start[w] && t < zoom[p].win_start[w] + span)
        return w;
      return -1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Totals beat of a pixel record
  // ---------------------------------------------------------------------------
  function automatic logic [127:0] totals_beat(mlh_row row, int p);
    logic [127:0] b;
    b          = '0;
    b[127:121] = 7'(p);
    for (int n = 0; n < LM_WINDOWS; n++) b[68+n] = row.record[p].retro[n];
    b[67:64]   = 4'(row.record[p].ghosts);
    b[63:48]   = 16'(row.reject[0][p]);
    b[47:32]   = 16'(row.reject[1][p]);
    b[31:16]   = 16'(row.oow[0][p]);
    b[15:0]    = 16'(row.oow[1][p]);
    return b;
  endfunction

  // ---------------------------------------------------------------------------
  // Ghost decision of one coarse candidate
  // ---------------------------------------------------------------------------
  typedef struct {
    int row;
    int parity;
    int pixel;
    int cand;
    int bin;
    int prob;
    bit cap;
    int lambda;
    bit retro;
    bit source;
    bit ghost;
  } ghost_note_t;

  // ---------------------------------------------------------------------------
  // Histogram dump burst
  // ---------------------------------------------------------------------------
  class mlh_burst;
    int           row;
    int           pass;
    logic [  3:0] id;
    logic [ 31:0] addr;
    int           beats;
    logic [127:0] data  [16];
  endclass

  // ---------------------------------------------------------------------------
  // Pass of a run, in fire order
  // ---------------------------------------------------------------------------
  typedef struct {
    int     row;
    int     pass;
    int     half;
    longint start;
    longint first_fire;
    longint last_fire;
    int     fired;
  } pass_rec_t;

  // ---------------------------------------------------------------------------
  // Run since reset, with its first row, pass and fire in the model's lists
  // ---------------------------------------------------------------------------
  typedef struct {
    longint start;
    bit     interleaved;
    int     rows;
    longint stop;
    int     hold;
    int     first_row;
    int     first_pass;
    int     first_fire;
    int     expected;
  } run_rec_t;

  // ---------------------------------------------------------------------------
  // Transaction model
  // ---------------------------------------------------------------------------
  // Works from the pin records after the run: receiver, shot table, time
  // correction, admission, bin mapping, the lane model for every pixel, the
  // record beats, error records, statistics, interrupts and the dump bursts.
  class mlh_model;
    int            num_pixels;
    int            num_ports;
    int            num_echoes;
    mlh_reg_model  regs;
    mlh_lane_model lanes;
    mlh_rx_model   rx           [];
    mlh_shot       shots        [$             ];
    mlh_row        rows         [$             ];
    mlh_err_rec    errs         [$             ];
    mlh_burst      bursts       [$             ];
    longint        stats        [NUM_STAT_SLOTS];
    longint        notes_count;
    string         notes        [$             ];
    ghost_note_t   ghost_notes  [$             ];
    bit            port_down_end[];

    // run mode and pass schedule
    bit            interleaved;
    longint        run_start_cycle;
    longint        stop_cycle;
    int            run_rows;
    int            rows_expected;
    longint        pass_wait;
    pass_rec_t     passes         [$];
    string         schedule_misses[$];
    run_rec_t      runs           [$];
    int            run_index;
    int            run_base;
    int            run_end;

    function new(int num_pixels, int num_ports, int num_echoes);
      this.num_pixels = num_pixels;
      this.num_ports  = num_ports;
      this.num_echoes = num_echoes;
      regs            = new(num_pixels, num_ports, num_echoes);
      lanes           = new(num_echoes);
    endfunction

    function void note(string s);
      notes.push_back(s);
    endfunction

    function void raise(longint cycle, int source, int code, int parity, int unit,
                        logic [31:0] info);
      mlh_err_rec e;
      e = new(cycle, source, code, parity, unit, info);
      errs.push_back(e);
    endfunction

    function int pix_per_bank();
      return num_pixels / 8;
    endfunction

    // row and pass of the latest pass start at or before cycle c
    function void pass_at(longint c, output int row, output int pass);
      row  = -1;
      pass = 0;
      foreach (passes[i])
      if (passes[i].start <= c) begin
        row  = passes[i].row;
        pass = passes[i].pass;
      end
    endfunction

    // latest pass start of one half at or before cycle c
    function void half_pass_at(int half, longint c, output int row, output int pass);
      row  = -1;
      pass = 0;
      foreach (passes[i])
      if (passes[i].half == half && passes[i].start <= c) begin
        row  = passes[i].row;
        pass = passes[i].pass;
      end
    endfunction

    // Halves and parities with a live tag in cycle c, or those of the latest
    // pass start when no tag is live. A pass start is taken as the cycle
    // before its first fire, the latest cycle the schedule allows.
    function void live_at(longint c, output bit [1:0] halves, output bit [1:0] parities);
      int row;
      int pass;
      halves   = '0;
      parities = '0;
      foreach (shots[k])
      if (shots[k].fire <= c && c <= shots[k].last_live()) begin
        halves[shots[k].half]     = 1'b1;
        parities[shots[k].parity] = 1'b1;
      end
      if (halves != 0) return;
      pass_at(c, row, pass);
      if (row < 0) begin
        halves[0]   = 1'b1;
        parities[0] = 1'b1;
      end else begin
        halves[rows[row].half[pass]] = 1'b1;
        parities[rows[row].parity]   = 1'b1;
      end
    endfunction

    // a fault near a change of the live set is noted, its owner is open
    function void live_margin(longint c, string what);
      bit [1:0] halves;
      bit [1:0] parities;
      bit [1:0] h;
      bit [1:0] p;
      live_at(c, halves, parities);
      for (longint d = c - MARGIN; d <= c + MARGIN; d++) begin
        live_at(d, h, p);
        if (h != halves || p != parities) begin
          note($sformatf("%s in cycle %0d within %0d cycles of a change of the live tags", what, c,
                         MARGIN));
          return;
        end
      end
    endfunction

    // port-down and relock events, one for each parity that owns the fault
    function void raise_port_event(longint c, int code, int port);
      int       row;
      int       pass;
      int       n;
      bit [1:0] halves;
      bit [1:0] parities;
      if (!mode_at(c)) begin
        pass_at(c, row, pass);
        raise(c, SRC_RX, code, (row < 0) ? 0 : rows[row].parity, port, 0);
        return;
      end
      live_at(c, halves, parities);
      live_margin(c, $sformatf("port %0d %s", port, (code == 1) ? "down" : "relock"));
      n = 0;
      for (int q = 0; q < 2; q++)
      if (parities[q]) begin
        raise(c + n, SRC_RX, code, q, port, 0);
        n++;
      end
    endfunction

    function void schedule_miss(string s);
      schedule_misses.push_back(s);
    endfunction

    function int shot_of(int tag, longint c);
      for (int i = shots.size() - 1; i >= 0; i--)
      if (shots[i].tag == tag && shots[i].fire <= c) return i;
      return -1;
    endfunction

    // --------------------------------------------------------------------------
    // Port overruns
    // --------------------------------------------------------------------------
    // The events lost to a port overrun are taken from the router monitor and
    // matched to the model's events by port and router cycle. Every other
    // outcome of a lost event (statistic, flag, error record, interrupt and
    // the missing histogram count) is predicted here.
    int             overrun_index     [longint];
    bit             overrun_matched   [longint];
    bit             overrun_first     [int];
    overrun_first_t overrun_candidates[$];
    string          overrun_misses    [$];

    function void overrun_begin();
      overrun_index.delete();
      overrun_matched.delete();
      overrun_first.delete();
      overrun_candidates.delete();
      overrun_misses.delete();
      foreach (overrun_pins[i]) begin
        longint key;
        key = overrun_pins[i].cycle * 16 + overrun_pins[i].port;
        overrun_index[key] = i;
        if (!overrun_pins[i].presented)
          overrun_misses.push_back($sformatf(
                                   "overrun on port %0d in cycle %0d without an event presented",
                                   overrun_pins[i].port,
                                   overrun_pins[i].cycle
                                   ));
      end
    endfunction

    // an event admitted to its port FIFO, lost when the monitor saw it lost
    function bit overrun_lost(int port, longint at_router, mlh_shot s, int pixel);
      longint key;
      int     mark;
      key = at_router * 16 + port;
      if (!overrun_index.exists(key)) return 1'b0;
      overrun_matched[key] = 1'b1;
      if (overrun_pins[overrun_index[key]].half != s.half)
        overrun_misses.push_back($sformatf(
                                 "overrun of pixel %0d shot %0d in half %0d, the shot's half is %0d",
                                 pixel,
                                 s.index,
                                 overrun_pins[overrun_index[key]].half,
                                 s.half
                                 ));
      stats[8*port+STAT_P_OVERRUN]++;
      rows[s.row].overrun[s.pass][pixel] = 1'b1;
      regs.irq_set[IRQ_OVERRUN].push_back(at_router + 2);
      mark = (s.row * 2 + s.pass) * 16 + port;
      if (!overrun_first.exists(mark)) begin
        overrun_first[mark] = 1'b1;
        overrun_candidates.push_back('{at_router + 1, port, s.half, s.pass, s.parity, pixel});
      end
      return 1'b1;
    endfunction

    // Each rise of a flag belongs to the latest pass start of its half. The
    // flags set by the model and those that rose must name the same pixels
    // in the same pass.
    function void overrun_flags_check();
      bit seen[int];
      foreach (overrun_flag_pins[i]) begin
        int row;
        int pass;
        int h;
        h = overrun_flag_pins[i].half;
        half_pass_at(h, overrun_flag_pins[i].cycle - 1, row, pass);
        if (row < 0) begin
          overrun_misses.push_back($sformatf(
                                   "pixel %0d overrun flag rose in half %0d before any pass, cycle %0d",
                                   overrun_flag_pins[i].pixel,
                                   h,
                                   overrun_flag_pins[i].cycle
                                   ));
          continue;
        end
        seen[(row*2+pass)*128+overrun_flag_pins[i].pixel] = 1'b1;
        if (!rows[row].overrun[pass][overrun_flag_pins[i].pixel])
          overrun_misses.push_back($sformatf(
                                   "row %0d pixel %0d overrun flag rose in half %0d, no event of it lost",
                                   row,
                                   overrun_flag_pins[i].pixel,
                                   h
                                   ));
      end
      foreach (rows[r])
      for (int pass = 0; pass < 2; pass++)
      for (int p = 0; p < num_pixels; p++)
      if (rows[r].overrun[pass][p] && !seen.exists((r*2+pass)*128+p))
        overrun_misses.push_back($sformatf(
                                 "row %0d pixel %0d lost an event in half %0d, its flag did not rise",
                                 r,
                                 p,
                                 rows[r].half[pass]
                                 ));
    endfunction

    // one error event a port and half, sent one a cycle, lowest port and half first
    function void overrun_end();
      longint now;
      int     pending[$];
      int     next;
      foreach (overrun_pins[i]) begin
        longint key;
        key = overrun_pins[i].cycle * 16 + overrun_pins[i].port;
        if (!overrun_matched.exists(key))
          overrun_misses.push_back($sformatf(
                                   "overrun on port %0d in cycle %0d of no event the model admits",
                                   overrun_pins[i].port,
                                   overrun_pins[i].cycle
                                   ));
      end
      overrun_flags_check();

      overrun_candidates.sort() with (item.cycle);
      next = 0;
      now  = 0;
      while (next < overrun_candidates.size() || pending.size() > 0) begin
        int best;
        if (pending.size() == 0 && overrun_candidates[next].cycle > now)
          now = overrun_candidates[next].cycle;
        while (next < overrun_candidates.size() && overrun_candidates[next].cycle <= now) begin
          pending.push_back(next);
          next++;
        end
        best = 0;
        foreach (pending[i]) begin
          int a;
          int b;
          a = overrun_candidates[pending[i]].port * 2 + overrun_candidates[pending[i]].half;
          b = overrun_candidates[pending[best]].port * 2 + overrun_candidates[pending[best]].half;
          if (a < b) best = i;
        end
        begin
          mlh_err_rec     e;
          overrun_first_t f;
          f = overrun_candidates[pending[best]];
          e = new(now + 1, SRC_ROUTER, 1, f.parity, f.port, 32'(f.half + 2 * f.pass), 1'b1,
                  f.pixel);
          errs.push_back(e);
        end
        pending.delete(best);
        now++;
      end
    endfunction

    // --------------------------------------------------------------------------
    // Whole run
    // --------------------------------------------------------------------------
    function void run(mlh_pin_log log);
      foreach (stats[i]) stats[i] = 0;
      shots.delete();
      rows.delete();
      errs.delete();
      bursts.delete();
      notes.delete();
      ghost_notes.delete();
      passes.delete();
      schedule_misses.delete();
      regs.reset(log.apb);

      build_rows(log);
      receive(log);
      match_strobes(log);
      route();
      lane_pass();
      predict_dumps();
      regs.advance(64'h7fff_ffff_ffff);
      stats[STAT_SHOTS]         = shots.size();
      stats[STAT_PASS_WAIT]     = pass_wait;
      stats[STAT_INVALID_SHOTS] = 0;
      foreach (shots[i]) if (shots[i].invalid) stats[STAT_INVALID_SHOTS]++;
      if (regs.ambiguous > 0)
        note($sformatf(
             "%0d commit decisions within %0d cycles of a row start", regs.ambiguous, MARGIN));
    endfunction

    // --------------------------------------------------------------------------
    // Runs
    // --------------------------------------------------------------------------
    // Every run start and stop written since reset, each start with its mode
    // and the row count and hold written before it. The first start is
    // selected until the fires show the runs.
    run_rec_t run_writes [$];
    longint   stop_writes[$];

    function void scan_run(mlh_pin_log log);
      int rows_written;
      int hold_written;
      run_writes.delete();
      stop_writes.delete();
      runs.delete();
      rows_written = 0;
      hold_written = COINC_HOLD_RESET;
      foreach (log.apb[i]) begin
        pin_apb_t t;
        t = log.apb[i];
        if (!t.write || t.slverr) continue;
        if (t.addr == REG_GLB_ROWS)
          rows_written = int'(regs.merge(32'(rows_written), t.wdata, t.strb) & 32'hffff);
        if (t.addr == REG_GLB_COINC)
          hold_written = int'(regs.merge(32'(hold_written), t.wdata, t.strb) & 32'h3ff);
        if (t.addr != REG_CTRL || !t.strb[0]) continue;
        if (t.wdata[CTRL_RUN_START]) begin
          run_rec_t w;
          w.start       = t.cycle + 1;
          w.interleaved = t.wdata[CTRL_INTERLEAVE];
          w.rows        = rows_written;
          w.stop        = -1;
          w.hold        = hold_written;
          w.first_row   = 0;
          w.first_pass  = 0;
          w.first_fire  = 0;
          w.expected    = 0;
          run_writes.push_back(w);
        end
        if (t.wdata[CTRL_RUN_STOP]) stop_writes.push_back(t.cycle + 1);
      end
      interleaved     = 1'b0;
      run_start_cycle = -1;
      stop_cycle      = -1;
      run_rows        = rows_written;
      run_index       = 0;
      run_base        = 0;
      run_end         = 0;
      if (run_writes.size() > 0) begin
        interleaved     = run_writes[0].interleaved;
        run_start_cycle = run_writes[0].start;
        run_rows        = run_writes[0].rows;
        foreach (stop_writes[j])
        if (stop_writes[j] > run_start_cycle) begin
          stop_cycle = stop_writes[j];
          break;
        end
      end
    endfunction

    // The run whose row 0 fires in fire i. It is the first start written
    // after the run before it ended, at its last trailer, since a start
    // while a run is in progress is ignored.
    function longint run_after(mlh_pin_log log, int i);
      longint after;
      after = log.fires[i-1].cycle;
      if (rows.size() - 1 < closes.size() && closes[rows.size()-1] > after)
        after = closes[rows.size()-1];
      return after;
    endfunction

    function int run_write(mlh_pin_log log, int i);
      longint after;
      after = (runs.size() > 0) ? run_after(log, i) : -1;
      foreach (run_writes[j])
      if (run_writes[j].start > after
          && (runs.size() == 0 || run_writes[j].start < log.fires[i].cycle))
        return j;
      return -1;
    endfunction

    // Fire i of row 0 belongs to a new run once every row of this run has
    // fired all its shots, since a run ends only after its last fine pass.
    function bit new_run(mlh_pin_log log, int i);
      if (runs.size() == 0) return 1'b1;
      if (log.fires[i].row != 0 || rows.size() <= run_base) return 1'b0;
      for (int n = run_base; n < rows.size(); n++)
      if (rows[n].fired[0] + rows[n].fired[1] < rows[n].cfg.coarse_shots + rows[n].cfg.fine_shots)
        return 1'b0;
      return 1'b1;
    endfunction

    function void open_run(mlh_pin_log log, int i);
      run_rec_t r;
      longint   after;
      int       k;
      after = (runs.size() > 0) ? run_after(log, i) : -1;
      k     = run_write(log, i);
      if (k >= 0) begin
        r = run_writes[k];
        if (runs.size() > 0 && r.start <= after + MARGIN)
          note($sformatf("run start in cycle %0d within %0d cycles of the end of the run before",
                         r.start, MARGIN));
      end else if (runs.size() > 0) begin
        schedule_miss($sformatf("row 0 fires again in cycle %0d with no run start since cycle %0d",
                                log.fires[i].cycle, after));
        r       = runs[$];
        r.start = log.fires[i].cycle - ROW_START_LEAD;
      end else begin
        r.start       = -1;
        r.interleaved = 1'b0;
        r.rows        = run_rows;
        r.hold        = regs.coinc_hold;
      end
      r.stop       = -1;
      r.first_row  = rows.size();
      r.first_pass = passes.size();
      r.first_fire = i;
      r.expected   = 0;
      runs.push_back(r);
      select_run(runs.size() - 1);
    endfunction

    // the stop of each run, written after its start and before the next
    function void finish_runs();
      foreach (runs[k]) begin
        runs[k].stop = -1;
        foreach (stop_writes[j])
        if (stop_writes[j] > runs[k].start
            && (k + 1 == runs.size() || stop_writes[j] < runs[k+1].start)) begin
          runs[k].stop = stop_writes[j];
          break;
        end
      end
    endfunction

    // settings of run k for the schedule rules
    function void select_run(int k);
      run_index       = k;
      interleaved     = runs[k].interleaved;
      run_start_cycle = runs[k].start;
      run_rows        = runs[k].rows;
      stop_cycle      = runs[k].stop;
      run_base        = runs[k].first_row;
      run_end         = (k + 1 < runs.size()) ? runs[k+1].first_row : rows.size();
      rows_expected   = runs[k].expected;
    endfunction

    // mode of the latest run started by cycle c
    function bit mode_at(longint c);
      bit m;
      m = (runs.size() > 0) ? runs[0].interleaved : interleaved;
      foreach (runs[k]) if (runs[k].start >= 0 && runs[k].start <= c) m = runs[k].interleaved;
      return m;
    endfunction

    // Rows the runs must send: the row count of a run that was not stopped,
    // or the rows the schedule started. The last run takes the row count
    // as last written.
    function int expected_rows();
      int total;
      if (runs.size() == 0) return regs.row_count;
      total = 0;
      foreach (runs[k]) begin
        int count;
        int fired;
        count = (k + 1 == runs.size()) ? regs.row_count : runs[k].rows;
        fired = ((k + 1 < runs.size()) ? runs[k+1].first_row : rows.size()) - runs[k].first_row;
        if (runs[k].stop >= 0) total += runs[k].expected;
        else if (count != 0) total += count;
        else total += fired;
      end
      return total;
    endfunction

    // Row start of the row whose first fire is fire i. An interleaved row
    // is chosen in the cycle after the fire before it, or after the run
    // start for the first row, and pulses in the cycle after no row of its
    // parity is open. It does not wait for its half, so it may lead its first
    // fire by more than three cycles.
    function longint row_start_cycle(mlh_pin_log log, int i);
      longint c;
      longint latest;
      latest = log.fires[i].cycle - ROW_START_LEAD;
      if (!interleaved) return latest;
      if (i == runs[$].first_fire) c = (run_start_cycle >= 0) ? run_start_cycle + 2 : latest;
      else c = interleaved_start(log.fires[i].row, log.fires[i-1].cycle);
      return (c < latest) ? c : latest;
    endfunction

    // row start of interleaved row n of the selected run, chosen after the
    // fire in cycle last
    longint closes[$];

    function longint interleaved_start(int n, longint last);
      longint c;
      int     g;
      c = last + 2;
      g = run_base + n - 2;
      if (n >= 2 && g < closes.size() && closes[g] + 2 > c) c = closes[g] + 2;
      return c;
    endfunction

    // Shots, rows and their active sets. The row of each shot is the fire
    // row seen with it, and a row takes coarse_shots and then fine_shots.
    function void build_rows(mlh_pin_log log);
      int count[int];
      scan_run(log);
      closes = log.closes;
      pass_wait = 0;
      foreach (log.fires[i]) begin
        pin_fire_t f;
        int        r;
        int        k;
        int        pass;
        mlh_row    row;
        mlh_shot   s;
        f = log.fires[i];
        if (new_run(log, i)) open_run(log, i);
        r = run_base + f.row;
        if (f.row < 0 || r > rows.size()) begin
          schedule_miss($sformatf("fire %0d in cycle %0d names row %0d, row %0d is the next new row",
                                  i, f.cycle, f.row, rows.size() - run_base));
          r = rows.size();
        end
        if (r == rows.size()) begin
          mlh_row_cfg c;
          c         = regs.row_start(r - run_base, row_start_cycle(log, i));
          row       = new(r - run_base, c, num_pixels, i);
          row.index = r;
          row.run   = run_index;
          rows.push_back(row);
          count[r] = 0;
        end
        row = rows[r];
        k   = count[r];
        count[r]++;
        pass = (k < row.cfg.coarse_shots) ? 0 : 1;
        if (k == row.cfg.coarse_shots + row.cfg.fine_shots)
          schedule_miss($sformatf("row %0d fires more than its %0d and %0d shots, cycle %0d", r,
                                  row.cfg.coarse_shots, row.cfg.fine_shots, f.cycle));

        // a new pass, its half and the laser idle time before it
        if (passes.size() == 0 || passes[$].row != r || passes[$].pass != pass) begin
          pass_rec_t n;
          if (row.pass_start[pass] >= 0)
            schedule_miss($sformatf("%s pass of row %0d fires again in cycle %0d",
                                    pass ? "fine" : "coarse", r, f.cycle));
          n.row        = r;
          n.pass       = pass;
          n.half       = interleaved ? (passes.size() - runs[$].first_pass) % 2 : pass;
          n.start      = f.cycle - 1;
          n.first_fire = f.cycle;
          n.last_fire  = f.cycle;
          n.fired      = 0;
          if (interleaved && passes.size() > runs[$].first_pass) begin
            longint gap;
            int     period;
            period = (row.cfg.shot_period == 0) ? 1 : row.cfg.shot_period;
            gap    = f.cycle - log.fires[i-1].cycle;
            if (gap > period) pass_wait += gap - period;
          end
          passes.push_back(n);
          if (row.pass_start[pass] < 0) begin
            row.pass_start[pass] = n.start;
            row.first_fire[pass] = f.cycle;
            row.half[pass]       = n.half;
          end
        end
        passes[$].last_fire = f.cycle;
        passes[$].fired++;
        row.last_fire[pass] = f.cycle;
        row.fired[pass]++;

        s            = new();
        s.index      = i;
        s.tag        = i % TB_TAGS;
        s.fire       = f.cycle;
        s.dither     = f.dither;
        s.row        = r;
        s.pass       = pass;
        s.half       = passes[$].half;
        s.parity     = r % 2;
        s.retire     = (row.cfg.retire_time == 0) ? 1 : row.cfg.retire_time;
        s.timeout    = (row.cfg.ref_timeout == 0) ? 1 : row.cfg.ref_timeout;
        s.ref_limit  = row.cfg.ref_limit;
        s.has_strobe = 1'b0;
        s.invalid    = 1'b0;
        s.reason     = -1;
        s.live_end   = s.fire + s.retire - 1;
        if (shots.size() > 0 && shots[$].live_end >= s.live_end) s.live_end = shots[$].live_end + 1;
        shots.push_back(s);
      end
      finish_runs();
      check_fire_rules();
      check_schedule();
      foreach (runs[k]) if (runs[k].interleaved) begin
        take_pass_starts();
        break;
      end
    endfunction

    // Interleaved pass starts from the tap where there is one, each with the
    // half the schedule gives it. Without a tap the start stays the cycle
    // before the first fire.
    function void take_pass_starts();
      int next;
      if (pass_start_pins.size() == 0) return;
      next = 0;
      foreach (passes[i]) begin
        pin_pass_start_t t;
        string           name;
        mlh_row          row;
        row  = rows[passes[i].row];
        name = $sformatf("%s pass of row %0d", passes[i].pass ? "fine" : "coarse", row.number);
        if (next >= pass_start_pins.size()) begin
          schedule_miss($sformatf("%s fired, no pass start seen", name));
          continue;
        end
        t = pass_start_pins[next];
        next++;
        if (t.row != row.number || t.pass != passes[i].pass || t.half != passes[i].half) begin
          schedule_miss($sformatf("%s in half %0d: pass start of %s pass of row %0d in half %0d seen",
                                  name, passes[i].half, t.pass ? "fine" : "coarse", t.row,
                                  t.half));
          continue;
        end
        if (t.cycle >= passes[i].first_fire) begin
          schedule_miss($sformatf("%s: pass start in cycle %0d, first fire in cycle %0d", name,
                                  t.cycle, passes[i].first_fire));
          continue;
        end
        if (!runs[row.run].interleaved) continue;
        passes[i].start = t.cycle;
        row.pass_start[passes[i].pass] = t.cycle;
      end
    endfunction

    // shot period within a pass, or across the run when interleaved, and no
    // tag fired again while it is live
    function void check_fire_rules();
      int bad;
      bad = 0;
      for (int i = 1; i < shots.size() && bad < 5; i++) begin
        mlh_shot s;
        mlh_shot p;
        int      period;
        s      = shots[i];
        p      = shots[i-1];
        period = (rows[s.row].cfg.shot_period == 0) ? 1 : rows[s.row].cfg.shot_period;
        if (rows[s.row].run == rows[p.row].run
            && (runs[rows[s.row].run].interleaved || (p.row == s.row && p.pass == s.pass))
            && s.fire - p.fire < period) begin
          schedule_miss($sformatf("shot %0d fired %0d cycles after the one before, shot period %0d",
                                  i, s.fire - p.fire, period));
          bad++;
        end
        if (i >= TB_TAGS && s.fire <= shots[i-TB_TAGS].last_live()) begin
          schedule_miss($sformatf("shot %0d fired tag %0d in cycle %0d, live until cycle %0d", i,
                                  s.tag, s.fire, shots[i-TB_TAGS].last_live()));
          bad++;
        end
      end
    endfunction

    // Whether a row is left to start at a row start that falls between
    // cycles lo and hi: 0 no, 1 yes, 2 open because the stop lands within
    // MARGIN of that span.
    function int row_left(int next, longint lo, longint hi);
      if (run_rows != 0 && next >= run_rows) return 0;
      if (stop_cycle < 0 || stop_cycle > hi + MARGIN) return 1;
      if (stop_cycle < lo - MARGIN) return 0;
      return 2;
    endfunction

    // the decision on row n against the rows that fired
    function void decide(int n, longint lo, longint hi);
      int left;
      bit fired;
      left  = row_left(n, lo, hi);
      fired = n < run_end - run_base;
      if (left == 2) begin
        note($sformatf("stop in cycle %0d within %0d cycles of the start decision of row %0d",
                       stop_cycle, MARGIN, n));
      end else if (left != fired) begin
        schedule_miss($sformatf("row %0d %s, %s expected (decision in cycles %0d to %0d, stop %0d)",
                                n, fired ? "started" : "never started",
                                left ? "a start" : "no start", lo, hi, stop_cycle));
      end
      if ((left == 1 || fired) && rows_expected < n + 1) rows_expected = n + 1;
    endfunction

    // Pass order of each run by the schedule rules, against the passes that
    // fired, and the shot count of each pass.
    function void check_schedule();
      foreach (runs[k]) begin
        select_run(k);
        check_run_schedule();
        runs[k].expected = rows_expected;
      end
      if (runs.size() > 0) select_run(runs.size() - 1);
    endfunction

    // the selected run, its rows numbered from 0
    function void check_run_schedule();
      int     order[$];
      int     r;
      int     count;
      int     first;
      int     fired;
      mlh_row in_run[$];
      count = run_end - run_base;
      for (int n = 0; n < count; n++) in_run.push_back(rows[run_base+n]);
      first         = runs[run_index].first_pass;
      fired         = ((run_index + 1 < runs.size()) ? runs[run_index+1].first_pass :
                       passes.size()) - first;
      rows_expected = (count > 0) ? 1 : 0;
      r             = 0;
      while (r < count) begin
        mlh_row row;
        row = in_run[r];
        order.push_back(2 * r);
        if (!interleaved || row.cfg.dump_coarse) begin
          // the next row waits for this row's fine pass end
          order.push_back(2 * r + 1);
          decide(r + 1, row.last_fire[1] + 1, (r + 1 < count) ? in_run[r+1].first_fire[0] -
                 ROW_START_LEAD : row.last_fire[1] + row.cfg.retire_time + 16);
          r++;
          continue;
        end

        // the partner row is chosen after the coarse pass of the first row
        decide(r + 1, interleaved_start(r + 1, row.last_fire[0]),
               interleaved_start(r + 1, row.last_fire[0]));
        if (r + 1 >= count) begin
          order.push_back(2 * r + 1);
          r++;
          continue;
        end
        if (!in_run[r+1].cfg.dump_coarse) begin
          order.push_back(2 * r + 2);
          order.push_back(2 * r + 1);
        end else begin
          order.push_back(2 * r + 1);
          order.push_back(2 * r + 2);
        end
        order.push_back(2 * r + 3);
        if (in_run[r+1].cfg.dump_coarse)
          decide(r + 2, in_run[r+1].last_fire[1] + 1, (r + 2 < count) ?
                 in_run[r+2].first_fire[0] - ROW_START_LEAD :
                 in_run[r+1].last_fire[1] + in_run[r+1].cfg.retire_time + 16);
        else
          decide(r + 2, interleaved_start(r + 2, in_run[r+1].last_fire[1]),
                 interleaved_start(r + 2, in_run[r+1].last_fire[1]));
        r += 2;
      end

      for (int i = 0; i < order.size() || i < fired; i++) begin
        string expected;
        string seen;
        expected = (i < order.size()) ? $sformatf(
            "%s pass of row %0d", (order[i] % 2) ? "fine" : "coarse", order[i] / 2) : "no pass";
        seen = (i < fired) ? $sformatf("%s pass of row %0d", passes[first+i].pass ? "fine" :
                                       "coarse", rows[passes[first+i].row].number) : "no pass";
        if (expected != seen)
          schedule_miss($sformatf("pass %0d of run %0d: %s expected, %s fired", i, run_index,
                                  expected, seen));
        if (i < fired) begin
          int n;
          n = passes[first+i].pass ? rows[passes[first+i].row].cfg.fine_shots
              : rows[passes[first+i].row].cfg.coarse_shots;
          if (passes[first+i].fired != n)
            schedule_miss($sformatf("%s: %0d shots fired, %0d set", seen, passes[first+i].fired,
                                    n));
        end
      end
    endfunction

    // receivers on the pin halves
    function void receive(mlh_pin_log log);
      rx = new[num_ports];
      foreach (rx[p]) rx[p] = new(p, num_pixels);
      foreach (log.halves[i]) begin
        pin_half_t h;
        h = log.halves[i];
        if (h.port < num_ports) rx[h.port].half(h, regs.glb_link(h.cycle + 1));
      end
      port_down_end = new[num_ports];
      foreach (rx[p]) begin
        stats[8*p+STAT_P_SINGLE]      = rx[p].single;
        stats[8*p+STAT_P_MULTI]       = rx[p].multi;
        stats[8*p+STAT_P_SLIP]        = rx[p].slip;
        stats[8*p+STAT_P_DOWN]        = rx[p].down;
        stats[8*p+STAT_P_PRBS_SINGLE] = rx[p].prbs_single;
        stats[8*p+STAT_P_PRBS_MULTI]  = rx[p].prbs_multi;
        port_down_end[p]              = !rx[p].up;
        foreach (rx[p].down_at[k]) begin
          raise_port_event(rx[p].down_at[k] + DOWN_DELAY, 1, p);
          regs.irq_set[IRQ_PORT_DOWN].push_back(rx[p].down_at[k] + DOWN_DELAY);
        end
        foreach (rx[p].up_at[k]) raise_port_event(rx[p].up_at[k] + DOWN_DELAY, 2, p);
      end
    endfunction

    // reference strobes to their shots, stray strobes
    function void match_strobes(mlh_pin_log log);
      foreach (log.strobes[i]) begin
        pin_strobe_t st;
        int          taken;
        st    = log.strobes[i];
        taken = -1;
        foreach (shots[k]) begin
          mlh_shot s;
          s = shots[k];
          if (s.has_strobe || s.fire > st.cycle) continue;
          if (st.cycle > s.fire + s.timeout - 1 || st.cycle > s.last_live()) continue;
          taken = k;
          break;
        end
        if (taken >= 0) begin
          shots[taken].has_strobe = 1'b1;
          shots[taken].strobe     = st.cycle;
          shots[taken].ref_time   = st.ref_time;
        end else begin
          int row;
          int pass;
          stats[STAT_STRAY_STROBES]++;
          pass_at(st.cycle, row, pass);
          raise(st.cycle + 1, SRC_SEQ, 2, (row < 0) ? 0 : rows[row].parity, 0, 0);
          if (mode_at(st.cycle))
            foreach (passes[k])
            if (passes[k].start >= st.cycle - MARGIN && passes[k].start <= st.cycle + MARGIN)
              note($sformatf("stray strobe in cycle %0d within %0d cycles of a pass start",
                             st.cycle, MARGIN));
        end
      end

      // timeout and reference limit, early events come in route()
      foreach (shots[k]) begin
        mlh_shot s;
        s = shots[k];
        if (!s.has_strobe) begin
          s.invalid    = 1'b1;
          s.invalid_at = s.fire + s.timeout - 1;
          s.reason     = 0;
        end else if (s.ref_time > s.ref_limit) begin
          s.invalid    = 1'b1;
          s.invalid_at = s.strobe;
          s.reason     = 2;
        end
      end
    endfunction

    // --------------------------------------------------------------------------
    // Time correction, admission and bin mapping
    // --------------------------------------------------------------------------
    function void route();
      rx_event_t ev      [$];
      rx_pulse_t pulses  [$];
      int        state   [int];  // pixel-shot state by shot x 128 + pixel
      bit        marked  [int];
      longint    d0      []                                               [$];
      longint    d1      []                                               [$];
      longint    early_at[int];
      int        boundary[$];

      overrun_begin();
      for (int q = 0; q < num_pixels; q++) if (boundary_port(q) >= 0) boundary.push_back(q);

      // router view of the down intervals
      d0 = new[num_ports];
      d1 = new[num_ports];
      foreach (rx[p]) begin
        foreach (rx[p].down_at[k]) begin
          d0[p].push_back(rx[p].down_at[k] + DOWN_DELAY);
          d1[p].push_back(
              (k < rx[p].up_at.size()) ? rx[p].up_at[k] + DOWN_DELAY - 1 : 64'h7fff_ffff_ffff);
        end
        foreach (rx[p].forwarded[k]) ev.push_back(rx[p].forwarded[k]);
        foreach (rx[p].pulses[k]) pulses.push_back(rx[p].pulses[k]);
      end
      ev.sort() with (item.cycle);

      // shots marked by a down interval, down shots and link flags
      foreach (shots[k]) begin
        mlh_shot s;
        s = shots[k];
        for (int p = 0; p < num_ports; p++) begin
          bit hit;
          hit = 1'b0;
          foreach (d0[p][j]) begin
            if (d0[p][j] <= s.last_live() && d1[p][j] >= s.fire) hit = 1'b1;
            if (d0[p][j] <= s.last_live() + MARGIN && d1[p][j] + MARGIN >= s.fire
                && !(d0[p][j] + MARGIN <= s.last_live() && d1[p][j] >= s.fire + MARGIN))
              note($sformatf(
                   "shot %0d span within %0d cycles of a down interval of port %0d",
                   s.index,
                   MARGIN,
                   p
                   ));
          end
          if (!hit) continue;
          marked[k*num_ports+p] = 1'b1;
          for (int q = p * TB_PIX_PER_PORT; q < (p + 1) * TB_PIX_PER_PORT && q < num_pixels; q++)
          rows[s.row].link_err[s.pass][q] = 1'b1;
          if (rows[s.row].cfg.coinc_en)
            foreach (boundary[j])
            if (boundary_port(boundary[j]) == p) rows[s.row].link_err[s.pass][boundary[j]] = 1'b1;
        end
      end

      // time correction, early events first so that invalid shots are known
      foreach (ev[i]) begin
        longint  look;
        int      k;
        mlh_shot s;
        look = ev[i].cycle + LOOKUP_DELAY;
        k    = shot_of(int'(ev[i].word[3:1]), look);
        if (k < 0 || look > shots[k].last_live()) continue;
        s = shots[k];
        if (s.invalid && s.invalid_at < look) continue;
        if (!s.has_strobe || s.strobe >= look) begin
          if (!s.invalid || s.invalid_at > look) begin
            s.invalid    = 1'b1;
            s.invalid_at = look;
            s.reason     = 1;
          end
        end
      end

      foreach (shots[k]) begin
        mlh_shot s;
        s = shots[k];
        if (s.invalid)
          raise(s.invalid_at + 1, SRC_SEQ, 1, s.parity, 0, 32'(s.tag) | (32'(s.reason) << 4));
        else rows[s.row].valid[s.pass]++;
      end

      coinc_mark(ev);

      // events through time correction and admission to the banks
      admit_start();
      foreach (ev[i]) begin
        longint         look;
        longint         at_router;
        int             k;
        int             pixel;
        int             key;
        mlh_shot        s;
        mlh_row         row;
        logic    [31:0] w;
        int             ctime;
        bit             first;
        int             seen;
        w     = ev[i].word;
        pixel = int'(w[31:25]);
        first = w[0];
        look  = ev[i].cycle + LOOKUP_DELAY;
        k     = shot_of(int'(w[3:1]), look);
        if (k < 0 || look > shots[k].last_live()) begin
          stats[STAT_LATE_EVENTS]++;
          continue;
        end
        s = shots[k];
        if (s.invalid && s.invalid_at <= look) begin
          stats[STAT_INVALID_EVENTS]++;
          continue;
        end
        at_router = look + ROUTER_DELAY;
        row       = rows[s.row];
        seen      = admit_seen(ev[i].port, at_router, pixel, int'(w[3:1]), first);
        key = k * 128 + pixel;
        if (!state.exists(key)) state[key] = 0;
        if (marked.exists(k * num_ports + ev[i].port)) begin
          // a down interval before this event closed the pixel-shot
          foreach (d0[ev[i].port][j])
          if (d0[ev[i].port][j] <= at_router && d1[ev[i].port][j] >= s.fire) state[key] = 3;
        end
        if (row.cfg.coinc_en && boundary_port(pixel) >= 0
            && marked.exists(k * num_ports + boundary_port(pixel))) begin
          // the neighbor port was down, which closes the boundary pixel-shot
          int np;
          np = boundary_port(pixel);
          foreach (d0[np][j]) if (d0[np][j] <= at_router && d1[np][j] >= s.fire) state[key] = 3;
        end
        case (state[key])
          0: begin
            if (!first) begin
              state[key] = 3;
              stats[STAT_ORPHANS]++;
              admit_outcome(seen, 1'b1);
              continue;
            end
            if (admit_refused(seen, row)) begin
              state[key] = 2;
              admit_outcome(seen, 1'b1);
              continue;
            end
            state[key] = 1;
          end
          1: ;
          2: begin
            admit_outcome(seen, 1'b1);
            continue;
          end
          default: begin
            stats[STAT_ORPHANS]++;
            admit_outcome(seen, 1'b1);
            continue;
          end
        endcase
        admit_outcome(seen, 1'b0);

        // coincidence marker, admitted events inside the coarse range without a
        // partner go to the reject total, the others on to bin mapping
        if (coinc_entered.exists(i) && !coinc_final.exists(i)) begin
          row.add_reject(s.pass, pixel);
          stats[STAT_COINC_REJECTS]++;
          if (seen >= 0) admit_rejected[seen] = 1'b1;
          continue;
        end

        if (overrun_lost(ev[i].port, at_router, s, pixel)) continue;

        // bin mapping
        ctime = int'(w[24:10]) - s.dither - s.ref_time;
        bin(row, s.pass, pixel, ctime - row.cfg.cal[pixel], int'(w[9:4]));
      end

      admit_finish();

      // discards at retire of each valid shot
      foreach (shots[k]) begin
        mlh_shot s;
        s = shots[k];
        if (s.invalid) continue;
        for (int port = 0; port < num_ports; port++)
        if (marked.exists(k * num_ports + port)) stats[8*port+STAT_P_DOWN_SHOTS]++;
        for (int p = 0; p < num_pixels; p++) begin
          int key;
          bit lost;
          key  = k * 128 + p;
          lost = marked.exists(k * num_ports + p / TB_PIX_PER_PORT);
          if (rows[s.row].cfg.coinc_en && boundary_port(p) >= 0
              && marked.exists(k * num_ports + boundary_port(p)))
            lost = 1'b1;
          if (state.exists(key) && state[key] >= 2) lost = 1'b1;
          if (!lost) continue;
          if (rows[s.row].discards[s.pass][p] < 2047) rows[s.row].discards[s.pass][p]++;
          stats[STAT_DISCARDS]++;
        end
      end

      // receiver link pulses into the accumulating pass, interleaved into
      // every half with a live tag
      foreach (pulses[i]) begin
        int       row;
        int       pass;
        longint   c;
        bit [1:0] halves;
        bit [1:0] parities;
        c = pulses[i].cycle + DOWN_DELAY;
        if (!mode_at(c)) begin
          pass_at(c, row, pass);
          if (row >= 0) link_flag(row, pass, pulses[i].pixel);
          continue;
        end
        live_at(c, halves, parities);
        live_margin(c, $sformatf("link error of pixel %0d", pulses[i].pixel));
        for (int h = 0; h < 2; h++)
        if (halves[h]) begin
          half_pass_at(h, c, row, pass);
          if (row >= 0) link_flag(row, pass, pulses[i].pixel);
        end
      end

      overrun_end();
    endfunction

    // --------------------------------------------------------------------------
    // Coincidence filter
    // --------------------------------------------------------------------------
    // Port whose group borders pixel q on its far side, -1 for a pixel inside
    // its group or at a row end.
    function int boundary_port(int q);
      if (q % TB_PIX_PER_PORT == TB_PIX_PER_PORT - 1 && q + 1 < num_pixels)
        return q / TB_PIX_PER_PORT + 1;
      if (q % TB_PIX_PER_PORT == 0 && q > 0) return q / TB_PIX_PER_PORT - 1;
      return -1;
    endfunction

    // a link error of a pixel also flags its neighbors in a filtered row
    function void link_flag(int row, int pass, int p);
      rows[row].link_err[pass][p] = 1'b1;
      if (!rows[row].cfg.coinc_en) return;
      if (p > 0) rows[row].link_err[pass][p-1] = 1'b1;
      if (p + 1 < num_pixels) rows[row].link_err[pass][p+1] = 1'b1;
    endfunction

    // events that entered a compare line, and those whose mark became final,
    // by their index in the event list of route(); coinc_events counts the
    // coincident ones and coinc_outside those final at entry
    bit     coinc_entered[int];
    bit     coinc_final  [int];
    int     coinc_pairs;
    int     coinc_events;
    int     coinc_outside;

    typedef struct {
      int     index;
      int     shot;
      int     pixel;
      int     ctime;
      longint cycle;
    } coinc_entry_t;

    // Every event of a filtered row with a usable tag enters; partners are
    // taken from the pin cycles of the lower halves and the calibrated times.
    function void coinc_mark(ref rx_event_t ev[$]);
      coinc_entry_t entries[$];
      int           by_pixel[int][$];
      int           hold;
      coinc_entered.delete();
      coinc_final.delete();
      coinc_pairs   = 0;
      coinc_events  = 0;
      coinc_outside = 0;
      hold          = regs.coinc_hold_run;

      foreach (ev[i]) begin
        longint       look;
        int           k;
        int           pixel;
        mlh_shot      s;
        mlh_row       row;
        coinc_entry_t e;
        look = ev[i].cycle + LOOKUP_DELAY;
        k    = shot_of(int'(ev[i].word[3:1]), look);
        if (k < 0 || look > shots[k].last_live()) continue;
        s = shots[k];
        if (s.invalid && s.invalid_at <= look) continue;
        row = rows[s.row];
        if (!row.cfg.coinc_en) continue;
        pixel   = int'(ev[i].word[31:25]);
        e.index = i;
        e.shot  = k;
        e.pixel = pixel;
        e.ctime = int'(ev[i].word[24:10]) - s.dither - s.ref_time - row.cfg.cal[pixel];
        e.cycle = ev[i].cycle;

        // outside the coarse range the mark is final at entry, never a reject
        if (e.ctime < 0 || e.ctime >= row.cfg.coarse_range()) begin
          coinc_final[i] = 1'b1;
          coinc_outside++;
        end
        by_pixel[k*128+pixel].push_back(entries.size());
        entries.push_back(e);
        coinc_entered[i] = 1'b1;
      end

      foreach (entries[n]) begin
        coinc_entry_t e;
        mlh_row       row;
        int           sides;
        int           need;
        e     = entries[n];
        row   = rows[shots[e.shot].row];
        hold  = (row.run == 0) ? regs.coinc_hold_run : runs[row.run].hold;
        sides = 0;
        for (int side = -1; side <= 1; side += 2) begin
          int q;
          int key;
          bit found;
          q     = e.pixel + side;
          key   = e.shot * 128 + q;
          found = 1'b0;
          if (q < 0 || q >= num_pixels || !by_pixel.exists(key)) continue;
          foreach (by_pixel[key][m]) begin
            coinc_entry_t o;
            longint       gap;
            int           diff;
            o    = entries[by_pixel[key][m]];
            gap  = (o.cycle > e.cycle) ? o.cycle - e.cycle : e.cycle - o.cycle;
            diff = (o.ctime > e.ctime) ? o.ctime - e.ctime : e.ctime - o.ctime;
            if (gap < hold && diff <= row.cfg.coinc_window) begin
              found = 1'b1;
              if (side > 0) coinc_pairs++;
            end
          end
          sides += found;
        end
        need = (e.pixel == 0 || e.pixel == num_pixels - 1) ? 1 : row.cfg.coinc_min;
        if (sides >= need) begin
          coinc_final[e.index] = 1'b1;
          coinc_events++;
        end
      end
    endfunction

    // --------------------------------------------------------------------------
    // Admission from the decisions seen at the router
    // --------------------------------------------------------------------------
    // Without a log the model refuses at threshold 0 and admits otherwise.
    // With one, each first event of an idle pixel-shot takes the decision
    // seen, which is checked against the threshold rule at the level seen.
    mlh_admit_log admissions;
    bit           admit_used   [];
    int           admit_decided[$];
    int           admit_shifted;
    string        admit_faults [$];
    bit           admit_rejected[int];

    function void admit_fault(string s);
      admit_faults.push_back(s);
    endfunction

    function void admit_start();
      admit_decided.delete();
      admit_faults.delete();
      admit_rejected.delete();
      admit_shifted = 0;
      if (admissions == null) return;
      admit_used = new[admissions.recs.size()];
      foreach (admissions.level_faults[i]) admit_fault(admissions.level_faults[i]);
    endfunction

    // record of an event at the router, at its nominal cycle or within MARGIN
    function int admit_seen(int port, longint cycle, int pixel, int tag, bit first);
      if (admissions == null) return -1;
      for (int d = 0; d <= MARGIN; d++)
      for (int sign = 1; sign >= -1; sign -= 2) begin
        int         k;
        admit_rec_t a;
        if (d == 0 && sign < 0) continue;
        k = admissions.at(cycle + sign * d, port);
        if (k < 0 || admit_used[k]) continue;
        a = admissions.recs[k];
        if (a.pixel != pixel || a.tag != tag || a.first != first) continue;
        admit_used[k] = 1'b1;
        if (d != 0) admit_shifted++;
        return k;
      end
      admit_fault($sformatf("port %0d pixel %0d tag %0d first %0d due at the router in cycle %0d, not seen",
                            port, pixel, tag, first, cycle));
      return -1;
    endfunction

    function bit admit_refused(int k, mlh_row row);
      admit_rec_t a;
      if (admissions == null || k < 0) return row.cfg.queue_threshold == 0;
      a = admissions.recs[k];
      admit_decided.push_back(k);
      if (a.threshold != row.cfg.queue_threshold)
        admit_fault($sformatf(
                    "cycle %0d port %0d pixel %0d: threshold %0d at the router, row %0d has %0d",
                    a.cycle, a.port, a.pixel, a.threshold, row.number, row.cfg.queue_threshold));
      if (a.dropped != (a.level >= row.cfg.queue_threshold))
        admit_fault($sformatf(
                    "cycle %0d port %0d pixel %0d tag %0d row %0d: level %0d, threshold %0d, %s expected, %s seen",
                    a.cycle, a.port, a.pixel, a.tag, row.number, a.level, row.cfg.queue_threshold,
                    (a.level >= row.cfg.queue_threshold) ? "refused" : "admitted",
                    a.dropped ? "refused" : "admitted"));
      return a.dropped;
    endfunction

    // every event at the router, delivered or dropped as the model has it
    function void admit_outcome(int k, bit dropped);
      admit_rec_t a;
      if (admissions == null || k < 0) return;
      a = admissions.recs[k];
      if (a.dropped != dropped)
        admit_fault($sformatf("cycle %0d port %0d pixel %0d tag %0d first %0d: %s expected, %s seen",
                              a.cycle, a.port, a.pixel, a.tag, a.first,
                              dropped ? "dropped" : "delivered", a.dropped ? "dropped" : "delivered"));
    endfunction

    // decisions with no event of the model, and delivered events by bank
    function void admit_finish();
      longint delivered[ADMIT_BANKS];
      int     extra;
      if (admissions == null) return;
      if (admit_shifted > 0)
        note($sformatf("%0d events seen at the router off their nominal cycle", admit_shifted));
      extra = 0;
      foreach (delivered[b]) delivered[b] = 0;
      foreach (admit_used[k]) begin
        admit_rec_t a;
        a = admissions.recs[k];
        if (!a.dropped && !a.overrun && !admit_rejected.exists(k))
          delivered[a.pixel%ADMIT_BANKS]++;
        if (admit_used[k]) continue;
        extra++;
        if (extra <= 5)
          admit_fault($sformatf("cycle %0d port %0d pixel %0d tag %0d seen at the router, no such event",
                                a.cycle, a.port, a.pixel, a.tag));
      end
      for (int b = 0; b < ADMIT_BANKS; b++)
      if (delivered[b] != admissions.takes[b] || delivered[b] != admissions.pops[b])
        admit_fault($sformatf("bank %0d: %0d events delivered, %0d taken by its queue, %0d left it",
                              b, delivered[b], admissions.takes[b], admissions.pops[b]));
    endfunction

    // coarse events go straight to the histogram, fine ones wait for the zoom
    int fine_time[$];
    int fine_tot [$];
    int fine_pix [$];
    int fine_row [$];

    function void bin(mlh_row row, int pass, int pixel, int t, int tot);
      if (pass == 0) begin
        if (t >= 0 && t < row.cfg.coarse_range()) begin
          int b;
          b = t >> (4 + row.cfg.coarse_width);
          stats[STAT_BINNED]++;
          if (row.hist[pixel][b] == COUNT_MAX) begin
            row.saturated[0][pixel] = 1'b1;
            stats[STAT_SATURATIONS]++;
          end else row.hist[pixel][b]++;
        end else begin
          stats[STAT_OUT_OF_WINDOW]++;
          row.add_oow(0, pixel);
        end
      end else begin
        fine_time.push_back(t);
        fine_tot.push_back(tot);
        fine_pix.push_back(pixel);
        fine_row.push_back(row.index);
      end
    endfunction

    // --------------------------------------------------------------------------
    // Lanes, zoom windows, fine bins and records
    // --------------------------------------------------------------------------
    function void lane_pass();
      foreach (rows[r]) begin
        mlh_row      row;
        mlh_lane_cfg lcfg;
        row  = rows[r];
        lcfg = row.cfg.lane();
        lcfg.num_pixels = num_pixels;
        for (int p = 0; p < num_pixels; p++) begin
          row.denom[0][p] = (row.valid[0] - row.discards[0][p]) & 2047;
          row.zoom[p] = lanes.coarse(lcfg, row.hist[p], row.denom[0][p], row.ctx_flags(0, p), p,
                                     row.reject[0][p]);
        end
        lanes.ghost_row(lcfg, row.zoom);
        ghost_pass(row);
      end

      // fine events into the predicted windows
      foreach (fine_time[i]) begin
        mlh_row row;
        int     p;
        int     w;
        row = rows[fine_row[i]];
        p   = fine_pix[i];
        w   = row.window_of(p, fine_time[i]);
        if (w < 0) begin
          stats[STAT_OUT_OF_WINDOW]++;
          row.add_oow(1, p);
          continue;
        end
        begin
          int b;
          b = (fine_time[i] - row.zoom[p].win_start[w]) >> row.cfg.fine_width;
          stats[STAT_BINNED]++;
          if (row.fine[p][w][b] == COUNT_MAX) begin
            row.saturated[1][p] = 1'b1;
            stats[STAT_SATURATIONS]++;
          end else row.fine[p][w][b]++;
          row.tot_sum[p][w] += fine_tot[i];
          if (row.tot_sum[p][w] > TOT_SUM_MAX) row.tot_sum[p][w] = TOT_SUM_MAX;
        end
      end
      fine_time.delete();
      fine_tot.delete();
      fine_pix.delete();
      fine_row.delete();

      foreach (rows[r]) begin
        mlh_row      row;
        mlh_lane_cfg lcfg;
        row  = rows[r];
        lcfg = row.cfg.lane();
        lcfg.num_pixels = num_pixels;
        for (int p = 0; p < num_pixels; p++) begin
          mlh_lane_record rec;
          logic [127:0] b0;
          logic [127:0] b1;
          row.denom[1][p] = (row.valid[1] - row.discards[1][p]) & 2047;
          rec = lanes.fine(lcfg, row.zoom[p], row.fine[p], row.tot_sum[p], row.denom[1][p],
                           row.ctx_flags(1, p));
          row.record[p] = rec;
          for (int w = 0; w < row.cfg.windows(); w++) row.found_items += rec.window[w].found;
          b0 = '0;
          b1 = '0;
          b0[127:121] = 7'(p);
          b0[120:118] = 3'(rec.echoes);
          b0[117:110] = 8'(row.number);
          b0[51:0] = rec.slot[0];
          if (num_echoes > 1) b0[103:52] = rec.slot[1];
          b1[127:112] = 16'(rec.ambient);
          b1[111:104] = rec.flags;
          if (num_echoes > 2) begin
            b1[51:0]   = rec.slot[2];
            b1[103:52] = rec.slot[3];
          end
          row.rec0[p] = b0;
          row.rec1[p] = b1;
          row.rec2[p] = totals_beat(row, p);
        end
        stats[STAT_ECHOES] += row.found_items;

        // zero denominators, one event a pixel and pass during its readout;
        // the readout goes by local pixel, so that orders the groups
        for (int pass = 0; pass < 2; pass++)
        for (int p = 0; p < num_pixels; p++) begin
          mlh_err_rec e;
          if (row.denom[pass][p] != 0 || row.fired[pass] == 0) continue;
          e = new(
              row.last_fire[pass] + row.cfg.retire_time + 8 + (p / 8),
              SRC_LANE,
              1,
              row.parity,
              p % 8,
              pass,
              1'b1,
              p
          );
          e.unordered = 1'b1;
          errs.push_back(e);
        end
      end
    endfunction

    // ghost statistic and one note a valid candidate of a ghost row
    function void ghost_pass(mlh_row row);
      for (int p = 0; p < num_pixels; p++) begin
        mlh_lane_coarse z;
        z = row.zoom[p];
        stats[STAT_GHOSTS] += z.ghosts;
        if (!row.cfg.ghost_en) continue;
        for (int j = 0; j < LM_CANDS; j++) begin
          if (!z.cand_valid[j]) continue;
          ghost_notes.push_back('{
              row: row.number,
              parity: row.parity,
              pixel: p,
              cand: j,
              bin: z.cand_bin[j],
              prob: z.cand_prob[j],
              cap: z.cand_cap[j],
              lambda: z.cand_lambda[j],
              retro: z.cand_retro[j],
              source: z.cand_source[j],
              ghost: z.cand_ghost[j]
          });
        end
      end
    endfunction

    // --------------------------------------------------------------------------
    // Dump bursts, in readout order
    // --------------------------------------------------------------------------
    function void predict_dumps();
      logic [31:0] base;
      base = regs.dma_base & 32'hffff_ff00;
      foreach (rows[r]) begin
        mlh_row row;
        row = rows[r];
        for (int pass = 0; pass < 2; pass++) begin
          int nwin;
          int words;
          if (pass == 0 && !row.cfg.dump_coarse) continue;
          if (pass == 1 && !row.cfg.dump_fine) continue;
          nwin  = (pass == 0) ? 1 : row.cfg.windows();
          words = (pass == 0) ? (row.cfg.coarse_count() + 1) / 2 : (row.cfg.fine_count() + 1) / 2;
          for (int lpix = 0; lpix < pix_per_bank(); lpix++)
          for (int w = 0; w < nwin; w++)
          for (int first = 0; first < words; first += 8) begin
            mlh_burst bu;
            int       n;
            bu = new();
            n = (words - first > 8) ? 8 : words - first;
            bu.row = r;
            bu.pass = pass;
            bu.id = {1'b0, 1'(row.number >> 1), 1'(pass), 1'(row.number)};
            bu.addr = base + 32'(row.parity * 32'h40000) + ((pass == 1) ? 32'h20000 : 0)
                + 32'(((pass == 0) ? lpix * 256 : lpix * 128 + w * 32) + first) * 32;
            bu.beats = 2 * n;
            for (int k = 0; k < n; k++)
            for (int b = 0; b < 2; b++) begin
              logic [127:0] d;
              for (int lane = 0; lane < 8; lane++) begin
                int bank;
                int i;
                int p;
                int v;
                bank = 4 * b + lane / 2;
                i    = 2 * (first + k) + lane % 2;
                p    = lpix * 8 + bank;
                if (pass == 0) v = (i < row.cfg.coarse_count()) ? row.hist[p][i] : 0;
                else v = (i < row.cfg.fine_count()) ? row.fine[p][w][i] : 0;
                d[16*lane+:16] = 16'(v);
              end
              bu.data[2*k+b] = d;
            end
            bursts.push_back(bu);
          end
        end
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Header of a row
  // ---------------------------------------------------------------------------
  function automatic logic [127:0] header_beat(mlh_row row, int num_pixels, int num_echoes);
    logic [127:0] h;
    h          = '0;
    h[127:124] = BEAT_HEADER;
    h[123:108] = 16'(row.number);
    h[107]     = row.parity[0];
    h[106:96]  = 11'(row.valid[0]);
    h[95:85]   = 11'(row.valid[1]);
    h[84:75]   = 10'(row.cfg.coarse_bins);
    h[74:73]   = 2'(row.cfg.coarse_width);
    h[72:66]   = 7'(row.cfg.fine_bins);
    h[65:64]   = 2'(row.cfg.fine_width);
    h[63:56]   = 8'(num_pixels - 1);
    h[55:53]   = 3'(num_echoes);
    h[52]      = row.cfg.interp_parabola;
    // the filter settings of an unfiltered row read as zero, as in release 1.1
    h[51]      = row.cfg.coinc_en;
    h[50:49]   = row.cfg.coinc_en ? 2'(row.cfg.coinc_min) : 2'd0;
    h[48:41]   = row.cfg.coinc_en ? 8'(row.cfg.coinc_window) : 8'd0;
    h[40]      = row.cfg.totals_beat || row.cfg.ghost_en;
    if (row.cfg.ghost_en) begin
      h[39]    = 1'b1;
      h[38:35] = 4'(row.cfg.ghost_span);
      h[34:32] = 3'(row.cfg.ghost_tol);
      h[31:24] = 8'(row.cfg.ghost_ratio);
      h[23:12] = 12'(row.cfg.ghost_thresh);
    end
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
  // Compares every beat of every packet, every dump burst, the statistics,
  // the interrupt status and the APB answers against the model, field by
  // field, and prints each mismatch with its row, pixel and field.
  class mlh_scoreboard;
    int num_pixels;
    int num_echoes;
    int mismatches  = 0;
    int packets     = 0;
    int compared    = 0;
    int max_print   = 30;
    bit quiet       = 1'b0;
    int row_misses  [int];

    function new(int num_pixels, int num_echoes);
      this.num_pixels = num_pixels;
      this.num_echoes = num_echoes;
    endfunction

    function void miss(int row, int pixel, string field, longint expected, longint seen);
      mismatches++;
      row_misses[row] = row_misses.exists(row) ? row_misses[row] + 1 : 1;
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
      compared++;
      if (expected != seen) miss(row, pixel, name, expected, seen);
    endfunction

    function void slot_fields(int r, int p, int s, logic [51:0] e, logic [51:0] g);
      string n;
      n = $sformatf("slot %0d ", s);
      field(r, p, {n, "range"}, e[51:33], g[51:33]);
      field(r, p, {n, "intensity"}, e[32:17], g[32:17]);
      field(r, p, {n, "pulse width"}, e[16:11], g[16:11]);
      field(r, p, {n, "confidence"}, e[10:3], g[10:3]);
      field(r, p, {n, "edge"}, e[2], g[2]);
      field(r, p, {n, "clamped"}, e[1], g[1]);
      field(r, p, {n, "saturated"}, e[0], g[0]);
    endfunction

    // one packet, framing and every field; errs holds the records expected
    // in it, loose ones may be here or in the next packet of the parity
    function void check_packet(mlh_row row, ref logic [127:0] beats[$], ref bit lasts[$],
                               input int first, input int count, ref mlh_err_rec errs[$],
                               input int lost);
      logic [127:0] h;
      logic [127:0] expected;
      int           r;
      int           n_err;
      int           per;
      bit           used     [$];
      packets++;
      r   = row.index;
      per = row.beats_per_pixel();
      if (count < per * num_pixels + 2) begin
        miss(r, -1, "packet beats", per * num_pixels + 2, count);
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
      field(r, -1, "header coinc_en", expected[51], h[51]);
      field(r, -1, "header coinc_min", expected[50:49], h[50:49]);
      field(r, -1, "header coinc_window", expected[48:41], h[48:41]);
      field(r, -1, "header three beats", expected[40], h[40]);
      field(r, -1, "header ghost_en", expected[39], h[39]);
      field(r, -1, "header ghost_span", expected[38:35], h[38:35]);
      field(r, -1, "header ghost_tol", expected[34:32], h[34:32]);
      field(r, -1, "header ghost_ratio", expected[31:24], h[31:24]);
      field(r, -1, "header ghost_thresh", expected[23:12], h[23:12]);
      field(r, -1, "header reserved", 0, h[11:0]);
      if (lasts[first]) miss(r, -1, "TLAST in the header", 0, 1);

      // pixel records
      for (int p = 0; p < num_pixels; p++) begin
        logic [127:0] b0;
        logic [127:0] b1;
        logic [127:0] e0;
        logic [127:0] e1;
        b0 = beats[first+1+per*p];
        b1 = beats[first+2+per*p];
        e0 = row.rec0[p];
        e1 = row.rec1[p];
        field(r, p, "record pixel", e0[127:121], b0[127:121]);
        field(r, p, "echo count", e0[120:118], b0[120:118]);
        field(r, p, "record row bits", e0[117:110], b0[117:110]);
        field(r, p, "record reserved", 0, b0[109:104]);
        slot_fields(r, p, 0, e0[51:0], b0[51:0]);
        slot_fields(r, p, 1, e0[103:52], b0[103:52]);
        slot_fields(r, p, 2, e1[51:0], b1[51:0]);
        slot_fields(r, p, 3, e1[103:52], b1[103:52]);
        field(r, p, "ambient", e1[127:112], b1[127:112]);
        field(r, p, "flag no_denom", e1[104+FLAG_NO_DENOM], b1[104+FLAG_NO_DENOM]);
        field(r, p, "flag live_clamp", e1[104+FLAG_LIVE_CLAMP], b1[104+FLAG_LIVE_CLAMP]);
        field(r, p, "flag ambient_fallback", e1[104+FLAG_FALLBACK], b1[104+FLAG_FALLBACK]);
        field(r, p, "flag saturated", e1[104+FLAG_SATURATED], b1[104+FLAG_SATURATED]);
        field(r, p, "flag discarded", e1[104+FLAG_DISCARDED], b1[104+FLAG_DISCARDED]);
        field(r, p, "flag overrun", e1[104+FLAG_OVERRUN], b1[104+FLAG_OVERRUN]);
        field(r, p, "flag link_err", e1[104+FLAG_LINK_ERR], b1[104+FLAG_LINK_ERR]);
        field(r, p, "flag truncated", e1[104+FLAG_TRUNCATED], b1[104+FLAG_TRUNCATED]);
        if (lasts[first+1+per*p] || lasts[first+2+per*p]) miss(r, p, "TLAST in a record", 0, 1);
        if (per == 3) begin
          logic [127:0] b2;
          logic [127:0] e2;
          b2 = beats[first+3+per*p];
          e2 = row.rec2[p];
          field(r, p, "totals pixel", e2[127:121], b2[127:121]);
          field(r, p, "totals reserved", 0, b2[120:72]);
          for (int n = 0; n < 4; n++)
          field(r, p, $sformatf("slot %0d retroreflector", n), e2[68+n], b2[68+n]);
          field(r, p, "ghost count", e2[67:64], b2[67:64]);
          field(r, p, "coarse reject total", e2[63:48], b2[63:48]);
          field(r, p, "fine reject total", e2[47:32], b2[47:32]);
          field(r, p, "coarse out-of-window total", e2[31:16], b2[31:16]);
          field(r, p, "fine out-of-window total", e2[15:0], b2[15:0]);
          if (lasts[first+3+per*p]) miss(r, p, "TLAST in a record", 0, 1);
        end
      end

      // error records, in order, loose ones where they fall
      foreach (errs[i]) used.push_back(1'b0);
      n_err = count - 2 - per * num_pixels;
      begin
        int next;
        next = 0;
        for (int i = first + 1 + per * num_pixels; i < first + count - 1; i++) begin
          bit hit;
          hit = 1'b0;
          if (lasts[i]) miss(r, -1, "TLAST in an error record", 0, 1);
          // the next expected record, or one presented within the margin of it
          for (int k = 0; k < errs.size() && !hit; k++) begin
            if (used[k] || errs[k].beat() != beats[i]) continue;
            if (k > next && next < errs.size() && !errs[k].loose && !errs[k].unordered
                && !errs[k].optional && errs[k].cycle > errs[next].cycle + MARGIN)
              continue;
            used[k] = 1'b1;
            hit = 1'b1;
          end
          while (next < errs.size() && (used[next] || errs[next].unordered || errs[next].optional))
          next++;
          compared++;
          if (!hit) begin
            mismatches++;
            if (!quiet && mismatches <= max_print)
              $error("row %0d error record 0x%032h not expected here", r, beats[i]);
          end
        end
      end
      foreach (errs[k]) begin
        if (used[k] || errs[k].loose || errs[k].optional) continue;
        mismatches++;
        if (!quiet && mismatches <= max_print)
          $error("row %0d error record missing: %s", r, errs[k].name());
      end
      for (int k = errs.size() - 1; k >= 0; k--) if (used[k] || errs[k].optional) errs.delete(k);

      // trailer
      h = beats[first+count-1];
      field(r, -1, "trailer type", BEAT_TRAILER, h[127:124]);
      field(r, -1, "trailer row", row.number & 16'hffff, h[123:108]);
      field(r, -1, "trailer error records", n_err, h[107:92]);
      field(r, -1, "trailer lost records", lost, h[91:76]);
      field(r, -1, "trailer reserved", 0, h[75:0]);
      field(r, -1, "trailer TLAST", 1, lasts[first+count-1]);
    endfunction
  endclass

endpackage
