// =============================================================================
// tb_coinc_fv.sv : random filtered traffic into the router checker
// =============================================================================

module tb_coinc_fv;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

  localparam int NP = 2;
  localparam int NPIX = 16;
  localparam int PPP = NPIX / NP;
  localparam int LINE_DEPTH = 8;
  localparam int CYCLES = 40000;
  localparam int WATCHDOG = CYCLES + 1000;

  logic                                                   clk = 1'b0;
  logic                                                   rst_n;
  logic [             1:0][               5:0]            threshold;
  logic [             1:0]                                coinc_en;
  logic [             1:0][               1:0]            coinc_min;
  logic [             1:0][COINC_WINDOW_W-1:0]            coinc_window;
  logic [             1:0][ COARSE_BINS_W-1:0]            coarse_bins;
  logic [             1:0][               1:0]            coarse_width;
  logic [             1:0][          NPIX-1:0][CAL_W-1:0] cal;
  logic [COINC_HOLD_W-1:0]                                hold;
  logic                                                   fire;
  logic [       TAG_W-1:0]                                fire_tag;
  logic                                                   fire_half;
  logic                                                   retire;
  logic [       TAG_W-1:0]                                retire_tag;
  logic                                                   retire_valid;
  logic [          NP-1:0]                                valid;
  logic [          NP-1:0][       PIXEL_W-1:0]            pixel;
  logic [          NP-1:0][         TAG_W-1:0]            tag;
  logic [          NP-1:0]                                first;
  logic [          NP-1:0]                                parity;
  logic [          NP-1:0][       CTIME_W-1:0]            ctime;
  logic [   NUM_BANKS-1:0]                                bq_ready;
  logic [            15:0]                                drains;
  logic [            15:0]                                left;
  logic [            15:0]                                rejected;

  int                                                     cycle = 0;

  always #1 clk = ~clk;

  mlh_router_coinc_fv #(
      .NUM_PIXELS (NPIX),
      .NUM_PORTS  (NP),
      .LINE_DEPTH (LINE_DEPTH),
      .CNT_W      (16),
      .FIRST_PIXEL(0),
      .LAST_PIXEL (NPIX - 1)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_threshold        (threshold),
      .i_coinc_en         (coinc_en),
      .i_coinc_min        (coinc_min),
      .i_coinc_window     (coinc_window),
      .i_coarse_bins      (coarse_bins),
      .i_coarse_width     (coarse_width),
      .i_cal              (cal),
      .i_hold             (hold),
      .i_fire             (fire),
      .i_fire_tag         (fire_tag),
      .i_fire_half        (fire_half),
      .i_retire           (retire),
      .i_retire_tag       (retire_tag),
      .i_retire_valid_shot(retire_valid),
      .i_valid            (valid),
      .i_pixel            (pixel),
      .i_tag              (tag),
      .i_first            (first),
      .i_parity           (parity),
      .i_ctime            (ctime),
      .i_bq_ready         (bq_ready),
      .o_drains           (drains),
      .o_left             (left),
      .o_rejected         (rejected)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // ===========================================================================
  // Shots and events
  // ===========================================================================
  bit [NUM_TAGS-1:0]           live;
  bit [NUM_TAGS-1:0][NPIX-1:0] started;
  bit [      NP-1:0]           sent_last;
  int                          busy_pct;
  int                          ready_pct;

  function automatic int pick_live();
    int choice;
    if (live == '0) return -1;
    do choice = $urandom_range(0, NUM_TAGS - 1); while (!live[choice]);
    return choice;
  endfunction

  initial begin
    rst_n        = 1'b0;
    threshold    = '{default: 6'd63};
    coinc_en     = 2'b11;
    coinc_min    = '{2'd1, 2'd2};
    coinc_window = '{8'd3, 8'd1};
    coarse_bins  = '{10'd1, 10'd1};
    coarse_width = '{2'd0, 2'd0};
    hold         = COINC_HOLD_W'(2 * LINE_DEPTH);
    cal          = '0;
    fire         = 1'b0;
    fire_tag     = '0;
    fire_half    = 1'b0;
    retire       = 1'b0;
    retire_tag   = '0;
    retire_valid = 1'b0;
    valid        = '0;
    pixel        = '0;
    tag          = '0;
    first        = '0;
    parity       = '0;
    ctime        = '0;
    bq_ready     = '1;
    live         = '0;
    started      = '0;
    sent_last    = '0;
    busy_pct     = 40;
    ready_pct    = 80;
    for (int pix = 0; pix < NPIX; pix++) begin
      cal[0][pix] = CAL_W'($urandom_range(0, 4));
      cal[1][pix] = CAL_W'($urandom_range(0, 2));
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int i = 0; i < CYCLES; i++) begin
      bit quiet;
      int retiring;
      @(negedge clk);
      quiet = (i % 300) >= 240;

      // filtered, unfiltered and mixed parities, changed while quiet
      if ((i % 300) == 280) begin
        coinc_en = ($urandom_range(0, 2) == 0) ? 2'($urandom_range(0, 2)) : 2'b11;
      end

      if ((i % 700) == 0) begin
        busy_pct  = $urandom_range(20, 100);
        ready_pct = $urandom_range(30, 100);
        for (int p = 0; p < 2; p++) threshold[p] = ($urandom_range(0, 5) == 0) ? 6'd0 : 6'd63;
      end

      // retire a live tag and fire a free one
      retiring     = -1;
      retire       = 1'b0;
      retire_valid = 1'b0;
      if ($urandom_range(0, 24) == 0) begin
        retiring = pick_live();
        if (retiring >= 0) begin
          retire       = 1'b1;
          retire_tag   = TAG_W'(retiring);
          retire_valid = 1'b1;
        end
      end
      fire = 1'b0;
      if ($urandom_range(0, 15) == 0) begin
        int free_tag;
        free_tag = $urandom_range(0, NUM_TAGS - 1);
        if (!live[free_tag] && (free_tag != retiring)) begin
          fire      = 1'b1;
          fire_tag  = TAG_W'(free_tag);
          fire_half = 1'($urandom_range(0, 1));
        end
      end

      // events near the port boundary and inside each port, at the port rate
      for (int port = 0; port < NP; port++) begin
        int use_tag;
        int use_pixel;
        use_tag = pick_live();
        if ((use_tag < 0) || ($urandom_range(0, 19) == 0))
          use_tag = $urandom_range(0, NUM_TAGS - 1);
        use_pixel = port * PPP +
            (($urandom_range(0, 1) == 0) ? ((port == 0) ? PPP - 1 - $urandom_range(0, 2) :
                                            $urandom_range(0, 2)) : $urandom_range(0, PPP - 1));
        valid[port] = !quiet && !sent_last[port] && ($urandom_range(1, 100) <= busy_pct);
        pixel[port] = PIXEL_W'(use_pixel);
        tag[port] = TAG_W'(use_tag);
        first[port] = !started[use_tag][use_pixel] ^ ($urandom_range(0, 29) == 0);
        parity[port] = 1'($urandom_range(0, 1));
        ctime[port] = CTIME_W'($urandom_range(0, 12));
        if (valid[port]) started[use_tag][use_pixel] = 1'b1;
        sent_last[port] = valid[port];
      end

      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bq_ready[bank] = quiet || ($urandom_range(1, 100) <= ready_pct);
      end

      if (retire) begin
        live[retire_tag]    = 1'b0;
        started[retire_tag] = '0;
      end
      if (fire) live[fire_tag] = 1'b1;
    end
    @(negedge clk);
    valid    = '0;
    fire     = 1'b0;
    retire   = 1'b0;
    bq_ready = '1;
    repeat (60) @(negedge clk);

    $display("drains %0d, events left %0d, rejects %0d", drains, left, rejected);
    if (drains > 50 && left > 1000 && rejected > 100) $display("TEST PASSED");
    else $error("TEST FAILED, too few checks completed");
    $finish;
  end

endmodule
