// =============================================================================
// mlh_tb_fire_monitor.sv : fire intervals at pass boundaries
// =============================================================================

module mlh_tb_fire_monitor
  import mlh_tb_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_fire,
    input logic [             15:0] i_fire_row,
    input logic                     i_psel,
    input logic                     i_penable,
    input logic                     i_pwrite,
    input logic [TB_APB_ADDR_W-1:0] i_paddr,
    input logic [TB_APB_DATA_W-1:0] i_pwdata,
    input logic                     i_pready,
    input logic                     i_pslverr
);

  timeunit 1ns; timeprecision 1ps;

  localparam logic [TB_APB_ADDR_W-1:0] CTRL_ADDR = 12'h008;
  localparam int RUN_START_BIT = 0;
  localparam int STATS_CLEAR_BIT = 3;
  localparam int INTERLEAVE_BIT = 4;
  localparam longint WAIT_COUNT_MAX = 16_777_215;
  localparam longint STAT_MAX = 64'hFFFF_FFFF;

  // ===========================================================================
  // Settings of the test
  // ===========================================================================
  // Shot counts of 0 leave the pass kind to the row order alone, so the
  // coarse-to-fine boundary of a lone row is then not seen.
  int     shot_period = 0;
  int     coarse_shots = 0;
  bit     check_boundaries = 1'b0;

  // ===========================================================================
  // Record
  // ===========================================================================
  typedef struct {
    longint last_fire[2];
    int     fires[2];
    int     blocks;
  } row_fires_t;

  longint     cycle = 0;
  int         errors = 0;
  bit         run_interleaved = 1'b0;
  bit         run_pending = 1'b0;
  bit         any_fire = 1'b0;
  int         previous_row;
  bit         previous_fine;
  longint     previous_cycle;
  row_fires_t rows[int];

  int         boundaries = 0;
  int         boundary_kinds[2][2];
  longint     longest = 0;
  longint     shortest = 0;
  longint     worst = 0;
  longint     pass_wait = 0;
  bit         pass_wait_unknown = 1'b0;

  function automatic int period_cycles();
    return (shot_period == 0) ? 1 : shot_period;
  endfunction

  function automatic void clear_run();
    rows.delete();
    boundaries = 0;
    boundary_kinds = '{default: 0};
    longest = 0;
    shortest = 0;
    worst = 0;
    any_fire = 1'b0;
  endfunction

  function automatic bit is_fine(int row);
    if (!rows.exists(row)) return 1'b0;
    if (coarse_shots > 0) return rows[row].fires[0] >= coarse_shots;
    // a row seen before its current block has ended its coarse pass
    return rows[row].blocks > 1;
  endfunction

  // ===========================================================================
  // Run control on the APB pins, then fires
  // ===========================================================================
  // A start while a run is busy is ignored by the block but taken here, so a
  // test that does so must not arm the boundary check.
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      clear_run();
      run_pending       = 1'b0;
      run_interleaved   = 1'b0;
      pass_wait         = 0;
      pass_wait_unknown = 1'b0;
    end else if (i_psel && i_penable && i_pready && i_pwrite && !i_pslverr
                 && i_paddr == CTRL_ADDR) begin
      if (i_pwdata[RUN_START_BIT]) begin
        run_pending     = 1'b1;
        run_interleaved = i_pwdata[INTERLEAVE_BIT];
      end
      if (i_pwdata[STATS_CLEAR_BIT]) begin
        pass_wait         = 0;
        pass_wait_unknown = 1'b0;
      end
    end

    if (i_rst_n && i_fire) begin
      int  row;
      bit  fine;
      bit  new_block;
      row = int'(i_fire_row);
      if (run_pending || !any_fire) begin
        clear_run();
        run_pending = 1'b0;
        new_block   = 1'b1;
      end else begin
        new_block = row != previous_row;
      end
      if (!rows.exists(row)) begin
        row_fires_t blank;
        blank.last_fire  = '{-1, -1};
        blank.fires      = '{0, 0};
        blank.blocks     = 0;
        rows[row] = blank;
      end
      if (new_block) rows[row].blocks++;
      fine = is_fine(row);

      // pass boundary, the first fire of every pass but the run's first
      if (any_fire && (new_block || fine != previous_fine)) begin
        longint interval;
        longint excess;
        interval = cycle - previous_cycle;
        boundaries++;
        boundary_kinds[previous_fine][fine]++;
        if (interval > longest) longest = interval;
        if (shortest == 0 || interval < shortest) shortest = interval;
        if (worst == 0 || abs_distance(interval) > abs_distance(worst)) worst = interval;
        if (run_interleaved) begin
          excess = interval - period_cycles();
          if (interval > WAIT_COUNT_MAX) pass_wait_unknown = 1'b1;
          else if (excess > 0) pass_wait = (pass_wait + excess > STAT_MAX) ? STAT_MAX :
                                           pass_wait + excess;
          if (check_boundaries && interval != period_cycles()) begin
            errors++;
            $error("fire interval %0d cycles at the boundary from row %0d %s to row %0d %s, cycle %0d, shot period %0d",
                   interval, previous_row, previous_fine ? "fine" : "coarse", row,
                   fine ? "fine" : "coarse", cycle, period_cycles());
          end
        end
      end

      rows[row].last_fire[fine] = cycle;
      rows[row].fires[fine]++;
      any_fire       = 1'b1;
      previous_row   = row;
      previous_fine  = fine;
      previous_cycle = cycle;
    end
  end

  function automatic longint abs_distance(longint interval);
    return (interval > period_cycles()) ? interval - period_cycles() : period_cycles() - interval;
  endfunction

  // ===========================================================================
  // Results
  // ===========================================================================
  function automatic longint last_fire(int row, bit fine);
    return rows.exists(row) ? rows[row].last_fire[fine] : -1;
  endfunction

  // Prints the boundary count and the worst interval. Only an interleaved run
  // is judged, because the laser of a release run idles during each zoom.
  function automatic void report(string name, int expected_boundaries);
    $display("%s: %0d pass boundaries (C-C %0d, C-F %0d, F-F %0d, F-C %0d), fire interval %0d to %0d cycles, shot period %0d, %s run",
             name, boundaries, boundary_kinds[0][0], boundary_kinds[0][1], boundary_kinds[1][1],
             boundary_kinds[1][0], shortest, longest, period_cycles(),
             run_interleaved ? "interleaved" : "release");
    if (!run_interleaved) return;
    $display("MEASURE %s_fire_boundaries %0d boundaries target %0d %s", name, boundaries,
             expected_boundaries, (boundaries == expected_boundaries) ? "met" : "missed");
    $display("MEASURE %s_fire_interval_worst %0d cycles target %0d %s", name, worst,
             period_cycles(), (boundaries > 0 && worst == period_cycles()) ? "met" : "missed");
    if (boundaries != expected_boundaries) begin
      errors++;
      $error("%0d pass boundaries seen, %0d expected", boundaries, expected_boundaries);
    end
  endfunction

  // PASS_WAIT as read, against the excess intervals seen since reset or the
  // last statistics clear
  function automatic void check_pass_wait(longint value);
    if (pass_wait_unknown) begin
      errors++;
      $error("PASS_WAIT not predicted, a boundary interval exceeded %0d cycles", WAIT_COUNT_MAX);
    end else if (value != pass_wait) begin
      errors++;
      $error("PASS_WAIT %0d, the fire intervals give %0d", value, pass_wait);
    end else begin
      $display("PASS_WAIT %0d cycles, as the fire intervals give", value);
    end
  endfunction

endmodule
