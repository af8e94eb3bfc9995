// =============================================================================
// tb_coinc_tests.svh : directed and random cases of the marker testbench
// =============================================================================

  // ---------------------------------------------------------------------------
  // Partners in one port
  // ---------------------------------------------------------------------------
  task automatic test_adjacent();
    int start;
    set_row(0, 1'b1, 1, 8);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    start += 10;

    put(3, 0, 100, start);
    put(4, 0, 105, start + 2);
    put(6, 0, 300, start + 4);
    put(7, 0, 320, start + 6);
    put(9, 0, 500, start + 8);
    put(12, 0, 700, start + 10);
    put(11, 0, 692, start + 12);
    put(20, 0, 900, start);
    put(21, 0, 908, start + 40);
    settle();

      expect_pushed(0, '{3, 4, 11, 12, 20, 21}, 1);
      expect_rejected(0, '{3, 4, 11, 12, 20, 21}, 0);
      expect_pushed(0, '{6, 7, 9}, 0);
      expect_rejected(0, '{6, 7, 9}, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Partners across a port boundary, same cycle and one apart
  // ---------------------------------------------------------------------------
  task automatic test_boundary();
    int start;
    set_row(0, 1'b1, 1, 4);
    start = cycle + 4;
    for (int tag = 0; tag < 4; tag++) fire_in(tag, 1'b0, 1'b0, start);
    start += 10;

    // rounds: same cycle, lower first, upper first, out of window
    for (int round = 0; round < 4; round++) begin
      for (int pick = 0; pick < NP - 1; pick++) begin
        int boundary;
        int at;
        int lower_at;
        int upper_at;
        boundary = (2 * pick < NP - 1) ? 2 * pick + 1 : 2 * (pick - (NP / 2)) + 2;
        at       = start + round * 16 + ((boundary % 2) ? 0 : 8);
        lower_at = at + ((round == 2) ? 1 : 0);
        upper_at = at + ((round == 1) ? 1 : 0);
        put(boundary * PPP - 1, round, 1000 + boundary, lower_at);
        put(boundary * PPP, round, 1000 + boundary + ((round == 3) ? 5 : 4), upper_at);
      end
    end
    settle();

    for (int boundary = 1; boundary < NP; boundary++) begin
      expect_eq($sformatf("pushes of pixel %0d", boundary * PPP - 1),
                pushes_of(0, boundary * PPP - 1), 3);
      expect_eq($sformatf("pushes of pixel %0d", boundary * PPP), pushes_of(0, boundary * PPP), 3);
      expect_eq($sformatf("rejects of pixel %0d", boundary * PPP - 1),
                total_of(0, boundary * PPP - 1), 1);
      expect_eq($sformatf("rejects of pixel %0d", boundary * PPP), total_of(0, boundary * PPP), 1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Partners back to back on one port, at the port rate
  // ---------------------------------------------------------------------------
  task automatic test_back_to_back();
    int start;
    set_row(0, 1'b1, 1, 4);
    set_row(1, 1'b1, 2, 4);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    fire_in(1, 1'b1, 1'b1, start);
    start += 10;

    // one neighbor enough
    put(3, 0, 200, start);
    put(4, 0, 201, start + 2);
    put(5, 0, 202, start + 4);
    put(6, 0, 203, start + 6);

    // both neighbors needed
    put(3, 1, 200, start + 8);
    put(4, 1, 201, start + 10);
    put(5, 1, 202, start + 12);

    // one pixel twice is no pair
    put(8, 0, 400, start + 14);
    put(8, 0, 400, start + 16);

    // across the boundary in consecutive cycles
    put(PPP - 1, 0, 600, start + 18);
    put(PPP, 0, 600, start + 19);
    settle();

    expect_eq("shot 0 pushes of pixels 3 to 6",
              pushes_of(0, 3) + pushes_of(0, 4) + pushes_of(0, 5) + pushes_of(0, 6), 4);
    expect_eq("shot 1 pushes of pixel 4", pushes_of(1, 4), 1);
    expect_eq("shot 1 rejects of pixel 3", total_of(1, 3), 1);
    expect_eq("shot 1 rejects of pixel 5", total_of(1, 5), 1);
    expect_eq("rejects of pixel 8", total_of(0, 8), 2);
    expect_eq("pushes of the boundary pair", pushes_of(0, PPP - 1) + pushes_of(0, PPP), 2);
  endtask

  // ---------------------------------------------------------------------------
  // Window edges W and W + 1 on calibrated times
  // ---------------------------------------------------------------------------
  task automatic test_window_edge();
    int windows[3] = '{0, 17, 255};
    set_cal(0, 3, 5);
    set_cal(0, 4, -7);
    set_cal(0, 8, -20);
    set_cal(0, 9, 33);
    set_cal(0, 1, 11);
    set_cal(0, 2, -2047);
    set_cal(0, PPP - 1, 100);
    set_cal(0, PPP, -100);
    foreach (windows[round]) begin
      int start;
      int width;
      width = windows[round];
      set_row(0, 1'b1, 1, width);
      start = cycle + 4;
      fire_in(round, 1'b0, 1'b0, start);
      start += 10;

      // at W: partners, either order in time and arrival
      put(3, round, 1000 + 5, start);
      put(4, round, 1000 + width - 7, start + 2);
      put(13, round, 3000, start + 4);
      put(12, round, 3000 - width, start + 6);
      put(6, round, -60, start + 8);
      put(5, round, -60 + width, start + 10);

      // at W + 1: no partners
      put(8, round, 2000 - 20, start + 12);
      put(9, round, 2000 + width + 1 + 33, start + 14);
      put(1, round, 4000 + 11, start + 16);
      put(2, round, 4000 - width - 1 - 2047, start + 18);

      // across the boundary at W
      put(PPP - 1, round, 5000 + 100, start + 20);
      put(PPP, round, 5000 + width - 100, start + 20);
      settle();

      expect_rejected(0, '{3, 4, 5, 6, 12, 13, PPP - 1, PPP}, 0);
      expect_rejected(0, '{1, 2, 8, 9}, round + 1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Hold edges H - 1 and H, at the smallest and largest hold
  // ---------------------------------------------------------------------------
  task automatic test_hold_edge();
    int holds[2] = '{COINC_HOLD_MIN, COINC_HOLD_MAX};
    set_row(0, 1'b1, 1, 4);
    foreach (holds[round]) begin
      int start;
      int h;
      h = holds[round];
      set_hold(h);
      start = cycle + 4;
      fire_in(round, 1'b0, 1'b0, start);
      start += 10;

      // pairs H - 1 apart are partners, H apart are not
      put(3, round, 100, start);
      put(PPP - 1, round, 200, start + 2);
      put(8, round, 300, start + 4);
      put(PPP + 5, round, 400, start + 6);
      put(4, round, 100, start + h - 1);
      put(PPP, round, 200, start + 2 + h - 1);
      put(9, round, 300, start + 4 + h);
      put(PPP + 6, round, 400, start + 6 + h);
      settle();

      expect_pushed(0, '{3, 4, PPP - 1, PPP}, round + 1);
      expect_rejected(0, '{8, 9, PPP + 5, PPP + 6}, round + 1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // coinc_min 1 and 2
  // ---------------------------------------------------------------------------
  task automatic test_minimum();
    int start;
    set_row(0, 1'b1, 1, 6);
    set_row(1, 1'b1, 2, 6);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    fire_in(1, 1'b0, 1'b1, start);
    start += 10;

    // one side only
    put(4, 0, 100, start);
    put(5, 0, 104, start + 2);
    put(4, 1, 100, start + 4);
    put(5, 1, 104, start + 6);

    // both sides
    put(9, 1, 300, start + 8);
    put(10, 1, 303, start + 10);
    put(11, 1, 306, start + 12);
    put(PPP - 2, 1, 500, start + 14);
    put(PPP - 1, 1, 500, start + 16);
    put(PPP, 1, 500, start + 16);
    settle();

    expect_eq("minimum 1 pushes of pixels 4 and 5", pushes_of(0, 4) + pushes_of(0, 5), 2);
    expect_eq("minimum 2 rejects of pixel 4", total_of(0, 4), 1);
    expect_eq("minimum 2 rejects of pixel 5", total_of(0, 5), 1);
    expect_eq("minimum 2 rejects of pixel 9", total_of(0, 9), 1);
    expect_eq("minimum 2 rejects of pixel 11", total_of(0, 11), 1);
    expect_eq("minimum 2 rejects of pixel 10", total_of(0, 10), 0);
    expect_eq("minimum 2 rejects of pixel 15", total_of(0, PPP - 1), 0);
    expect_eq("minimum 2 rejects of pixel 14", total_of(0, PPP - 2), 1);
    expect_eq("minimum 2 rejects of pixel 16", total_of(0, PPP), 1);
  endtask

  // ---------------------------------------------------------------------------
  // Row-end pixels need their one neighbor
  // ---------------------------------------------------------------------------
  task automatic test_row_end();
    int start;
    set_row(0, 1'b1, 2, 3);
    set_row(1, 1'b1, 1, 3);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    fire_in(1, 1'b0, 1'b0, start);
    fire_in(2, 1'b0, 1'b1, start);
    start += 10;

    put(0, 0, 100, start);
    put(1, 0, 101, start + 2);
    put(NPIX - 1, 0, 200, start);
    put(NPIX - 2, 0, 203, start + 2);
    put(0, 1, 100, start + 4);
    put(NPIX - 1, 1, 200, start + 4);
    put(0, 2, 100, start + 6);
    put(1, 2, 100, start + 8);
    put(NPIX - 2, 2, 200, start + 6);
    put(NPIX - 1, 2, 200, start + 8);
    settle();

    expect_eq("pushes of pixel 0", pushes_of(0, 0), 2);
    expect_eq("pushes of the last pixel", pushes_of(0, NPIX - 1), 2);
    expect_eq("rejects of pixel 0", total_of(0, 0), 1);
    expect_eq("rejects of the last pixel", total_of(0, NPIX - 1), 1);
    expect_eq("rejects of pixel 1", total_of(0, 1), 1);
    expect_eq("rejects of the pixel before the last", total_of(0, NPIX - 2), 1);
  endtask

  // ---------------------------------------------------------------------------
  // 64-event burst on a boundary pixel
  // ---------------------------------------------------------------------------
  task automatic test_burst();
    int start;
    set_row(0, 1'b1, 1, 8);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    start += 10;

    for (int k = 0; k < 64; k++) put(PPP - 1, 0, 1000 + (k % 4), start + 2 * k);
    for (int k = 0; k < 8; k++) put(PPP, 0, 1001 + (k % 3), start + 1 + 16 * k);
    for (int k = 0; k < 4; k++) put(PPP - 2, 0, 1002, start + 130 + 2 * k);
    settle();

    expect_eq("pushes of the burst pixel", pushes_of(0, PPP - 1), 64);
    expect_eq("pushes of its upper neighbor", pushes_of(0, PPP), 8);
    expect_eq("pushes of its lower neighbor", pushes_of(0, PPP - 2), 4);
  endtask

  // ---------------------------------------------------------------------------
  // A retire closes the copies of its tag and counts them at once
  // ---------------------------------------------------------------------------
  task automatic test_retire();
    int start;
    int retire_cycle;
    int expected;
    set_row(0, 1'b1, 1, 2);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    start += 10;

    // even local pixels of every port, none with a partner
    expected = 0;
    for (int port = 0; port < NP; port++) begin
      for (int k = 2; k < PPP; k += 2) begin
        put(port * PPP + k, 0, 100 * k + port, start + k);
        expected++;
      end
    end

    // a partner in the last usable cycle saves pixel 0, and one in the
    // retire cycle is an orphan and saves nobody
    retire_cycle = start + 60;
    put(0, 0, 7000, start + 30);
    put(1, 0, 7000, retire_cycle - 1);
    put(3, 0, 200, retire_cycle);
    retire_in(0, retire_cycle);

    // the decrement carries every reject of the retire in one cycle
    wait (cycle == retire_cycle + RETIRE_SEEN);
    #0.5;
    begin
      int count;
      count = 0;
      for (int port = 0; port < NP; port++) count += int'(reject_dec[port][0]);
      expect_eq("rejects seen at the retire", count, expected);
    end
    settle();
    expect_eq("rejects of pixel 0", total_of(0, 0), 0);
    expect_eq("pushes of pixels 0 and 1", pushes_of(0, 0) + pushes_of(0, 1), 2);
    expect_eq("rejects of pixel 2", total_of(0, 2), 1);
    expect_eq("pushes of pixel 3", pushes_of(0, 3), 0);

    // holds that end around the retire are counted once
    start = cycle + 4;
    fire_in(1, 1'b1, 1'b0, start);
    start += 10;
    put(PPP + 1, 1, 100, start);
    put(9, 1, 300, start + 1);
    put(PPP + 3, 1, 500, start + 2);
    put(11, 1, 700, start + 3);
    put(PPP + 5, 1, 900, start + 4);
    retire_in(1, start + int'(hold) + 1);
    settle();
    expect_rejected(1, '{PPP + 1, 9, PPP + 3, 11, PPP + 5}, 1);
  endtask

  // ---------------------------------------------------------------------------
  // A reused tag never finds the copies of its last shot
  // ---------------------------------------------------------------------------
  task automatic test_tag_reuse();
    int start;
    int retire_cycle;
    set_row(0, 1'b1, 1, 4);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    start += 10;

    put(3, 0, 100, start);
    put(PPP + 3, 0, 100, start);
    retire_cycle = start + 40;
    retire_in(0, retire_cycle);
    put(4, 0, 100, retire_cycle);
    fire_in(0, 1'b0, 1'b0, retire_cycle + 1);
    put(PPP + 4, 0, 100, retire_cycle + 1);
    put(2, 0, 100, retire_cycle + 2);
    put(PPP + 2, 0, 100, retire_cycle + 3);
    put(6, 0, 100, retire_cycle + 4);
    put(7, 0, 100, retire_cycle + 6);
    settle();

    expect_eq("rejects of pixel 3", total_of(0, 3), 1);
    expect_eq("rejects of pixel 19", total_of(0, PPP + 3), 1);
    expect_eq("rejects of pixel 2", total_of(0, 2), 1);
    expect_eq("rejects of pixel 18", total_of(0, PPP + 2), 1);
    expect_eq("rejects of pixel 20", total_of(0, PPP + 4), 1);
    expect_eq("pushes of pixel 4", pushes_of(0, 4), 0);
    expect_eq("pushes of pixels 6 and 7", pushes_of(0, 6) + pushes_of(0, 7), 2);
  endtask

  // ---------------------------------------------------------------------------
  // Reject totals saturate, the decrement keeps counting
  // ---------------------------------------------------------------------------
  task automatic test_saturate();
    int start;
    int count;
    set_row(0, 1'b1, 1, 0);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    fire_in(1, 1'b1, 1'b0, start);
    start += 10;
    count = TOTAL_MAX + 5;

    for (int k = 0; k < count; k++) put(0, 0, k % 4000, start + 2 * k);
    for (int k = 0; k < 3; k++) put(PPP, 1, k, start + 2 * k);
    settle();

    expect_eq("saturated reject total", total_of(0, 0), TOTAL_MAX);
    expect_eq("other half", total_of(1, PPP), 3);
    expect_eq("rejects counted", decs_seen, count + 3);
  endtask

  // ---------------------------------------------------------------------------
  // A pass start clears its own half only
  // ---------------------------------------------------------------------------
  task automatic test_pass_start();
    int start;
    int h;
    set_row(0, 1'b1, 1, 4);
    h = int'(hold);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    fire_in(1, 1'b1, 1'b0, start);
    start += 10;

    put(5, 0, 100, start);
    put(5, 1, 100, start + 2);
    put(PPP + 5, 0, 100, start);
    pass_in(1'b0, start + h + 20);
    settle();
    expect_eq("half 0 after its pass start", total_of(0, 5), 0);
    expect_eq("half 1 kept", total_of(1, 5), 1);

    // a reject in the cycle of the clear is kept, one before it is cleared
    start = cycle + 10;
    put(7, 0, 100, start);
    put(9, 0, 300, start + 10);
    put(11, 0, 500, start + 20);
    pass_in(1'b0, start + h + 2);
    pass_in(1'b0, start + 10 + h + 1);
    pass_in(1'b0, start + 20 + h + 3);
    wait (cycle == start + h + 4);
    #0.5;
    expect_eq("reject in the clear cycle", total_of(0, 7), 1);
    settle();
    expect_eq("half 1 kept through three clears", total_of(1, 5), 1);
  endtask

  // ---------------------------------------------------------------------------
  // Unfiltered rows pass in their own cycle
  // ---------------------------------------------------------------------------
  task automatic test_unfiltered();
    set_row(0, 1'b0, 1, 8);
    set_row(1, 1'b0, 2, 8);
    backpressure = 1'b1;
    random_traffic(2'b00, 24);
  endtask

  task automatic test_mixed();
    random_traffic(2'b01, 30);
  endtask

  // ---------------------------------------------------------------------------
  // Reset in the middle of a hold, an event in the first cycle after it
  // ---------------------------------------------------------------------------
  task automatic test_reset();
    int start;
    int after;
    set_row(0, 1'b1, 1, 4);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    start += 10;

    put(3, 0, 100, start);
    put(10, 0, 300, start + 2);
    put(11, 0, 300, start + 4);
    put(PPP + 8, 0, 500, start + 6);
    reset_from = start + 50;
    reset_to   = start + 53;
    after      = reset_to;

    put(4, 0, 100, after);
    put(PPP + 1, 0, 700, after);
    put(PPP + 2, 0, 700, after + 2);
    put(PPP + 9, 0, 500, after + 4);
    settle();

    expect_eq("rejects of pixel 3 after reset", total_of(0, 3), 0);
    expect_eq("rejects of pixel 4", total_of(0, 4), 1);
    expect_eq("pushes of pixels 17 and 18", pushes_of(0, PPP + 1) + pushes_of(0, PPP + 2), 2);
    expect_eq("rejects of pixel 25", total_of(0, PPP + 9), 1);
    expect_eq("pushes of pixels 10 and 11", pushes_of(0, 10) + pushes_of(0, 11), 2);
  endtask

  // ---------------------------------------------------------------------------
  // Discarded and orphaned events are partners, unusable ones are not
  // ---------------------------------------------------------------------------
  task automatic test_partner_only();
    int start;
    int retire_cycle;
    set_row(0, 1'b1, 1, 4);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    fire_in(2, 1'b0, 1'b0, start);
    start += 10;

    put(4, 0, 100, start, 1'b0);
    put(3, 0, 100, start + 2);
    put(5, 0, 101, start + 4);
    put(10, 0, 200, start + 6);
    put(11, 0, 200, start + 8, 1'b1, 1'b1);
    put(13, 0, 300, start + 10);
    put_event(12, 1, 300, start + 12, 1'b0, 1'b0);
    put(PPP, 0, 400, start + 14, 1'b0);
    put(PPP - 1, 0, 400, start + 16);
    retire_cycle = start + 30;
    put(7, 2, 500, start + 18);
    put(8, 2, 500, retire_cycle);
    retire_in(2, retire_cycle);
    settle();

    expect_eq("pushes of pixels 3 and 5", pushes_of(0, 3) + pushes_of(0, 5), 2);
    expect_eq("pushes of pixel 4", pushes_of(0, 4), 0);
    expect_eq("rejects of pixel 4", total_of(0, 4), 0);
    expect_eq("rejects of pixel 10", total_of(0, 10), 1);
    expect_eq("rejects of pixel 13", total_of(0, 13), 1);
    expect_eq("pushes of pixel 15", pushes_of(0, PPP - 1), 1);
    expect_eq("rejects of pixel 16", total_of(0, PPP), 0);
    expect_eq("rejects of pixel 7", total_of(0, 7), 1);
    expect_eq("rejects of pixel 8", total_of(0, 8), 0);
  endtask

  // ---------------------------------------------------------------------------
  // Final events lost at expiry behind a full port FIFO and a full output
  // stage, and an unfiltered event not pushed into the FIFO
  // ---------------------------------------------------------------------------
  task automatic test_loss();
    int start;
    set_row(0, 1'b1, 1, 4);
    set_row(1, 1'b0, 1, 4);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    fire_in(1, 1'b0, 1'b1, start);
    start += 10;

    // six final events, of which the output stage holds four: two taken
    // while it is below two, two more as their copies expire
    @(negedge clk);
    fifo_full[0] = 1'b1;
    put(3, 0, 100, start);
    put(4, 0, 100, start + 2);
    put(5, 0, 100, start + 4);
    put(6, 0, 100, start + 6);
    put(7, 0, 100, start + 8);
    put(8, 0, 100, start + 10);
    put(9, 1, 100, start + 12);
    put(12, 0, 300, start + 14);
    wait_plans();
    idle(int'(hold) + 20);
    @(negedge clk);
    fifo_full[0] = 1'b0;
    settle();

    expect_pushed(0, '{3, 4, 5, 6}, 1);
    expect_pushed(0, '{7, 8, 9}, 0);
    expect_eq("rejects of pixel 12", total_of(0, 12), 1);
    expect_eq("losses", losses_seen, 2);
  endtask

  // ---------------------------------------------------------------------------
  // Random shots on fixed seeds
  // ---------------------------------------------------------------------------
  typedef struct {
    int      want;
    int      pixel;
    int      tag;
    int      ctime;
    bit      half;
    bit      parity;
    bit      admit;
    bit      unusable;
    int      shot;
  } draw_t;

  // filters: bit p set filters row parity p
  task automatic random_traffic(bit [1:0] filters, int shots);
    draw_t draws[NP][$];
    int    period;
    int    retire_time;
    int    first_fire;
    int    last_retire;

    set_hold($urandom_range(COINC_HOLD_MIN, COINC_HOLD_MAX));
    for (int parity = 0; parity < 2; parity++) begin
      int width;
      case ($urandom_range(0, 3))
        0:       width = 0;
        1:       width = 255;
        default: width = $urandom_range(1, 40);
      endcase
      set_row(parity, filters[parity], $urandom_range(1, 2), width);
      case ($urandom_range(0, 3))
        0:       set_coarse(parity, 128, 0);
        1:       set_coarse(parity, 170, 0);
        2:       set_coarse(parity, 246, 1);
        default: set_coarse(parity, 700, 0);
      endcase
      for (int pixel = 0; pixel < NPIX; pixel++) set_cal(parity, pixel, $urandom_range(0, 80) - 40);
    end
    retire_time = $urandom_range(300, 700);
    period      = $urandom_range(retire_time / 7 + 5, retire_time / 7 + 80);
    first_fire  = cycle + 10;
    last_retire = first_fire;
    $display(
        "random: hold %0d, retire time %0d, period %0d, W %0d and %0d, minimum %0d and %0d, L %0d and %0d",
        hold, retire_time, period, model.window[0], model.window[1], model.minimum[0],
        model.minimum[1], model.range_end(1'b0), model.range_end(1'b1));

    for (int shot = 0; shot < shots; shot++) begin
      int  fire_cycle;
      int  tag;
      bit  half;
      bit  parity;
      int  width;
      fire_cycle = first_fire + shot * period;
      tag        = shot % NUM_TAGS;
      half       = 1'((shot / 6) % 2);
      parity     = 1'((shot / 12) % 2);
      width      = model.window[parity];
      fire_in(tag, half, parity, fire_cycle);
      retire_in(tag, fire_cycle + retire_time);
      last_retire = fire_cycle + retire_time;
      if (shot % 6 == 0) pass_in(half, fire_cycle);

      // ambient
      for (int pixel = 0; pixel < NPIX; pixel++) begin
        int count;
        count = ($urandom_range(0, 9) < 4) ? $urandom_range(1, 2) : 0;
        for (int k = 0; k < count; k++) begin
          draw_t one;
          one.pixel    = pixel;
          one.tag      = tag;
          one.ctime    = $urandom_range(0, 3000) - 50;
          one.half     = half;
          one.parity   = parity;
          one.admit    = ($urandom_range(0, 9) != 0);
          one.unusable = ($urandom_range(0, 49) == 0);
          one.shot     = shot;
          one.want     = fire_cycle + 8 + (($urandom_range(0, 19) == 0) ?
                         $urandom_range(retire_time - 20, retire_time + 20) :
                         $urandom_range(0, retire_time - 40));
          draws[pixel/PPP].push_back(one);
        end
      end

      // targets over runs of pixels, some with a burst, and some whose
      // neighbors sit exactly W or W + 1 steps apart
      for (int target = 0; target < 2; target++) begin
        int low;
        int high;
        int when;
        bit on_edge;
        low  = $urandom_range(0, NPIX - 1);
        high = low + $urandom_range(0, 6);
        when = $urandom_range(0, 3000);
        on_edge = ($urandom_range(0, 3) == 0);
        if (high >= NPIX) high = NPIX - 1;
        for (int pixel = low; pixel <= high; pixel++) begin
          int count;
          int offset;
          count  = ($urandom_range(0, 19) == 0) ? 64 : $urandom_range(1, 3);
          offset = ((pixel - low) % 2) * (width + $urandom_range(0, 1));
          for (int k = 0; k < count; k++) begin
            draw_t one;
            one.pixel    = pixel;
            one.tag      = tag;
            one.ctime    = on_edge ? when + model.cal[parity][pixel] + offset :
                           when + model.cal[parity][pixel] + $urandom_range(0, width / 2 + 2)
                           - (width / 4 + 1);
            one.half     = half;
            one.parity   = parity;
            one.admit    = ($urandom_range(0, 9) != 0);
            one.unusable = 1'b0;
            one.shot     = shot;
            one.want     = fire_cycle + 8 + $urandom_range(0, retire_time - 40);
            draws[pixel/PPP].push_back(one);
          end
        end
      end
    end

    // each port in its own order, one event every two cycles or slower
    for (int port = 0; port < NP; port++) begin
      int at;
      draws[port].sort() with (item.want);
      at = 0;
      foreach (draws[port][k]) begin
        at = (draws[port][k].want > at + 2) ? draws[port][k].want : at + 2 + $urandom_range(0, 1);
        put_event(draws[port][k].pixel, draws[port][k].tag, draws[port][k].ctime, at,
                  draws[port][k].half, draws[port][k].parity, draws[port][k].admit,
                  draws[port][k].unusable, draws[port][k].shot);
      end
    end
    wait (cycle >= last_retire);
  endtask

  task automatic test_random(bit with_backpressure, bit mixed);
    backpressure = with_backpressure;
    random_traffic(mixed ? 2'b01 : 2'b11, (NP == 2) ? 60 : 40);
    if (model.n_rejects == 0 || model.n_coincident == 0 || model.n_partner_only == 0) begin
      $error("random traffic made no reject, coincidence or partner-only event");
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // A partner found in the last compares of a hold, with an unfiltered event
  // of the other parity on the same port in the cycle its copy leaves
  // ---------------------------------------------------------------------------
  task automatic test_hold_edge_mixed();
    int start;
    int h;
    set_row(0, 1'b1, 1, 4);
    set_row(1, 1'b0, 1, 4);
    h = int'(hold);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    fire_in(1, 1'b0, 1'b1, start);
    start += 10;

    // partners H - 1 and H - 2 apart, inside the hold, and unfiltered events
    // on the same ports in the cycles the first copies leave
    put(3, 0, 100, start);
    put(4, 0, 100, start + h - 1);
    put(12, 1, 500, start + h + 2);
    put(PPP + 2, 0, 300, start);
    put(PPP + 3, 0, 300, start + h - 2);
    put(PPP + 12, 1, 500, start + h + 2);
    settle();

    expect_pushed(0, '{3, 4, PPP + 2, PPP + 3, 12, PPP + 12}, 1);
    expect_eq("losses", losses_seen, 0);
  endtask

  // ---------------------------------------------------------------------------
  // A 64-event burst on a boundary pixel whose partners arrive at the end of
  // its hold. Partner j matches the burst events k = j mod 8 from k = j on,
  // and completes event j in its last compare, so eight copies leave the
  // line final while the rest wait in it, drained at the paced rate.
  // ---------------------------------------------------------------------------
  task automatic late_burst(int tag, int start, int burst_pixel, int partner_pixel);
    int h;
    h = int'(hold);
    fire_in(tag, 1'b0, 1'b0, start - 10);
    for (int k = 0; k < 64; k++) put(burst_pixel, tag, 1000 + 10 * (k % 8), start + 2 * k);
    for (int j = 0; j < 8; j++) put(partner_pixel, tag, 1000 + 10 * j, start + h - 1 + 2 * j);
  endtask

  task automatic test_late_burst();
    set_row(0, 1'b1, 1, 2);
    // both phases of the pace bit, from below and from above the boundary
    for (int round = 0; round < 4; round++) begin
      int start;
      int low;
      int high;
      low   = (round < 2) ? PPP - 1 : PPP;
      high  = (round < 2) ? PPP : PPP - 1;
      start = ((cycle + 20) & ~1) + (round % 2);
      late_burst(round, start, low, high);
      settle();
    end
    expect_pushed(0, '{PPP - 1, PPP}, 2 * 64 + 2 * 8);
    expect_rejected(0, '{PPP - 1, PPP}, 0);
    expect_eq("losses", losses_seen, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Times below 0 and at or past the end of the coarse range
  // ---------------------------------------------------------------------------
  task automatic test_coarse_range();
    int start;
    int retire_cycle;
    set_row(0, 1'b1, 1, 4);
    set_row(1, 1'b1, 2, 4);
    set_coarse(0, 128, 0);
    set_coarse(1, 1000, 3);
    set_cal(0, 28, 60);
    set_cal(0, 30, 20);
    set_cal(1, 5, -1);
    set_cal(1, 11, 2047);
    start = cycle + 4;
    fire_in(0, 1'b0, 1'b0, start);
    fire_in(1, 1'b1, 1'b1, start);
    fire_in(2, 1'b0, 1'b0, start);
    start += 10;

    // alone: outside pushed, inside at the edges rejected
    put(3, 0, -1, start);
    put(6, 0, 2048, start + 2);
    put(9, 0, 2047, start + 4);
    put(12, 0, 0, start + 6);
    put(28, 0, 2100, start);
    put(30, 0, 10, start + 2);

    // an outside event that is not admitted is still a partner
    put(20, 0, 2050, start + 4, 1'b0);
    put(21, 0, 2046, start + 6);
    put(24, 0, -2, start + 8);
    put(25, 0, 1, start + 10);
    put(PPP - 1, 0, 2045, start + 20);
    put(PPP, 0, 2049, start + 20, 1'b0);

    // above 512 bins and at the ends of the corrected time
    put(5, 1, 65535, start + 30);
    put(8, 1, 65535, start + 32);
    put(11, 1, -65536, start + 34);
    put(PPP + 8, 1, 200, start + 30);
    put(PPP + 9, 1, 203, start + 32);
    put(PPP + 10, 1, 203, start + 34);
    settle();

    expect_pushed(0, '{3, 6, 30, 21, 24, 25, PPP - 1}, 1);
    expect_pushed(0, '{9, 12, 28, 20, PPP}, 0);
    expect_rejected(0, '{3, 6, 30, 20, 21, 24, 25, PPP - 1, PPP}, 0);
    expect_rejected(0, '{9, 12, 28}, 1);
    expect_pushed(1, '{5, 11, PPP + 9}, 1);
    expect_rejected(1, '{5, 11, PPP + 9}, 0);
    expect_rejected(1, '{8, PPP + 8, PPP + 10}, 1);

    // outside copies of a retiring tag held back by a full port FIFO are not
    // counted at the retire and leave once the FIFO drains
    @(negedge clk);
    fifo_full[1] = 1'b1;
    start = cycle + 10;
    for (int k = 0; k < 4; k++) put(PPP + 2 * k, 2, -5 - k, start + 2 * k);
    put(PPP + 13, 2, 100, start + 8);
    retire_cycle = start + 30;
    retire_in(2, retire_cycle);
    wait (cycle == retire_cycle + 40);
    @(negedge clk);
    fifo_full[1] = 1'b0;
    settle();
    expect_pushed(0, '{PPP + 2, PPP + 6}, 1);
    expect_eq("pushes of pixel 16 after the retire", pushes_of(0, PPP), 1);
    expect_eq("pushes of pixel 20 after the retire", pushes_of(0, PPP + 4), 1);
    expect_rejected(0, '{PPP, PPP + 2, PPP + 4, PPP + 6}, 0);
    expect_rejected(0, '{PPP + 13}, 1);
    expect_eq("losses", losses_seen, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Unfiltered events of the other row parity on the burst's port while its
  // final events drain, every second and every third cycle
  // ---------------------------------------------------------------------------
  task automatic test_paced_mixed();
    set_row(0, 1'b1, 1, 2);
    set_row(1, 1'b0, 1, 2);
    for (int round = 0; round < 4; round++) begin
      int start;
      int h;
      int tag;
      int gap;
      int count;
      h     = int'(hold);
      tag   = 2 * round;
      gap   = (round < 2) ? 2 : 3;
      count = (round < 2) ? 120 : 80;
      start = ((cycle + 20) & ~1) + (round % 2);
      late_burst(tag, start, PPP - 1, PPP);
      fire_in(tag + 1, 1'b0, 1'b1, start - 10);
      for (int k = 0; k < count; k++) put(2 + (k % 4), tag + 1, 500 + k, start + h - 2 + gap * k);
      settle();
    end
    expect_eq("pushes of the burst pixel", pushes_of(0, PPP - 1), 4 * 64);
    expect_eq("pushes of the partner pixel", pushes_of(0, PPP), 4 * 8);
    expect_eq("unfiltered pushes", pushes_of(0, 2) + pushes_of(0, 3) + pushes_of(0, 4)
              + pushes_of(0, 5), 2 * 120 + 2 * 80);
    expect_eq("losses", losses_seen, 0);
  endtask
