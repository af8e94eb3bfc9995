// =============================================================================
// tb_coinc_track_fv.sv : random traffic into the tracked event checker
// =============================================================================

module tb_coinc_track_fv;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;
  import mlh_coinc_pkg::*;

  localparam int NP = 3;
  localparam int PORT = 1;
  localparam int PPP = 4;
  localparam int LINE_DEPTH = 8;
  localparam int CYCLES = 40000;
  localparam int WATCHDOG = CYCLES + 1000;
  localparam int SEGMENT = 400;

  logic                                                     clk = 1'b0;
  logic                                                     rst_n;
  logic         [             1:0]                          coinc_en;
  logic         [             1:0][               1:0]      coinc_min;
  logic         [             1:0][COINC_WINDOW_W-1:0]      coinc_window;
  logic         [             1:0][ COARSE_BINS_W-1:0]      coarse_bins;
  logic         [             1:0][               1:0]      coarse_width;
  logic         [             1:0][           PPP-1:0][CAL_W-1:0] cal;
  logic         [COINC_HOLD_W-1:0]                          hold;
  logic                                                     valid;
  cevent_t                                                  event_in;
  logic                                                     usable;
  logic                                                     deliver;
  logic                                                     retire;
  logic         [       TAG_W-1:0]                          retire_tag;
  logic                                                     retire_half;
  logic                                                     pass_start;
  logic                                                     pass_half;
  logic                                                     fifo_full;
  coinc_probe_t                                             probe_lower;
  coinc_probe_t                                             probe_upper;
  logic                                                     hit_lower;
  logic                                                     hit_upper;
  logic                                                     track;
  logic         [            15:0]                          pushed;
  logic         [            15:0]                          rejected;
  logic         [            15:0]                          lost;
  logic         [            15:0]                          partner;

  int                                                       cycle = 0;

  always #1 clk = ~clk;

  mlh_coinc_fv #(
      .NUM_PORTS   (NP),
      .PORT        (PORT),
      .PIX_PER_PORT(PPP),
      .DEPTH       (LINE_DEPTH)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_coinc_en      (coinc_en),
      .i_coinc_min     (coinc_min),
      .i_coinc_window  (coinc_window),
      .i_coarse_bins   (coarse_bins),
      .i_coarse_width  (coarse_width),
      .i_cal           (cal),
      .i_hold          (hold),
      .i_valid         (valid),
      .i_event         (event_in),
      .i_usable        (usable),
      .i_deliver       (deliver),
      .i_retire        (retire),
      .i_retire_tag    (retire_tag),
      .i_retire_half   (retire_half),
      .i_pass_start    (pass_start),
      .i_pass_half     (pass_half),
      .i_fifo_full     (fifo_full),
      .i_probe_lower   (probe_lower),
      .i_probe_upper   (probe_upper),
      .i_hit_lower     (hit_lower),
      .i_hit_upper     (hit_upper),
      .i_track         (track),
      .o_push          (),
      .o_push_event    (),
      .o_probe_lower   (),
      .o_probe_upper   (),
      .o_hit_lower     (),
      .o_hit_upper     (),
      .o_reject        (),
      .o_reject_dec    (),
      .o_overrun       (),
      .o_overrun_event (),
      .o_track_pushed  (pushed),
      .o_track_rejected(rejected),
      .o_track_lost    (lost),
      .o_track_partner (partner)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // ===========================================================================
  // Shots, events and the neighbors' probes
  // ===========================================================================
  bit   [NUM_TAGS-1:0] live;
  bit   [NUM_TAGS-1:0] tag_half;
  bit                  sent_last;
  int                  busy_pct;
  int                  full_pct;
  int                  full_left;

  function automatic int pick_live();
    int choice;
    if (live == '0) return -1;
    do choice = $urandom_range(0, NUM_TAGS - 1); while (!live[choice]);
    return choice;
  endfunction

  function automatic coinc_probe_t random_probe();
    coinc_probe_t probe;
    int           center;
    int           use_tag;
    probe = '0;
    use_tag = pick_live();
    if ((use_tag >= 0) && ($urandom_range(0, 5) == 0)) begin
      center      = $urandom_range(0, 12);
      probe.valid = 1'b1;
      probe.tag   = TAG_W'(use_tag);
      probe.low   = BOUND_W'(center - $urandom_range(0, 3));
      probe.high  = BOUND_W'(center + $urandom_range(0, 3));
    end
    return probe;
  endfunction

  initial begin
    int seed_kind;
    if (!$value$plusargs("kind=%d", seed_kind)) seed_kind = 0;

    rst_n        = 1'b0;
    coinc_en     = (seed_kind == 1) ? 2'b01 : (seed_kind == 2) ? 2'b10 : 2'b11;
    coinc_min    = '{2'd1, 2'd2};
    coinc_window = '{8'd3, 8'd1};
    coarse_bins  = '{10'd4, 10'd1};
    coarse_width = '{2'd0, 2'd0};
    hold         = COINC_HOLD_W'(2 * LINE_DEPTH - 2);
    valid        = 1'b0;
    event_in     = '0;
    usable       = 1'b0;
    deliver      = 1'b0;
    retire       = 1'b0;
    retire_tag   = '0;
    retire_half  = 1'b0;
    pass_start   = 1'b0;
    pass_half    = 1'b0;
    fifo_full    = 1'b0;
    probe_lower  = '0;
    probe_upper  = '0;
    hit_lower    = 1'b0;
    hit_upper    = 1'b0;
    track        = 1'b0;
    live         = '0;
    tag_half     = '0;
    sent_last    = 1'b0;
    busy_pct     = 40;
    full_pct     = 10;
    full_left    = 0;
    for (int parity = 0; parity < 2; parity++) begin
      for (int pix = 0; pix < PPP; pix++) cal[parity][pix] = CAL_W'($urandom_range(0, 3));
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int i = 0; i < CYCLES; i++) begin
      bit quiet;
      int retiring;
      int use_tag;
      @(negedge clk);
      quiet = (i % SEGMENT) >= SEGMENT - 40;

      // new settings while the line is empty, holds past twice the line
      // included so that a full line gives up its oldest copy
      if ((i % SEGMENT) == SEGMENT - 1) begin
        hold         = COINC_HOLD_W'($urandom_range(2, 2 * LINE_DEPTH + 6));
        busy_pct     = $urandom_range(20, 100);
        full_pct     = $urandom_range(0, 40);
        coinc_min    = '{2'($urandom_range(1, 2)), 2'($urandom_range(1, 2))};
        coinc_window = '{8'($urandom_range(0, 3)), 8'($urandom_range(0, 3))};
      end

      // retire a live tag, then fire a free one with a half of its own
      retiring = -1;
      retire   = 1'b0;
      if ($urandom_range(0, 30) == 0) begin
        retiring = pick_live();
        if (retiring >= 0) begin
          retire      = 1'b1;
          retire_tag  = TAG_W'(retiring);
          retire_half = tag_half[retiring];
        end
      end

      // one event every two cycles at most, as a port delivers them
      use_tag = pick_live();
      valid = !quiet && !sent_last && (use_tag >= 0) && ($urandom_range(1, 100) <= busy_pct);
      event_in            = '0;
      event_in.pixel      = PIXEL_W'(PORT * PPP + $urandom_range(0, PPP - 1));
      event_in.ctime      = CTIME_W'($urandom_range(0, 12));
      event_in.tot        = TOT_W'($urandom);
      event_in.tag        = TAG_W'((use_tag < 0) ? 0 : use_tag);
      event_in.first      = 1'($urandom_range(0, 1));
      event_in.ctx.half   = (use_tag < 0) ? 1'b0 : tag_half[use_tag];
      event_in.ctx.pass   = pass_e'($urandom_range(0, 1));
      event_in.ctx.parity = 1'($urandom_range(0, 1));
      usable              = (retiring != use_tag) && ($urandom_range(0, 9) != 0);
      deliver             = $urandom_range(0, 4) != 0;
      sent_last           = valid;
      track               = $urandom_range(0, 2) == 0;

      probe_lower = random_probe();
      probe_upper = random_probe();
      hit_lower   = $urandom_range(0, 9) == 0;
      hit_upper   = $urandom_range(0, 9) == 0;
      pass_start  = $urandom_range(0, 299) == 0;
      pass_half   = 1'($urandom_range(0, 1));

      // the port FIFO full in stretches
      if (full_left > 0) begin
        full_left = full_left - 1;
      end else if ($urandom_range(1, 100) <= full_pct) begin
        full_left = $urandom_range(1, 5 * LINE_DEPTH);
      end
      fifo_full = !quiet && (full_left > 0);

      if (retire) live[retire_tag] = 1'b0;
      if ($urandom_range(0, 15) == 0) begin
        int free_tag;
        free_tag = $urandom_range(0, NUM_TAGS - 1);
        if (!live[free_tag] && (free_tag != retiring)) begin
          live[free_tag]     = 1'b1;
          tag_half[free_tag] = 1'($urandom_range(0, 1));
        end
      end
    end
    @(negedge clk);
    valid     = 1'b0;
    retire    = 1'b0;
    fifo_full = 1'b0;
    repeat (60) @(negedge clk);

    $display("tracked events pushed %0d, rejected %0d, lost %0d, partners only %0d", pushed,
             rejected, lost, partner);
    if (pushed > 100 && rejected > 100 && partner > 10 && lost > 0) $display("TEST PASSED");
    else $error("TEST FAILED, too few checks completed");
    $finish;
  end

endmodule
