// =============================================================================
// mlh_pkg.sv : shared widths, records and unit interface types
// =============================================================================

package mlh_pkg;

  // ---------------------------------------------------------------------------
  // Fixed sizes
  // ---------------------------------------------------------------------------
  localparam int NUM_BANKS       = 8;
  localparam int BANK_W          = 3;
  localparam int NUM_TAGS        = 8;
  localparam int TAG_W           = 3;
  localparam int PIXEL_W         = 7;
  localparam int LPIX_W          = 4;   // local pixel in a bank, both builds
  localparam int STAMP_W         = 15;
  localparam int CTIME_W         = 17;  // signed corrected time
  localparam int TOT_W           = 6;
  localparam int DITHER_W        = 8;
  localparam int CAL_W           = 12;  // signed calibration offset, steps
  localparam int HALF_W          = 16;  // one event port half

  localparam int BIN_W           = 12;
  localparam int BIN_MAX         = 4095;
  localparam int BINS_PER_WORD   = 2;
  localparam int WORD_ADDR_W     = 12;  // word in one half of a bank
  localparam int COARSE_WORDS    = 256; // per pixel
  localparam int FINE_WORDS      = 128; // per pixel, four windows
  localparam int WINDOW_WORDS    = 32;

  localparam int COARSE_BINS_MIN = 128;
  localparam int COARSE_BINS_MAX = 512;
  localparam int COARSE_BINS_W   = 10;
  localparam int FINE_BINS_MIN   = 16;
  localparam int FINE_BINS_MAX   = 64;
  localparam int FINE_BINS_W     = 7;
  localparam int BIN_IDX_W       = 9;   // bin inside a coarse pass or a window
  localparam int MAX_WINDOWS     = 4;
  localparam int WIN_W           = 2;

  localparam int SHOTS_MIN       = 16;
  localparam int SHOTS_MAX       = 1024;
  localparam int SHOTS_W         = 11;
  localparam int CYCLES_W        = 16;  // shot period, retire time, timeouts
  localparam int DISCARD_W       = SHOTS_W;
  localparam int PIX_TOTAL_W     = 16;  // reject and out-of-window totals
  localparam int COINC_WINDOW_W  = 8;   // coincidence window, TDC steps
  localparam int COINC_HOLD_W    = 10;  // coincidence hold, cycles
  localparam int COINC_HOLD_MIN  = 464; // backlog term of one port and shot

  // ghost rejection
  localparam int PROB_W          = 16;  // detection probability, UQ0.16
  localparam int PROB_MAX        = 65535;
  localparam int PHOTON_W        = 12;  // photons per SPAD and shot, UQ4.8
  localparam int GHOST_RATIO_W   = 8;   // fraction of 256
  localparam int GHOST_SPAN_W    = 4;   // pixels, 1 to 8
  localparam int GHOST_SPAN_MAX  = 8;
  localparam int GHOST_TOL_W     = 3;   // coarse bins, 0 to 7
  localparam int GHOST_CNT_W     = 4;   // ghosts of a pixel, 0 to 8
  localparam int GHOST_SOURCES   = 2;   // sources a pixel

  localparam int NUM_TAPS        = 8;
  localparam int TAP_W           = 8;
  localparam int WALK_ENTRIES    = 64;
  localparam int WALK_W          = 16;  // signed, 1/16 step
  localparam int SPADS_LOG_W     = 3;   // SPADS = 1 << spads_log2, 1 to 16

  // corrected bins are unsigned Q20.8 and saturate
  localparam int CBIN_INT_W      = 20;
  localparam int CBIN_FRAC_W     = 8;
  localparam int CBIN_W          = CBIN_INT_W + CBIN_FRAC_W;

  // record fields
  localparam int RANGE_W         = 19;
  localparam int INTENSITY_W     = 16;
  localparam int PWIDTH_W        = 6;
  localparam int CONF_W          = 8;
  localparam int AMBIENT_W       = 16;  // UQ12.4 counts per coarse bin
  localparam int ECHO_REC_W      = 52;
  localparam int SEED_W          = BIN_W + COARSE_BINS_W;

  // stream and memory ports
  localparam int AXIS_W          = 128;
  localparam int AXI_ADDR_W      = 32;
  localparam int AXI_DATA_W      = 128;
  localparam int AXI_ID_W        = 4;
  localparam int APB_ADDR_W      = 12;
  localparam int APB_DATA_W      = 32;

  // one TDC step is 62.5 ps, and the window is 32,768 steps
  localparam int STEPS_MAX       = 32768;

  // ---------------------------------------------------------------------------
  // Pass and half
  // ---------------------------------------------------------------------------
  typedef enum logic {
    PASS_COARSE = 1'b0,
    PASS_FINE   = 1'b1
  } pass_e;

  // Without interleaving coarse passes accumulate in half 0 and fine passes
  // in half 1. An interleaved run alternates the halves pass by pass.
  typedef struct packed {
    logic  half;
    pass_e pass;
    logic  parity;  // row parity, selects the active configuration set
  } pass_ctx_t;

  // ---------------------------------------------------------------------------
  // Event word, {pixel, stamp, tot, tag, first}
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PIXEL_W-1:0] pixel;
    logic [STAMP_W-1:0] stamp;
    logic [TOT_W-1:0]   tot;
    logic [TAG_W-1:0]   tag;
    logic               first;
  } event_t;

  // ---------------------------------------------------------------------------
  // Shot table view, one entry per tag
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                live;      // fired and not yet retired
    logic                ref_seen;  // reference strobe received
    logic                invalid;   // timeout or early event
    pass_ctx_t           ctx;
    logic [DITHER_W-1:0] dither;
    logic [STAMP_W-1:0]  ref_time;
  } shot_entry_t;

  // ---------------------------------------------------------------------------
  // Port-side corrected event, from time correction to admission
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PIXEL_W-1:0]        pixel;
    logic signed [CTIME_W-1:0] ctime;  // stamp - dither - ref
    logic [TOT_W-1:0]          tot;
    logic [TAG_W-1:0]          tag;
    logic                      first;
    pass_ctx_t                 ctx;
  } cevent_t;

  // ---------------------------------------------------------------------------
  // Bank queue entry, from the router to bin mapping
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PIXEL_W-1:0]        pixel;
    logic signed [CTIME_W-1:0] ctime;
    logic [TOT_W-1:0]          tot;
    pass_ctx_t                 ctx;
  } bevent_t;

  // ---------------------------------------------------------------------------
  // Histogram update, from bin mapping to the accumulator
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LPIX_W-1:0]      lpix;
    logic [WORD_ADDR_W-1:0] addr;     // word in the half
    logic                   bin_odd;  // upper bin of the word
    logic [WIN_W-1:0]       window;   // fine pass only
    logic [TOT_W-1:0]       tot;
    pass_ctx_t              ctx;
  } hupdate_t;

  // ---------------------------------------------------------------------------
  // Readout item, from the accumulator to a lane, two bins per cycle
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BINS_PER_WORD-1:0][BIN_W-1:0] counts;  // counts[0] is the even bin
    logic [BINS_PER_WORD-1:0]            bin_ok; // bin below the bin count
    logic [LPIX_W-1:0]                   lpix;
    logic [WIN_W-1:0]                    window;
    logic [BIN_IDX_W-2:0]                word;   // word in the pixel or window
    logic                                first;  // first word of pixel or window
    logic                                last;   // last word of pixel or window
    logic                                pix_last; // last word of the pixel
    pass_ctx_t                           ctx;
  } lane_item_t;

  // Pixel context, valid with the first item of a pixel
  typedef struct packed {
    logic [SHOTS_W-1:0] denom;      // shot denominator of this pass
    logic [SHOTS_W-1:0] coarse_denom;
    logic [PIX_TOTAL_W-1:0] reject;     // coincidence rejects of this pass
    logic [PIX_TOTAL_W-1:0] oow;        // out-of-window events of this pass
    logic               saturated;
    logic               overrun;
    logic               link_err;
    logic               discarded;
  } pix_ctx_t;

  // ---------------------------------------------------------------------------
  // Pixel flags, as in the pixel record
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic no_denom;
    logic live_clamp;
    logic ambient_fallback;
    logic saturated;
    logic discarded;
    logic overrun;
    logic link_err;
    logic truncated;
  } pix_flags_t;

  // ---------------------------------------------------------------------------
  // Zoom table, one entry per pixel and window
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                       valid;
    logic [STAMP_W-1:0]         start;      // corrected time of the first fine bin
    logic                       retro;      // candidate was a retroreflector
  } zoom_window_t;

  typedef struct packed {
    zoom_window_t [MAX_WINDOWS-1:0] windows;
    logic [SHOTS_W-1:0]             coarse_denom;
    logic [PIX_TOTAL_W-1:0]             coarse_reject;
    logic [PIX_TOTAL_W-1:0]             coarse_oow;
    logic [CBIN_W-1:0]              ambient;  // corrected counts per coarse bin
    pix_flags_t                     coarse_flags;
    logic [GHOST_CNT_W-1:0]         ghosts;   // rejected ghost candidates
  } zoom_pixel_t;

  // ---------------------------------------------------------------------------
  // Pixel totals, as in the totals beat of a pixel record
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PIX_TOTAL_W-1:0] coarse_reject;
    logic [PIX_TOTAL_W-1:0] fine_reject;
    logic [PIX_TOTAL_W-1:0] coarse_oow;
    logic [PIX_TOTAL_W-1:0] fine_oow;
  } pix_totals_t;

  // ---------------------------------------------------------------------------
  // Stream fields of the filter, bit positions in the 128-bit beat
  // ---------------------------------------------------------------------------
  localparam int STREAM_HDR_COINC_EN          = 51;
  localparam int STREAM_HDR_COINC_MIN_LSB     = 49;
  localparam int STREAM_HDR_COINC_MIN_W       = 2;
  localparam int STREAM_HDR_COINC_WINDOW_LSB  = 41;
  localparam int STREAM_HDR_COINC_WINDOW_W    = COINC_WINDOW_W;
  localparam int STREAM_HDR_TOTALS_BEAT       = 40;
  localparam int STREAM_TOT_PIXEL_LSB         = 121;
  localparam int STREAM_TOT_PIXEL_W           = 7;
  localparam int STREAM_TOT_COARSE_REJECT_LSB = 48;
  localparam int STREAM_TOT_FINE_REJECT_LSB   = 32;
  localparam int STREAM_TOT_COARSE_OOW_LSB    = 16;
  localparam int STREAM_TOT_FINE_OOW_LSB      = 0;
  localparam int STREAM_TOT_FIELD_W           = PIX_TOTAL_W;
  localparam int STREAM_TOT_GHOSTS_LSB        = 64;
  localparam int STREAM_TOT_RETRO_LSB         = 68;  // one bit an echo slot
  localparam int STREAM_HDR_GHOST_EN          = 39;
  localparam int STREAM_HDR_GHOST_SPAN_LSB    = 35;
  localparam int STREAM_HDR_GHOST_TOL_LSB     = 32;
  localparam int STREAM_HDR_GHOST_RATIO_LSB   = 24;
  localparam int STREAM_HDR_GHOST_THRESH_LSB  = 12;

  // ---------------------------------------------------------------------------
  // Pixel record beats
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [RANGE_W-1:0]     range_mm;
    logic [INTENSITY_W-1:0] intensity;
    logic [PWIDTH_W-1:0]    pulse_width;
    logic [CONF_W-1:0]      confidence;
    logic                   at_edge;
    logic                   clamped;
    logic                   saturated;
  } echo_rec_t;


  // ---------------------------------------------------------------------------
  // Error events, one queue per row parity in the formatter
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ERR_SRC_RX     = 4'd1,
    ERR_SRC_SEQ    = 4'd2,
    ERR_SRC_ROUTER = 4'd3,
    ERR_SRC_ACCUM  = 4'd4,
    ERR_SRC_LANE   = 4'd5,
    ERR_SRC_RANGE  = 4'd6,
    ERR_SRC_OUT    = 4'd7,
    ERR_SRC_DMA    = 4'd8
  } err_src_e;

  typedef struct packed {
    err_src_e           source;
    logic [7:0]         code;
    logic               parity;
    logic               pixel_ok;
    logic [PIXEL_W-1:0] pixel;
    logic [7:0]         unit;   // port or bank index
    logic [31:0]        info;
  } err_event_t;

  // Error events lost before the queues, per row parity and cycle. The
  // sequencer loses up to nine in a cycle and each receiver one more.
  localparam int ERR_LOST_W = 5;



  // ---------------------------------------------------------------------------
  // Corrected bins, from pile-up to the peak detector
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BINS_PER_WORD-1:0][CBIN_W-1:0] cbins;
    logic [BINS_PER_WORD-1:0]             bin_ok;
    logic [BINS_PER_WORD-1:0][BIN_W-1:0]  raw;      // raw counts of the window
    logic [LPIX_W-1:0]                    lpix;
    logic [WIN_W-1:0]                     window;
    logic [BIN_IDX_W-2:0]                 word;
    logic                                 first;
    logic                                 last;
    logic                                 pix_last;
    logic                                 no_denom;
    logic                                 live_clamp;
    logic [BINS_PER_WORD-1:0][PROB_W-1:0] prob;     // h / live of the bin
    logic [BINS_PER_WORD-1:0]             cap;      // bin at the cap
    pass_ctx_t                            ctx;
  } cbin_item_t;

  // ---------------------------------------------------------------------------
  // Coarse result of one pixel, from a lane to the zoom controller
  // ---------------------------------------------------------------------------
  localparam int NUM_CANDS  = 8;
  localparam int FILT_W     = CBIN_W + TAP_W + 3;  // unsigned Q31.8

  typedef struct packed {
    logic                     valid;
    logic [BIN_IDX_W-1:0]     bin;       // coarse bin of the filtered maximum
    logic [FILT_W-1:0]        strength;  // filtered value
    logic [PROB_W-1:0]        prob;      // h / live of the bin
    logic                     cap;       // bin saturated or live count clamped
  } cand_t;

  typedef struct packed {
    logic [LPIX_W-1:0]            lpix;
    logic                         parity;
    cand_t [NUM_CANDS-1:0]        cands;     // strongest first, above threshold only
    logic [CBIN_W-1:0]            ambient;
    logic [SHOTS_W-1:0]           denom;
    logic [PIX_TOTAL_W-1:0]           reject;
    logic [PIX_TOTAL_W-1:0]           oow;
    pix_flags_t                   flags;
  } coarse_result_t;

  // ---------------------------------------------------------------------------
  // Pixel result after the ghost stage, to window placement
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    logic [BIN_IDX_W-1:0] bin;
    logic                 retro;
  } zoom_cand_t;

  typedef struct packed {
    logic [LPIX_W-1:0]               lpix;
    logic [BANK_W-1:0]               bank;
    logic                            parity;
    zoom_cand_t [MAX_WINDOWS-1:0]    cands;   // candidates that are not ghosts, strongest first
    logic [GHOST_CNT_W-1:0]          ghosts;
    logic [CBIN_W-1:0]               ambient;
    logic [SHOTS_W-1:0]              denom;
    logic [PIX_TOTAL_W-1:0]          reject;
    logic [PIX_TOTAL_W-1:0]          oow;
    pix_flags_t                      flags;
  } zoom_result_t;

  // ---------------------------------------------------------------------------
  // Echo measurement of one fine window, from a lane to the range estimator
  // ---------------------------------------------------------------------------
  // Every window of every pixel gives one item, used or not, so that the
  // range estimator and the formatter can close each pixel.
  localparam int CSUM_W = CBIN_W + 4;   // Q24.8 sum of up to 16 corrected bins
  localparam int CNUM_W = CSUM_W + 5;   // signed, offsets -15 to 15
  localparam int TOTSUM_W = 22;

  typedef struct packed {
    logic [LPIX_W-1:0]          lpix;
    logic [WIN_W-1:0]           window;
    logic                       parity;
    logic                       pix_last;
    logic                       found;        // window used and a peak above threshold
    logic [5:0]                 peak_bin;     // fine bin of the filtered maximum
    logic signed [FILT_W:0]     y_prev;       // filtered, ambient removed
    logic signed [FILT_W:0]     y_peak;
    logic signed [FILT_W:0]     y_next;
    logic signed [CNUM_W-1:0]   cen_num;      // sum (i - peak) x (c - a), Q.8
    logic [CSUM_W-1:0]          cen_den;      // sum (c - a), clamped at zero, Q.8
    logic [6:0]                 width;        // bins above half maximum
    logic                       at_edge;
    logic [TOTSUM_W-1:0]        tot_sum;
    logic [BIN_W+6-1:0]         tot_count;    // raw events in the window
    logic [STAMP_W-1:0]         win_start;
    logic [1:0]                 fine_width;
    logic [SHOTS_W-1:0]         denom;
    logic [CBIN_W-1:0]          noise;        // ambient of the span, for confidence
    logic [AMBIENT_W-1:0]       ambient;      // pixel record field
    pix_flags_t                 flags;        // pixel record flags
    pix_totals_t                totals;       // totals beat
    logic                       retro;        // window candidate was a retroreflector
    logic [GHOST_CNT_W-1:0]     ghosts;       // ghosts rejected in the pixel
  } echo_meas_t;

  // ---------------------------------------------------------------------------
  // Range estimator output, one item per window
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PIXEL_W-1:0]   pixel;
    logic [WIN_W-1:0]     window;
    logic                 parity;
    logic                 pix_last;
    logic                 found;
    echo_rec_t            echo;
    logic [AMBIENT_W-1:0] ambient;
    pix_flags_t           flags;
    pix_totals_t          totals;
    logic                 retro;
    logic [GHOST_CNT_W-1:0] ghosts;
  } range_out_t;

  // ---------------------------------------------------------------------------
  // Pass and row control between the sequencer and the readout units
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [15:0]        row;
    logic [SHOTS_W-1:0] valid_shots;
    pass_ctx_t          ctx;
  } pass_info_t;

  // ---------------------------------------------------------------------------
  // Row configuration, one active set per row parity
  // ---------------------------------------------------------------------------
  // Bin widths are coded as shifts: a coarse bin is 16 << coarse_width steps
  // and a fine bin is 1 << fine_width steps.
  typedef struct packed {
    logic [COARSE_BINS_W-1:0]         coarse_bins;
    logic [1:0]                       coarse_width;
    logic [FINE_BINS_W-1:0]           fine_bins;
    logic [1:0]                       fine_width;
    logic [2:0]                       num_windows;
    logic [SHOTS_W-1:0]               coarse_shots;
    logic [SHOTS_W-1:0]               fine_shots;
    logic [CYCLES_W-1:0]              shot_period;
    logic [CYCLES_W-1:0]              retire_time;
    logic [CYCLES_W-1:0]              ref_timeout;
    logic [DITHER_W-1:0]              dither_mask;
    logic [STAMP_W-1:0]               ref_limit;
    logic [SPADS_LOG_W-1:0]           coarse_spads_log2;
    logic [SPADS_LOG_W-1:0]           fine_spads_log2;
    logic [COARSE_BINS_W-1:0]         coarse_dead_span;  // 0 is the whole window
    logic [FINE_BINS_W-1:0]           fine_dead_span;
    logic [COARSE_BINS_W-1:0]         ambient_min_bins;
    logic [15:0]                      min_signal;        // corrected counts an echo
    logic [NUM_TAPS-1:0][TAP_W-1:0]   taps;
    logic [3:0]                       num_taps;
    logic [15:0]                      k_thresh;          // UQ8.8
    logic                             interp_parabola;
    logic [5:0]                       queue_threshold;
    logic                             dump_coarse;
    logic                             dump_fine;
    logic                             coinc_en;          // neighbor coincidence filter
    logic [1:0]                       coinc_min;         // neighbors with a partner, 1 or 2
    logic [COINC_WINDOW_W-1:0]        coinc_window;      // TDC steps
    logic                             totals_beat;       // third pixel record beat
    logic                             ghost_en;          // retroreflector ghost rejection
    logic [PHOTON_W-1:0]              ghost_thresh;      // T, UQ4.8 photons per SPAD and shot
    logic [GHOST_RATIO_W-1:0]         ghost_ratio;       // q, fraction of 256
    logic [GHOST_SPAN_W-1:0]          ghost_span;        // D, pixels
    logic [GHOST_TOL_W-1:0]           ghost_tol;         // B, coarse bins
  } row_cfg_t;

  // Settings outside the row sets take effect when written
  typedef struct packed {
    logic                             prbs_mode;
    logic [7:0]                       link_err_limit;
    logic [7:0]                       link_recover;
    logic [15:0]                      row_count;         // 0 runs until stopped
    logic [AXI_ADDR_W-1:0]            dma_base;
    logic [COINC_HOLD_W-1:0]          coinc_hold;        // cycles, taken at run start
  } glb_cfg_t;

  // ---------------------------------------------------------------------------
  // Statistics, one 32-bit saturating counter a slot
  // ---------------------------------------------------------------------------
  localparam int NUM_STATS          = 96;
  localparam int STAT_PORT_BASE     = 0;   // 8 slots for each of 8 ports
  localparam int STAT_PORT_SLOTS    = 8;
  localparam int STAT_P_SINGLE      = 0;
  localparam int STAT_P_MULTI       = 1;
  localparam int STAT_P_SLIP        = 2;
  localparam int STAT_P_DOWN        = 3;
  localparam int STAT_P_PRBS_SINGLE = 4;
  localparam int STAT_P_PRBS_MULTI  = 5;
  localparam int STAT_P_OVERRUN     = 6;
  localparam int STAT_P_DOWN_SHOTS  = 7;
  localparam int STAT_SHOTS         = 64;
  localparam int STAT_INVALID_SHOTS = 65;
  localparam int STAT_STRAY_STROBES = 66;
  localparam int STAT_LATE_EVENTS   = 67;
  localparam int STAT_ORPHANS       = 68;
  localparam int STAT_DISCARDS      = 69;
  localparam int STAT_OUT_OF_WINDOW = 70;
  localparam int STAT_SATURATIONS   = 71;
  localparam int STAT_BINNED        = 72;
  localparam int STAT_ROWS          = 73;
  localparam int STAT_ERR_DROPPED   = 74;
  localparam int STAT_DMA_ERRORS    = 75;
  localparam int STAT_INVALID_EVENTS = 76;
  localparam int STAT_ECHOES        = 77;
  localparam int STAT_PASS_WAIT     = 78;
  localparam int STAT_COINC_REJECTS = 79;
  localparam int STAT_GHOSTS        = 80;
  localparam int STATS_W            = 32;

  // counters of one event port
  typedef struct packed {
    logic [STATS_W-1:0] single;
    logic [STATS_W-1:0] multi;
    logic [STATS_W-1:0] slip;
    logic [STATS_W-1:0] down;
    logic [STATS_W-1:0] prbs_single;
    logic [STATS_W-1:0] prbs_multi;
    logic [STATS_W-1:0] overrun;
    logic [STATS_W-1:0] down_shots;
  } port_stats_t;

  // counters of the whole block
  typedef struct packed {
    logic [STATS_W-1:0] shots;
    logic [STATS_W-1:0] invalid_shots;
    logic [STATS_W-1:0] stray_strobes;
    logic [STATS_W-1:0] late_events;
    logic [STATS_W-1:0] orphans;
    logic [STATS_W-1:0] discards;
    logic [STATS_W-1:0] out_of_window;
    logic [STATS_W-1:0] saturations;
    logic [STATS_W-1:0] binned;
    logic [STATS_W-1:0] rows;
    logic [STATS_W-1:0] err_dropped;
    logic [STATS_W-1:0] dma_errors;
    logic [STATS_W-1:0] invalid_events;
    logic [STATS_W-1:0] echoes;
    logic [STATS_W-1:0] pass_wait;
    logic [STATS_W-1:0] coinc_rejects;
    logic [STATS_W-1:0] ghosts;
  } block_stats_t;

  // port counters in slot order
  function automatic logic [STAT_PORT_SLOTS-1:0][STATS_W-1:0] port_stats_slots(port_stats_t stats);
    logic [STAT_PORT_SLOTS-1:0][STATS_W-1:0] slots;
    slots                     = '0;
    slots[STAT_P_SINGLE]      = stats.single;
    slots[STAT_P_MULTI]       = stats.multi;
    slots[STAT_P_SLIP]        = stats.slip;
    slots[STAT_P_DOWN]        = stats.down;
    slots[STAT_P_PRBS_SINGLE] = stats.prbs_single;
    slots[STAT_P_PRBS_MULTI]  = stats.prbs_multi;
    slots[STAT_P_OVERRUN]     = stats.overrun;
    slots[STAT_P_DOWN_SHOTS]  = stats.down_shots;
    return slots;
  endfunction

  // ---------------------------------------------------------------------------
  // Interrupt sources, level status bits in the register block
  // ---------------------------------------------------------------------------
  localparam int NUM_IRQ            = 8;
  localparam int IRQ_ROW_DONE       = 0;
  localparam int IRQ_RUN_DONE       = 1;
  localparam int IRQ_COMMIT_REFUSED = 2;
  localparam int IRQ_COMMIT_DONE    = 3;
  localparam int IRQ_PORT_DOWN      = 4;
  localparam int IRQ_ERR_OVERFLOW   = 5;
  localparam int IRQ_DMA_ERROR      = 6;
  localparam int IRQ_OVERRUN        = 7;

  // Interrupt events of the units. The register block raises the commit and
  // port-down sources itself.
  typedef struct packed {
    logic row_done;
    logic run_done;
    logic err_overflow;
    logic dma_error;
    logic overrun;
  } irq_events_t;

endpackage
