// =============================================================================
// mlh_regmap_pkg.sv : register addresses, fields and commit rules
// =============================================================================

package mlh_regmap_pkg;

  import mlh_pkg::*;

  // ---------------------------------------------------------------------------
  // Control and status registers
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT_RULES = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT_ROW = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_GLB_LINK = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_GLB_ROWS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_GLB_DMA_BASE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_GLB_COINC = 12'h02C;

  // ---------------------------------------------------------------------------
  // Shadow row registers, committed to the active sets
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] REG_ROW_COARSE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_FINE = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_TIMING = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_REF = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_SHOT = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_PILEUP = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_AMBIENT = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_PEAK = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_TAPS_LO = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_TAPS_HI = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_DUMP = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_COINC = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_GHOST = 12'h070;
  localparam int NUM_ROW_REGS = 13;

  // ---------------------------------------------------------------------------
  // Tables and statistics, one 32-bit word an entry
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] WALK_BASE = 12'h400;
  localparam logic [APB_ADDR_W-1:0] STATS_BASE = 12'h600;
  localparam logic [APB_ADDR_W-1:0] CAL_BASE = 12'h800;

  // ---------------------------------------------------------------------------
  // Register fields, as least significant bit and width
  // ---------------------------------------------------------------------------
  localparam int ID_VALUE = 32'h4D4C_4801;

  localparam int BUILD_PIXELS_LSB = 0;
  localparam int BUILD_PIXELS_W = 8;
  localparam int BUILD_PORTS_LSB = 8;
  localparam int BUILD_PORTS_W = 4;
  localparam int BUILD_ECHOES_LSB = 12;
  localparam int BUILD_ECHOES_W = 3;
  localparam int BUILD_STATS_LSB = 16;
  localparam int BUILD_STATS_W = 8;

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
  localparam int STATUS_PORT_DOWN_LSB = 8;
  localparam int STATUS_PORT_DOWN_W = 8;
  localparam int STATUS_ROW_LSB = 16;
  localparam int STATUS_ROW_W = 16;

  localparam int COMMIT_ROW_W = 16;

  localparam int GLB_PRBS_MODE = 0;
  localparam int GLB_LINK_ERR_LIMIT_LSB = 8;
  localparam int GLB_LINK_ERR_LIMIT_W = 8;
  localparam int GLB_LINK_RECOVER_LSB = 16;
  localparam int GLB_LINK_RECOVER_W = 8;
  localparam int GLB_ROW_COUNT_LSB = 0;
  localparam int GLB_ROW_COUNT_W = 16;
  localparam int GLB_DMA_BASE_LSB = 4;  // beat aligned
  localparam int GLB_DMA_BASE_W = 28;
  localparam int GLB_COINC_HOLD_LSB = 0;
  localparam int GLB_COINC_HOLD_W = COINC_HOLD_W;

  localparam int ROW_COARSE_BINS_LSB = 0;
  localparam int ROW_COARSE_BINS_W = COARSE_BINS_W;
  localparam int ROW_COARSE_WIDTH_LSB = 12;
  localparam int ROW_COARSE_WIDTH_W = 2;
  localparam int ROW_COARSE_SHOTS_LSB = 16;
  localparam int ROW_COARSE_SHOTS_W = SHOTS_W;
  localparam int ROW_FINE_BINS_LSB = 0;
  localparam int ROW_FINE_BINS_W = FINE_BINS_W;
  localparam int ROW_FINE_WIDTH_LSB = 8;
  localparam int ROW_FINE_WIDTH_W = 2;
  localparam int ROW_NUM_WINDOWS_LSB = 12;
  localparam int ROW_NUM_WINDOWS_W = 3;
  localparam int ROW_FINE_SHOTS_LSB = 16;
  localparam int ROW_FINE_SHOTS_W = SHOTS_W;
  localparam int ROW_SHOT_PERIOD_LSB = 0;
  localparam int ROW_SHOT_PERIOD_W = CYCLES_W;
  localparam int ROW_RETIRE_TIME_LSB = 16;
  localparam int ROW_RETIRE_TIME_W = CYCLES_W;
  localparam int ROW_REF_TIMEOUT_LSB = 0;
  localparam int ROW_REF_TIMEOUT_W = CYCLES_W;
  localparam int ROW_REF_LIMIT_LSB = 16;
  localparam int ROW_REF_LIMIT_W = STAMP_W;
  localparam int ROW_DITHER_MASK_LSB = 0;
  localparam int ROW_DITHER_MASK_W = DITHER_W;
  localparam int ROW_QUEUE_THRESHOLD_LSB = 8;
  localparam int ROW_QUEUE_THRESHOLD_W = 6;
  localparam int ROW_COARSE_SPADS_LSB = 0;
  localparam int ROW_COARSE_SPADS_W = SPADS_LOG_W;
  localparam int ROW_FINE_SPADS_LSB = 4;
  localparam int ROW_FINE_SPADS_W = SPADS_LOG_W;
  localparam int ROW_FINE_DEAD_SPAN_LSB = 8;
  localparam int ROW_FINE_DEAD_SPAN_W = FINE_BINS_W;
  localparam int ROW_COARSE_DEAD_SPAN_LSB = 16;
  localparam int ROW_COARSE_DEAD_SPAN_W = COARSE_BINS_W;
  localparam int ROW_AMBIENT_MIN_LSB = 0;
  localparam int ROW_AMBIENT_MIN_W = COARSE_BINS_W;
  localparam int ROW_MIN_SIGNAL_LSB = 16;
  localparam int ROW_MIN_SIGNAL_W = 16;
  localparam int ROW_NUM_TAPS_LSB = 0;
  localparam int ROW_NUM_TAPS_W = 4;
  localparam int ROW_INTERP_PARABOLA = 8;
  localparam int ROW_K_THRESH_LSB = 16;
  localparam int ROW_K_THRESH_W = 16;
  localparam int ROW_DUMP_COARSE = 0;
  localparam int ROW_DUMP_FINE = 1;
  localparam int ROW_COINC_EN = 0;
  localparam int ROW_COINC_MIN_LSB = 4;
  localparam int ROW_COINC_MIN_W = 2;
  localparam int ROW_COINC_WINDOW_LSB = 8;
  localparam int ROW_COINC_WINDOW_W = COINC_WINDOW_W;
  localparam int ROW_TOTALS_BEAT = 16;
  localparam int ROW_GHOST_EN = 0;
  localparam int ROW_GHOST_TOL_LSB = 4;
  localparam int ROW_GHOST_TOL_W = GHOST_TOL_W;
  localparam int ROW_GHOST_SPAN_LSB = 8;
  localparam int ROW_GHOST_SPAN_W = GHOST_SPAN_W;
  localparam int ROW_GHOST_RATIO_LSB = 12;
  localparam int ROW_GHOST_RATIO_W = GHOST_RATIO_W;
  localparam int ROW_GHOST_THRESH_LSB = 20;
  localparam int ROW_GHOST_THRESH_W = PHOTON_W;

  // ---------------------------------------------------------------------------
  // Commit rules, one bit of COMMIT_RULES each
  // ---------------------------------------------------------------------------
  localparam int NUM_RULES = 15;
  localparam int RULE_COARSE_BINS = 0;
  localparam int RULE_FINE_BINS = 1;
  localparam int RULE_COARSE_SHOTS = 2;
  localparam int RULE_FINE_SHOTS = 3;
  localparam int RULE_WINDOWS = 4;
  localparam int RULE_TAPS = 5;
  localparam int RULE_SPADS = 6;
  localparam int RULE_RANGE = 7;
  localparam int RULE_REF_TIMEOUT = 8;
  localparam int RULE_RETIRE = 9;
  localparam int RULE_FINE_SPAN = 10;
  localparam int RULE_DEAD_SPAN = 11;
  localparam int RULE_MIN_SIGNAL = 12;
  localparam int RULE_COINC = 13;
  localparam int RULE_GHOST = 14;

  // the lanes keep a running dead-span sum over at most this many coarse bins
  localparam int DEAD_SPAN_MAX = 128;

  localparam int SPADS_LOG2_MAX = 4;
  localparam int RANGE_SUM_W = 19;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam logic [COARSE_BINS_W-1:0] RST_COARSE_BINS = 10'd256;
  localparam logic [1:0] RST_COARSE_WIDTH = 2'd1;  // 2 ns
  localparam logic [SHOTS_W-1:0] RST_COARSE_SHOTS = 11'd64;
  localparam logic [FINE_BINS_W-1:0] RST_FINE_BINS = 7'd32;
  localparam logic [1:0] RST_FINE_WIDTH = 2'd1;  // 125 ps
  localparam logic [SHOTS_W-1:0] RST_FINE_SHOTS = 11'd64;
  localparam logic [CYCLES_W-1:0] RST_SHOT_PERIOD = 16'd1800;
  localparam logic [CYCLES_W-1:0] RST_RETIRE_TIME = 16'd1024;
  localparam logic [CYCLES_W-1:0] RST_REF_TIMEOUT = 16'd64;
  localparam logic [STAMP_W-1:0] RST_REF_LIMIT = 15'd1024;
  localparam logic [DITHER_W-1:0] RST_DITHER_MASK = 8'hFF;
  localparam logic [5:0] RST_QUEUE_THRESHOLD = 6'd48;
  localparam logic [COARSE_BINS_W-1:0] RST_AMBIENT_MIN_BINS = 10'd32;
  localparam logic [15:0] RST_MIN_SIGNAL = 16'd1;
  localparam logic [3:0] RST_NUM_TAPS = 4'd3;
  localparam logic [15:0] RST_K_THRESH = 16'h0400;  // 4.0
  localparam logic [TAP_W-1:0] RST_TAP_0 = 8'd1;
  localparam logic [TAP_W-1:0] RST_TAP_1 = 8'd2;
  localparam logic [TAP_W-1:0] RST_TAP_2 = 8'd1;
  localparam logic [7:0] RST_LINK_ERR_LIMIT = 8'd8;
  localparam logic [7:0] RST_LINK_RECOVER = 8'd32;
  localparam logic [1:0] RST_COINC_MIN = 2'd1;
  localparam logic [COINC_WINDOW_W-1:0] RST_COINC_WINDOW = 8'd16;
  localparam logic [COINC_HOLD_W-1:0] RST_COINC_HOLD = 10'd472;
  localparam logic [GHOST_TOL_W-1:0] RST_GHOST_TOL = 3'd1;
  localparam logic [GHOST_SPAN_W-1:0] RST_GHOST_SPAN = 4'd2;
  localparam logic [GHOST_RATIO_W-1:0] RST_GHOST_RATIO = 8'd64;
  localparam logic [PHOTON_W-1:0] RST_GHOST_THRESH = 12'd1024;  // 4.0 photons

  // coinc_min of a filtered row
  localparam logic [1:0] COINC_MIN_LO = 2'd1;
  localparam logic [1:0] COINC_MIN_HI = 2'd2;

  // Default row set, num_windows is the build's echo count
  function automatic row_cfg_t row_cfg_reset(logic [2:0] num_windows);
    row_cfg_t cfg;
    cfg                  = '0;
    cfg.coarse_bins      = RST_COARSE_BINS;
    cfg.coarse_width     = RST_COARSE_WIDTH;
    cfg.coarse_shots     = RST_COARSE_SHOTS;
    cfg.fine_bins        = RST_FINE_BINS;
    cfg.fine_width       = RST_FINE_WIDTH;
    cfg.num_windows      = num_windows;
    cfg.fine_shots       = RST_FINE_SHOTS;
    cfg.shot_period      = RST_SHOT_PERIOD;
    cfg.retire_time      = RST_RETIRE_TIME;
    cfg.ref_timeout      = RST_REF_TIMEOUT;
    cfg.ref_limit        = RST_REF_LIMIT;
    cfg.dither_mask      = RST_DITHER_MASK;
    cfg.queue_threshold  = RST_QUEUE_THRESHOLD;
    cfg.ambient_min_bins = RST_AMBIENT_MIN_BINS;
    cfg.min_signal       = RST_MIN_SIGNAL;
    cfg.num_taps         = RST_NUM_TAPS;
    cfg.k_thresh         = RST_K_THRESH;
    cfg.taps[0]          = RST_TAP_0;
    cfg.taps[1]          = RST_TAP_1;
    cfg.taps[2]          = RST_TAP_2;
    cfg.coinc_min        = RST_COINC_MIN;
    cfg.coinc_window     = RST_COINC_WINDOW;
    cfg.ghost_tol        = RST_GHOST_TOL;
    cfg.ghost_span       = RST_GHOST_SPAN;
    cfg.ghost_ratio      = RST_GHOST_RATIO;
    cfg.ghost_thresh     = RST_GHOST_THRESH;
    return cfg;
  endfunction

  function automatic glb_cfg_t glb_cfg_reset();
    glb_cfg_t cfg;
    cfg                = '0;
    cfg.link_err_limit = RST_LINK_ERR_LIMIT;
    cfg.link_recover   = RST_LINK_RECOVER;
    cfg.coinc_hold     = RST_COINC_HOLD;
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // Row register image, read and write
  // ---------------------------------------------------------------------------
  function automatic logic [APB_DATA_W-1:0] row_word(logic [5:0] offset, row_cfg_t cfg);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    case (offset)
      REG_ROW_COARSE[5:0]: begin
        word[ROW_COARSE_BINS_LSB+:ROW_COARSE_BINS_W]   = cfg.coarse_bins;
        word[ROW_COARSE_WIDTH_LSB+:ROW_COARSE_WIDTH_W] = cfg.coarse_width;
        word[ROW_COARSE_SHOTS_LSB+:ROW_COARSE_SHOTS_W] = cfg.coarse_shots;
      end
      REG_ROW_FINE[5:0]: begin
        word[ROW_FINE_BINS_LSB+:ROW_FINE_BINS_W]     = cfg.fine_bins;
        word[ROW_FINE_WIDTH_LSB+:ROW_FINE_WIDTH_W]   = cfg.fine_width;
        word[ROW_NUM_WINDOWS_LSB+:ROW_NUM_WINDOWS_W] = cfg.num_windows;
        word[ROW_FINE_SHOTS_LSB+:ROW_FINE_SHOTS_W]   = cfg.fine_shots;
      end
      REG_ROW_TIMING[5:0]: begin
        word[ROW_SHOT_PERIOD_LSB+:ROW_SHOT_PERIOD_W] = cfg.shot_period;
        word[ROW_RETIRE_TIME_LSB+:ROW_RETIRE_TIME_W] = cfg.retire_time;
      end
      REG_ROW_REF[5:0]: begin
        word[ROW_REF_TIMEOUT_LSB+:ROW_REF_TIMEOUT_W] = cfg.ref_timeout;
        word[ROW_REF_LIMIT_LSB+:ROW_REF_LIMIT_W]     = cfg.ref_limit;
      end
      REG_ROW_SHOT[5:0]: begin
        word[ROW_DITHER_MASK_LSB+:ROW_DITHER_MASK_W]         = cfg.dither_mask;
        word[ROW_QUEUE_THRESHOLD_LSB+:ROW_QUEUE_THRESHOLD_W] = cfg.queue_threshold;
      end
      REG_ROW_PILEUP[5:0]: begin
        word[ROW_COARSE_SPADS_LSB+:ROW_COARSE_SPADS_W]  = cfg.coarse_spads_log2;
        word[ROW_FINE_SPADS_LSB+:ROW_FINE_SPADS_W]    = cfg.fine_spads_log2;
        word[ROW_FINE_DEAD_SPAN_LSB+:ROW_FINE_DEAD_SPAN_W] = cfg.fine_dead_span;
        word[ROW_COARSE_DEAD_SPAN_LSB+:ROW_COARSE_DEAD_SPAN_W] = cfg.coarse_dead_span;
      end
      REG_ROW_AMBIENT[5:0]: begin
        word[ROW_AMBIENT_MIN_LSB+:ROW_AMBIENT_MIN_W] = cfg.ambient_min_bins;
        word[ROW_MIN_SIGNAL_LSB+:ROW_MIN_SIGNAL_W]   = cfg.min_signal;
      end
      REG_ROW_PEAK[5:0]: begin
        word[ROW_NUM_TAPS_LSB+:ROW_NUM_TAPS_W] = cfg.num_taps;
        word[ROW_INTERP_PARABOLA]              = cfg.interp_parabola;
        word[ROW_K_THRESH_LSB+:ROW_K_THRESH_W] = cfg.k_thresh;
      end
      REG_ROW_TAPS_LO[5:0]: begin
        word = {cfg.taps[3], cfg.taps[2], cfg.taps[1], cfg.taps[0]};
      end
      REG_ROW_TAPS_HI[5:0]: begin
        word = {cfg.taps[7], cfg.taps[6], cfg.taps[5], cfg.taps[4]};
      end
      REG_ROW_DUMP[5:0]: begin
        word[ROW_DUMP_COARSE] = cfg.dump_coarse;
        word[ROW_DUMP_FINE]   = cfg.dump_fine;
      end
      REG_ROW_COINC[5:0]: begin
        word[ROW_COINC_EN]                             = cfg.coinc_en;
        word[ROW_COINC_MIN_LSB+:ROW_COINC_MIN_W]       = cfg.coinc_min;
        word[ROW_COINC_WINDOW_LSB+:ROW_COINC_WINDOW_W] = cfg.coinc_window;
        word[ROW_TOTALS_BEAT]                          = cfg.totals_beat;
      end
      REG_ROW_GHOST[5:0]: begin
        word[ROW_GHOST_EN]                             = cfg.ghost_en;
        word[ROW_GHOST_TOL_LSB+:ROW_GHOST_TOL_W]       = cfg.ghost_tol;
        word[ROW_GHOST_SPAN_LSB+:ROW_GHOST_SPAN_W]     = cfg.ghost_span;
        word[ROW_GHOST_RATIO_LSB+:ROW_GHOST_RATIO_W]   = cfg.ghost_ratio;
        word[ROW_GHOST_THRESH_LSB+:ROW_GHOST_THRESH_W] = cfg.ghost_thresh;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic row_cfg_t row_apply(logic [5:0] offset, row_cfg_t cfg,
                                         logic [APB_DATA_W-1:0] word);
    row_cfg_t next;
    next = cfg;
    case (offset)
      REG_ROW_COARSE[5:0]: begin
        next.coarse_bins  = word[ROW_COARSE_BINS_LSB+:ROW_COARSE_BINS_W];
        next.coarse_width = word[ROW_COARSE_WIDTH_LSB+:ROW_COARSE_WIDTH_W];
        next.coarse_shots = word[ROW_COARSE_SHOTS_LSB+:ROW_COARSE_SHOTS_W];
      end
      REG_ROW_FINE[5:0]: begin
        next.fine_bins   = word[ROW_FINE_BINS_LSB+:ROW_FINE_BINS_W];
        next.fine_width  = word[ROW_FINE_WIDTH_LSB+:ROW_FINE_WIDTH_W];
        next.num_windows = word[ROW_NUM_WINDOWS_LSB+:ROW_NUM_WINDOWS_W];
        next.fine_shots  = word[ROW_FINE_SHOTS_LSB+:ROW_FINE_SHOTS_W];
      end
      REG_ROW_TIMING[5:0]: begin
        next.shot_period = word[ROW_SHOT_PERIOD_LSB+:ROW_SHOT_PERIOD_W];
        next.retire_time = word[ROW_RETIRE_TIME_LSB+:ROW_RETIRE_TIME_W];
      end
      REG_ROW_REF[5:0]: begin
        next.ref_timeout = word[ROW_REF_TIMEOUT_LSB+:ROW_REF_TIMEOUT_W];
        next.ref_limit   = word[ROW_REF_LIMIT_LSB+:ROW_REF_LIMIT_W];
      end
      REG_ROW_SHOT[5:0]: begin
        next.dither_mask     = word[ROW_DITHER_MASK_LSB+:ROW_DITHER_MASK_W];
        next.queue_threshold = word[ROW_QUEUE_THRESHOLD_LSB+:ROW_QUEUE_THRESHOLD_W];
      end
      REG_ROW_PILEUP[5:0]: begin
        next.coarse_spads_log2 = word[ROW_COARSE_SPADS_LSB+:ROW_COARSE_SPADS_W];
        next.fine_spads_log2   = word[ROW_FINE_SPADS_LSB+:ROW_FINE_SPADS_W];
        next.fine_dead_span    = word[ROW_FINE_DEAD_SPAN_LSB+:ROW_FINE_DEAD_SPAN_W];
        next.coarse_dead_span  = word[ROW_COARSE_DEAD_SPAN_LSB+:ROW_COARSE_DEAD_SPAN_W];
      end
      REG_ROW_AMBIENT[5:0]: begin
        next.ambient_min_bins = word[ROW_AMBIENT_MIN_LSB+:ROW_AMBIENT_MIN_W];
        next.min_signal       = word[ROW_MIN_SIGNAL_LSB+:ROW_MIN_SIGNAL_W];
      end
      REG_ROW_PEAK[5:0]: begin
        next.num_taps        = word[ROW_NUM_TAPS_LSB+:ROW_NUM_TAPS_W];
        next.interp_parabola = word[ROW_INTERP_PARABOLA];
        next.k_thresh        = word[ROW_K_THRESH_LSB+:ROW_K_THRESH_W];
      end
      REG_ROW_TAPS_LO[5:0]: begin
        {next.taps[3], next.taps[2], next.taps[1], next.taps[0]} = word;
      end
      REG_ROW_TAPS_HI[5:0]: begin
        {next.taps[7], next.taps[6], next.taps[5], next.taps[4]} = word;
      end
      REG_ROW_DUMP[5:0]: begin
        next.dump_coarse = word[ROW_DUMP_COARSE];
        next.dump_fine   = word[ROW_DUMP_FINE];
      end
      REG_ROW_COINC[5:0]: begin
        next.coinc_en     = word[ROW_COINC_EN];
        next.coinc_min    = word[ROW_COINC_MIN_LSB+:ROW_COINC_MIN_W];
        next.coinc_window = word[ROW_COINC_WINDOW_LSB+:ROW_COINC_WINDOW_W];
        next.totals_beat  = word[ROW_TOTALS_BEAT];
      end
      REG_ROW_GHOST[5:0]: begin
        next.ghost_en     = word[ROW_GHOST_EN];
        next.ghost_tol    = word[ROW_GHOST_TOL_LSB+:ROW_GHOST_TOL_W];
        next.ghost_span   = word[ROW_GHOST_SPAN_LSB+:ROW_GHOST_SPAN_W];
        next.ghost_ratio  = word[ROW_GHOST_RATIO_LSB+:ROW_GHOST_RATIO_W];
        next.ghost_thresh = word[ROW_GHOST_THRESH_LSB+:ROW_GHOST_THRESH_W];
      end
      default: next = cfg;
    endcase
    return next;
  endfunction

  // Byte strobe merge of a write into the current word
  function automatic logic [APB_DATA_W-1:0] strobe_merge(logic [APB_DATA_W-1:0] old_word,
                                                         logic [APB_DATA_W-1:0] new_word,
                                                         logic [APB_DATA_W/8-1:0] strb);
    logic [APB_DATA_W-1:0] word;
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      word[8*b+:8] = strb[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
    return word;
  endfunction

endpackage
