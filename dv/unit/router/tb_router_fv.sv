// =============================================================================
// tb_router_fv.sv : random shots and events into the router checker
// =============================================================================

module tb_router_fv;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

  localparam int NP = 2;
  localparam int NPIX = 16;
  localparam int PPP = NPIX / NP;
  localparam int CYCLES = 40000;
  localparam int WATCHDOG = CYCLES + 1000;

  logic                                    clk = 1'b0;
  logic                                    rst_n;
  logic      [           1:0][        5:0] threshold;
  logic      [           1:0][        9:0] coarse_bins;
  logic      [           1:0][        1:0] coarse_width;
  logic                                    fire;
  logic      [     TAG_W-1:0]              fire_tag;
  logic                                    fire_half;
  logic                                    retire;
  logic      [     TAG_W-1:0]              retire_tag;
  logic                                    retire_valid;
  logic                                    pass_start;
  logic                                    pass_half;
  logic      [        NP-1:0]              valid;
  logic      [        NP-1:0][PIXEL_W-1:0] pixel;
  logic      [        NP-1:0][  TAG_W-1:0] tag;
  logic      [        NP-1:0]              first;
  pass_ctx_t [        NP-1:0]              ctx;
  logic      [        NP-1:0]              port_down;
  logic      [ NUM_BANKS-1:0]              bq_ready;
  logic                                    watch;
  logic      [$clog2(NP)-1:0]              watch_port;
  logic                                    track;
  logic      [   PIXEL_W-1:0]              track_pixel;
  logic      [          15:0]              watched;
  logic      [          15:0]              tracked;
  logic      [          15:0]              tracked_whole;
  logic      [          15:0]              drains;

  int                                      cycle = 0;

  always #1 clk = ~clk;

  mlh_router_fv #(
      .NUM_PIXELS(NPIX),
      .NUM_PORTS (NP),
      .USED_BANKS(NUM_BANKS),
      .SHOT_TAGS (NUM_TAGS),
      .CNT_W     (16)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_threshold        (threshold),
      .i_coarse_bins      (coarse_bins),
      .i_coarse_width     (coarse_width),
      .i_fire             (fire),
      .i_fire_tag         (fire_tag),
      .i_fire_half        (fire_half),
      .i_retire           (retire),
      .i_retire_tag       (retire_tag),
      .i_retire_valid_shot(retire_valid),
      .i_pass_start       (pass_start),
      .i_pass_half        (pass_half),
      .i_valid            (valid),
      .i_pixel            (pixel),
      .i_tag              (tag),
      .i_first            (first),
      .i_ctx              (ctx),
      .i_port_down        (port_down),
      .i_bq_ready         (bq_ready),
      .i_watch            (watch),
      .i_watch_port       (watch_port),
      .i_track            (track),
      .i_track_pixel      (track_pixel),
      .o_watched          (watched),
      .o_tracked          (tracked),
      .o_tracked_whole    (tracked_whole),
      .o_drains           (drains)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // ===========================================================================
  // Shot and event model
  // ===========================================================================
  bit [NUM_TAGS-1:0]           live;
  bit [NUM_TAGS-1:0]           tag_half;
  bit [NUM_TAGS-1:0][NPIX-1:0] started;
  int                          down_left [NP];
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
    threshold    = '{default: 6'd4};
    coarse_bins  = '{default: 10'd128};
    coarse_width = '{default: 2'd0};
    fire         = 1'b0;
    fire_tag     = '0;
    fire_half    = 1'b0;
    retire       = 1'b0;
    retire_tag   = '0;
    retire_valid = 1'b0;
    pass_start   = 1'b0;
    pass_half    = 1'b0;
    valid        = '0;
    pixel        = '0;
    tag          = '0;
    first        = '0;
    ctx          = '0;
    port_down    = '0;
    bq_ready     = '1;
    watch        = 1'b0;
    watch_port   = '0;
    track        = 1'b0;
    track_pixel  = '0;
    live         = '0;
    tag_half     = '0;
    started      = '0;
    busy_pct     = 60;
    ready_pct    = 70;
    foreach (down_left[port]) down_left[port] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int i = 0; i < CYCLES; i++) begin
      bit quiet;
      int retiring;
      @(negedge clk);
      quiet = (i % 250) >= 205;

      // load, sink and threshold phases
      if ((i % 600) == 0) begin
        busy_pct  = $urandom_range(20, 100);
        ready_pct = $urandom_range(20, 100);
        for (int parity = 0; parity < 2; parity++) begin
          threshold[parity] = ($urandom_range(0, 5) == 0) ? 6'd0 : 6'($urandom_range(1, 5));
        end
      end

      // shots, retire a live tag and fire a free one
      retiring     = -1;
      retire       = 1'b0;
      retire_valid = 1'b0;
      if ($urandom_range(0, 19) == 0) begin
        retiring = pick_live();
        if (retiring >= 0) begin
          retire       = 1'b1;
          retire_tag   = TAG_W'(retiring);
          retire_valid = ($urandom_range(0, 7) != 0);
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
      pass_start = ($urandom_range(0, 299) == 0);
      pass_half  = 1'($urandom_range(0, 1));

      // port down intervals
      for (int port = 0; port < NP; port++) begin
        if (down_left[port] > 0) begin
          down_left[port]--;
        end else if ($urandom_range(0, 1499) == 0) begin
          down_left[port] = $urandom_range(1, 20);
        end
        port_down[port] = (down_left[port] > 0);
      end

      // events, mostly of live tags with the first flag on the first event
      for (int port = 0; port < NP; port++) begin
        int use_tag;
        int use_pixel;
        use_tag = pick_live();
        if ((use_tag < 0) || ($urandom_range(0, 19) == 0)) begin
          use_tag = $urandom_range(0, NUM_TAGS - 1);
        end
        use_pixel = ($urandom_range(0, 49) == 0) ? $urandom_range(0, NPIX - 1) :
            port * PPP + $urandom_range(0, PPP - 1);
        valid[port] = !quiet && ($urandom_range(1, 100) <= busy_pct);
        pixel[port] = PIXEL_W'(use_pixel);
        tag[port] = TAG_W'(use_tag);
        first[port] = !started[use_tag][use_pixel] ^ ($urandom_range(0, 29) == 0);
        ctx[port] = '0;
        ctx[port].half = tag_half[use_tag];
        ctx[port].pass = pass_e'(tag_half[use_tag]);
        ctx[port].parity = 1'($urandom_range(0, 1));
        if (valid[port]) begin
          started[use_tag][use_pixel] = 1'b1;
        end
      end

      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bq_ready[bank] = quiet || ($urandom_range(1, 100) <= ready_pct);
      end
      watch       = ((i % 250) == 0) || ($urandom_range(0, 9) == 0);
      watch_port  = $clog2(NP)'($urandom_range(0, NP - 1));
      track       = ($urandom_range(0, 1) == 0);
      track_pixel = PIXEL_W'($urandom_range(0, NPIX - 1));

      // shot table follows at the clock edge
      if (retire) begin
        live[retire_tag]    = 1'b0;
        started[retire_tag] = '0;
      end
      if (fire) begin
        live[fire_tag]     = 1'b1;
        tag_half[fire_tag] = fire_half;
      end
    end
    @(negedge clk);
    valid    = '0;
    fire     = 1'b0;
    retire   = 1'b0;
    bq_ready = '1;
    repeat (30) @(negedge clk);

    $display("watched %0d, tracked %0d, tracked with a whole discard %0d, drains %0d", watched,
             tracked, tracked_whole, drains);
    if (watched > 30 && tracked > 200 && tracked_whole > 10 && drains > 20) $display("TEST PASSED");
    else $error("TEST FAILED, too few checks completed");
    $finish;
  end

endmodule
