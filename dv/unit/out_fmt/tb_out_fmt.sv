// =============================================================================
// tb_out_fmt.sv : row packets of the formatter against a packet model
// =============================================================================

module tb_out_fmt;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

`ifdef OF_SMALL
  localparam int NUM_PIXELS = 32;
  localparam int NUM_ECHOES = 2;
`else
  localparam int NUM_PIXELS = 128;
  localparam int NUM_ECHOES = 4;
`endif
  localparam int NUM_ERR_SRC = 12;
  localparam int ERR_DEPTH = 16;
  localparam int WATCHDOG = 400000;

  // scenarios
  localparam int SC_FRAMING = 0;
  localparam int SC_NO_ECHO = 1;
  localparam int SC_STALL = 2;
  localparam int SC_LONG = 3;
  localparam int SC_NEXT_ROW = 4;
  localparam int SC_OVERFLOW = 5;
  localparam int SC_BACK2BACK = 6;
  localparam int SC_TRUNCATE = 7;
  localparam int SC_RESET = 8;
  localparam int SC_INTERLEAVE = 9;
  localparam int SC_IL_STALL = 10;
  localparam int SC_TOTALS = 11;
  localparam int SC_IL_TOTALS = 12;
  localparam int SC_GHOST = 13;
  localparam int SC_IL_GHOST = 14;

  int scenario;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                         clk = 1'b0;
  logic                         rst_n;
  row_cfg_t   [            1:0] row_cfg;
  logic                         stats_clear;
  logic                         pass_end;
  pass_info_t                   pass_end_info;
  logic                         in_valid;
  range_out_t                   in_item;
  logic                         in_ready;
  logic       [NUM_ERR_SRC-1:0] err_valid;
  err_event_t [NUM_ERR_SRC-1:0] err;
  logic       [1:0][ERR_LOST_W-1:0] err_lost;
  logic                         tvalid;
  logic                         tready;
  logic       [     AXIS_W-1:0] tdata;
  logic                         tlast;
  logic                         row_closed;
  logic                         row_closed_parity;
  logic       [           31:0] stat_dropped;
  logic       [           31:0] stat_rows;
  logic                         irq_overflow;

  always #1 clk = ~clk;

  mlh_out_fmt #(
    .NUM_PIXELS (NUM_PIXELS),
    .NUM_ECHOES (NUM_ECHOES),
    .NUM_ERR_SRC(NUM_ERR_SRC)
  ) dut (
    .i_clk              (clk),
    .i_rst_n            (rst_n),
    .i_row_cfg          (row_cfg),
    .i_stats_clear      (stats_clear),
    .i_pass_end         (pass_end),
    .i_pass_end_info    (pass_end_info),
    .i_valid            (in_valid),
    .i_echo             (in_item),
    .o_ready            (in_ready),
    .i_err_valid        (err_valid),
    .i_err              (err),
    .i_err_lost         (err_lost),
    .o_tvalid           (tvalid),
    .i_tready           (tready),
    .o_tdata            (tdata),
    .o_tlast            (tlast),
    .o_row_closed       (row_closed),
    .o_row_closed_parity(row_closed_parity),
    .o_stat_err_dropped (stat_dropped),
    .o_stat_rows        (stat_rows),
    .o_irq_err_overflow (irq_overflow)
  );

  // ===========================================================================
  // Scenario knobs
  // ===========================================================================
  int num_rows;
  int stall_pct;
  int long_stall_pct;
  int err_permille;
  int found_pct;
  int max_items;
  int valid_pct;
  int pass_gap;
  bit err_other_parity;
  bit check_gaps;
  bit interleave;
  bit filter_fields;
  bit ghost_fields;

  initial begin
    if (!$value$plusargs("scenario=%d", scenario) || !(scenario inside {[SC_FRAMING : SC_IL_GHOST]}))
      $fatal(1, "no scenario, +scenario=N expected");
    num_rows         = 4;
    stall_pct        = 0;
    long_stall_pct   = 0;
    err_permille     = 1;
    found_pct        = 60;
    max_items        = NUM_ECHOES;
    valid_pct        = 90;
    pass_gap         = 50;
    err_other_parity = 1'b0;
    check_gaps       = 1'b0;
    interleave       = 1'b0;
    filter_fields    = 1'b0;
    ghost_fields     = 1'b0;
    case (scenario)
      SC_NO_ECHO: begin
        found_pct = 0;
        err_permille = 0;
        num_rows = 2;
      end
      SC_STALL: begin
        stall_pct = 25;
        num_rows  = 5;
      end
      SC_LONG: begin
        stall_pct      = 25;
        long_stall_pct = 1;
      end
      SC_NEXT_ROW: begin
        err_permille     = 2;
        err_other_parity = 1'b1;
        num_rows         = 6;
        stall_pct        = 25;
      end
      SC_OVERFLOW: begin
        err_permille = 30;
        num_rows = 4;
      end
      SC_BACK2BACK: begin
        num_rows = 8;
        pass_gap = 2;
        valid_pct = 100;
        err_permille = 1;
        check_gaps = 1'b1;
      end
      SC_RESET: begin
        err_permille = 2;
        stall_pct    = 25;
        num_rows     = 3;
      end
      SC_TRUNCATE: begin
        found_pct = 90;
        max_items = NUM_ECHOES + 3;
      end
      SC_INTERLEAVE: begin
        interleave   = 1'b1;
        num_rows     = 7;
        pass_gap     = 20;
        err_permille = 3;
      end
      SC_IL_STALL: begin
        interleave     = 1'b1;
        num_rows       = 6;
        stall_pct      = 25;
        long_stall_pct = 1;
        err_permille   = 4;
      end
      SC_TOTALS: begin
        filter_fields = 1'b1;
        num_rows      = 8;
        stall_pct     = 25;
        err_permille  = 2;
      end
      SC_IL_TOTALS: begin
        filter_fields = 1'b1;
        interleave    = 1'b1;
        num_rows      = 8;
        stall_pct     = 25;
        pass_gap      = 20;
        err_permille  = 3;
      end
      SC_GHOST: begin
        filter_fields = 1'b1;
        ghost_fields  = 1'b1;
        num_rows      = 8;
        stall_pct     = 25;
        err_permille  = 2;
        max_items     = NUM_ECHOES + 1;
      end
      SC_IL_GHOST: begin
        filter_fields = 1'b1;
        ghost_fields  = 1'b1;
        interleave    = 1'b1;
        num_rows      = 12;
        stall_pct     = 25;
        long_stall_pct = 1;
        pass_gap      = 20;
        err_permille  = 3;
        max_items     = NUM_ECHOES + 1;
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Row stimulus and expected records
  // ===========================================================================
  int                                   errors = 0;
  int                                   truncated_pixels = 0;
  int                                   cycle = 0;
  int                                   rows_closed = 0;
  int                                   interleaved_pairs = 0;
  int                                   fine_end_cycle       [int];
  logic       [       1:0][SHOTS_W-1:0] coarse_shots_q;
  logic       [AXIS_W-1:0]              exp_header           [int];
  logic       [AXIS_W-1:0]              exp_rec              [int];  // row x 1024 + beat
  range_out_t                           row_items            [int]                       [$];
  int                                   row_beats            [int];  // pixel record beats
  bit                                   fine_ready           [int];
  int                                   last_item_cycle      [int];

  int ghost_mix[4];  // rows by ghost_en and totals_beat

  function automatic row_cfg_t random_cfg(input int row);
    row_cfg_t cfg;
    cfg                 = '0;
    cfg.coarse_bins     = COARSE_BINS_W'($urandom_range(128, 512));
    cfg.coarse_width    = 2'($urandom);
    cfg.fine_bins       = FINE_BINS_W'($urandom_range(16, 64));
    cfg.fine_width      = 2'($urandom);
    cfg.num_windows     = 3'($urandom_range(1, NUM_ECHOES));
    cfg.interp_parabola = 1'($urandom);
    cfg.dump_fine       = 1'($urandom);
    // filter fields in the new scenarios only, so the others keep their draws
    if (filter_fields) begin
      cfg.coinc_en     = 1'($urandom);
      cfg.coinc_min    = 2'($urandom);
      cfg.coinc_window = COINC_WINDOW_W'($urandom);
      cfg.totals_beat  = ($urandom_range(0, 9) < 6);
    end
    // Ghost rows take the four mixes of ghost_en and totals_beat in turn, so
    // the two rows of an interleaved pair always differ.
    if (ghost_fields) begin
      cfg.ghost_en     = ((row % 4) >= 2);
      cfg.totals_beat  = ((row % 2) == 1);
      cfg.ghost_span   = GHOST_SPAN_W'($urandom);
      cfg.ghost_tol    = GHOST_TOL_W'($urandom);
      cfg.ghost_ratio  = GHOST_RATIO_W'($urandom);
      cfg.ghost_thresh = PHOTON_W'($urandom);
    end
    return cfg;
  endfunction

  // items of one row in an order the range estimator may use
  task automatic build_row(input int row, input row_cfg_t cfg);
    range_out_t lane_items [ NUM_BANKS] [$];
    int         pixel_items[NUM_PIXELS];
    bit         complete   [NUM_PIXELS];
    int         lowest;
    int         left;
    range_out_t list       [         $];

    for (int pixel = 0; pixel < NUM_PIXELS; pixel++) begin
      int                         count;
      int                         found;
      bit                         over;
      pix_flags_t                 flags;
      echo_rec_t                  slots   [MAX_WINDOWS];
      logic       [AMBIENT_W-1:0] ambient;
      pix_totals_t                totals;
      logic       [MAX_WINDOWS-1:0] retro;
      logic       [GHOST_CNT_W-1:0] ghosts;
      int                         beats;
      bit                         three;
      three = cfg.totals_beat || cfg.ghost_en;
      retro = '0;
      count = $urandom_range(1, max_items);
      found = 0;
      over  = 1'b0;
      flags = '0;
      foreach (slots[slot]) slots[slot] = '0;
      for (int item = 0; item < count; item++) begin
        range_out_t entry;
        entry          = '0;
        entry.pixel    = PIXEL_W'(pixel);
        entry.window   = WIN_W'(item);
        entry.parity   = 1'(row);
        entry.pix_last = (item == count - 1);
        entry.found    = ($urandom_range(0, 99) < found_pct);
        entry.echo     = echo_rec_t'(ECHO_REC_W'({$urandom, $urandom}));
        entry.ambient  = AMBIENT_W'($urandom);
        entry.flags    = pix_flags_t'(8'(($urandom_range(0, 9) == 0) ? $urandom : 0));
        if (filter_fields) entry.totals = pix_totals_t'({$urandom, $urandom});
        // Rows without ghost rejection get ghost fields too, which the
        // formatter must not send.
        if (ghost_fields) begin
          entry.retro  = 1'($urandom);
          entry.ghosts = GHOST_CNT_W'($urandom_range(0, NUM_CANDS));
        end
        if (scenario == SC_NO_ECHO) begin
          entry.flags.discarded = 1'b1;
          entry.flags.overrun   = 1'b1;
        end
        flags = flags | entry.flags;
        if (entry.found && found < NUM_ECHOES) begin
          slots[found] = entry.echo;
          retro[found] = entry.retro;
          found++;
        end else if (entry.found) begin
          if (!over) truncated_pixels++;
          over            = 1'b1;
          flags.truncated = 1'b1;
        end
        ambient = entry.ambient;
        totals  = entry.totals;
        ghosts  = entry.ghosts;
        lane_items[pixel%NUM_BANKS].push_back(entry);
      end
      pixel_items[pixel]          = count;
      complete[pixel]             = 1'b0;
      // the totals and ghost count of a record are those of the pixel's last
      // item, and the retroreflector bits those of its found items
      beats                             = three ? 3 : 2;
      exp_rec[row*1024+beats*pixel]     = {PIXEL_W'(pixel), 3'(found), 8'(row), 6'd0, slots[1], slots[0]};
      exp_rec[row*1024+beats*pixel+1]   = {ambient, flags, slots[3], slots[2]};
      if (three) begin
        exp_rec[row*1024+beats*pixel+2] = {PIXEL_W'(pixel), 49'd0,
                                           cfg.ghost_en ? retro : 4'd0,
                                           cfg.ghost_en ? ghosts : 4'd0,
                                           totals.coarse_reject, totals.fine_reject,
                                           totals.coarse_oow, totals.fine_oow};
      end
    end
    row_beats[row] = NUM_PIXELS * ((cfg.totals_beat || cfg.ghost_en) ? 3 : 2);

    // merge lanes: an item of pixel q waits until pixels below q - 7 are complete
    lowest = 0;
    left   = 0;
    foreach (pixel_items[pixel]) left += pixel_items[pixel];
    while (left > 0) begin
      int lanes[$];
      int pick;
      range_out_t entry;
      lanes.delete();
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        if (lane_items[lane].size() > 0 && int'(lane_items[lane][0].pixel) < lowest + NUM_BANKS) begin
          lanes.push_back(lane);
        end
      end
      pick  = lanes[$urandom_range(0, lanes.size()-1)];
      entry = lane_items[pick].pop_front();
      list.push_back(entry);
      left--;
      if (entry.pix_last) complete[entry.pixel] = 1'b1;
      while (lowest < NUM_PIXELS && complete[lowest]) lowest++;
    end
    row_items[row] = list;
  endtask

  // pass ends of one row
  logic [SHOTS_W-1:0] row_coarse[int];
  logic [SHOTS_W-1:0] row_fine  [int];

  task automatic start_row(input int row);
    row_cfg_t cfg;
    wait (rows_closed >= row - 1);
    @(posedge clk);
    cfg = random_cfg(row);
    row_cfg[row%2] <= cfg;
    if (ghost_fields) ghost_mix[row%4]++;
    build_row(row, cfg);
  endtask

  task automatic coarse_end(input int row, input bit half);
    row_coarse[row]           = SHOTS_W'($urandom_range(0, 1024));
    row_fine[row]             = SHOTS_W'($urandom_range(0, 1024));
    pass_end                  <= 1'b1;
    pass_end_info.row         <= 16'(row);
    pass_end_info.valid_shots <= row_coarse[row];
    pass_end_info.ctx         <= '{half: half, pass: PASS_COARSE, parity: 1'(row)};
    @(posedge clk);
    pass_end <= 1'b0;
  endtask

  task automatic fine_end(input int row, input bit half);
    logic [SHOTS_W-1:0] fine;
    fine                      = row_fine[row];
    pass_end                  <= 1'b1;
    pass_end_info.row         <= 16'(row);
    pass_end_info.valid_shots <= fine;
    pass_end_info.ctx         <= '{half: half, pass: PASS_FINE, parity: 1'(row)};
    @(posedge clk);
    pass_end <= 1'b0;
    fine_end_cycle[row] = cycle;
    fine_ready[row] = 1'b1;
    exp_header[row] = {
      4'hA,
      16'(row),
      1'(row),
      row_coarse[row],
      fine,
      row_cfg[row%2].coarse_bins,
      row_cfg[row%2].coarse_width,
      row_cfg[row%2].fine_bins,
      row_cfg[row%2].fine_width,
      8'(NUM_PIXELS - 1),
      3'(NUM_ECHOES),
      row_cfg[row%2].interp_parabola,
      row_cfg[row%2].coinc_en,
      row_cfg[row%2].coinc_en ? row_cfg[row%2].coinc_min : 2'd0,
      row_cfg[row%2].coinc_en ? row_cfg[row%2].coinc_window : 8'd0,
      row_cfg[row%2].totals_beat || row_cfg[row%2].ghost_en,
      row_cfg[row%2].ghost_en,
      row_cfg[row%2].ghost_en ? row_cfg[row%2].ghost_span : 4'd0,
      row_cfg[row%2].ghost_en ? row_cfg[row%2].ghost_tol : 3'd0,
      row_cfg[row%2].ghost_en ? row_cfg[row%2].ghost_ratio : 8'd0,
      row_cfg[row%2].ghost_en ? row_cfg[row%2].ghost_thresh : 12'd0,
      12'd0
    };
  endtask

  // Pass ends, two rows queued at most. Without interleaving one row at a
  // time; interleaved, rows in pairs with both coarse pass ends ahead of both
  // fine pass ends, and now and then a row alone.
  initial begin
    pass_end      = 1'b0;
    pass_end_info = '0;
    row_cfg       = '0;
    // a reset restarts the rows from zero
    forever begin
      wait (rst_n === 1'b1);
      fork
        begin
          int row;
          row = 0;
          while (row < num_rows) begin
            bit pair;
            pair = interleave && (row + 1 < num_rows) && ($urandom_range(0, 4) != 0);
            start_row(row);
            repeat ($urandom_range(1, pass_gap)) @(posedge clk);
            coarse_end(row, interleave ? 1'(row) : 1'b0);
            if (pair) begin
              start_row(row + 1);
              repeat ($urandom_range(0, pass_gap)) @(posedge clk);
              coarse_end(row + 1, 1'(row + 1));
            end
            repeat ($urandom_range(0, pass_gap)) @(posedge clk);
            fine_end(row, interleave ? 1'(row) : 1'b1);
            if (pair) begin
              // the fine pass ends of a pair may come in consecutive cycles
              if ($urandom_range(0, 1) == 0) repeat ($urandom_range(1, pass_gap)) @(posedge clk);
              fine_end(row + 1, 1'(row + 1));
              interleaved_pairs++;
            end
            row += pair ? 2 : 1;
          end
        end
        @(negedge rst_n);
      join_any
      disable fork;
      wait (rst_n !== 1'b1);
      pass_end = 1'b0;
      fine_ready.delete();
      fine_end_cycle.delete();
    end
  end

  // items, rows in order, with the valid held until taken
  initial begin
    in_valid = 1'b0;
    in_item  = '0;
    forever begin
      wait (rst_n === 1'b1);
      fork
        begin
          // driven at the falling edge, where o_ready is settled for the next edge
          @(negedge clk);
          for (int row = 0; row < num_rows; row++) begin
            while (!fine_ready.exists(row)) @(negedge clk);
            foreach (row_items[row][idx]) begin
              bit taken;
              while ($urandom_range(0, 99) >= valid_pct) @(negedge clk);
              in_valid = 1'b1;
              in_item  = row_items[row][idx];
              do begin
                taken = in_ready;
                @(negedge clk);
              end while (!taken);
              last_item_cycle[row] = cycle;
              in_valid = 1'b0;
            end
          end
        end
        @(negedge rst_n);
      join_any
      disable fork;
      wait (rst_n !== 1'b1);
      in_valid = 1'b0;
    end
  end

  // ===========================================================================
  // Error events and stream ready
  // ===========================================================================
  int out_row = 0;  // row of the packet on the stream
  int out_beat = 0;  // beat index in that packet
  int event_seq = 0;

  // driven at the falling edge, and always on in the first cycle after reset
  initial begin
    logic was_low;
    err_valid = '0;
    err       = '0;
    err_lost  = '0;
    was_low   = 1'b1;
    forever begin
      @(negedge clk);
      // events that a source reports lost before the queues
      for (int parity = 0; parity < 2; parity++) begin
        err_lost[parity] = '0;
        if ($urandom_range(0, 9999) < err_permille * 2 && (out_row < num_rows)) begin
          err_lost[parity] = ERR_LOST_W'($urandom_range(1, (1 << ERR_LOST_W) - 1));
        end
      end
      for (int src = 0; src < NUM_ERR_SRC; src++) begin
        err_event_t entry;
        logic       parity;
        parity = 1'($urandom);
        if (err_other_parity) begin
          // mostly events of the next row while this row's packet is out
          parity = ($urandom_range(0, 3) != 0) ? 1'(out_row + 1) : 1'(out_row);
        end
        entry          = err_event_t'($bits(err_event_t)'({$urandom, $urandom}));
        entry.parity   = parity;
        entry.source   = err_src_e'(4'($urandom_range(1, 8)));
        entry.info     = {1'b0, parity, 14'(src), 16'(event_seq)};
        err_valid[src] = ($urandom_range(0, 9999) < err_permille * 5) && (out_row < num_rows);
        err_valid[src] = err_valid[src] || (src == 0 && was_low && rst_n);
        err[src]       = entry;
        event_seq++;
      end
      was_low = !rst_n;
    end
  end

  initial begin
    tready = 1'b0;
    forever begin
      @(negedge clk);
      if (long_stall_pct > 0 && $urandom_range(0, 999) < long_stall_pct) begin
        tready = 1'b0;
        repeat ($urandom_range(50, 400)) @(negedge clk);
      end
      tready = ($urandom_range(0, 99) >= stall_pct);
    end
  end

  // ===========================================================================
  // Packet model and checks
  // ===========================================================================
  err_event_t              queue_model            [2] [$];
  int                      present                [2];
  bit                      in_reset = 1'b0;
  int                      lost                   [2];
  int                      total_lost = 0;
  int                      loss_cycles = 0;
  int                      irq_cycles = 0;
  err_event_t              exp_errors             [$];
  int                      exp_lost;
  logic                    prev_can_load = 1'b0;
  logic                    prev_stall = 1'b0;
  logic       [AXIS_W-1:0] prev_data;
  logic                    prev_last;
  logic                    prev_loss = 1'b0;
  logic                    prev_trailer = 1'b0;
  int                      prev_trailer_row = 0;
  int                      closed_seen = 0;
  int                      gap_cycles = 0;
  int                      latency_max = 0;
  int                      packet_errors_seen = 0;
  int                      three_beat_rows = 0;

  function automatic int beats_of(input int row);
    return row_beats.exists(row) ? row_beats[row] : 2 * NUM_PIXELS;
  endfunction

  function automatic logic [AXIS_W-1:0] error_beat(input err_event_t entry);
    return {
      4'hE, entry.source, entry.code, entry.pixel, entry.pixel_ok, entry.unit, entry.info, 64'd0
    };
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_reset && (tvalid || row_closed || irq_overflow)) begin
        $error("output active in reset");
        errors++;
      end
      in_reset   = 1'b1;
      present[0] = 0;
      present[1] = 0;
      lost[0]    = 0;
      lost[1]    = 0;
      queue_model[0].delete();
      queue_model[1].delete();
      exp_errors.delete();
      out_row       = 0;
      out_beat      = 0;
      rows_closed   = 0;
      total_lost    = 0;
      closed_seen   = 0;
      prev_can_load = 1'b0;
      prev_stall    = 1'b0;
      prev_loss     = 1'b0;
      prev_trailer  = 1'b0;
    end else begin
      logic accepted;
      int   loss_now;
      in_reset = 1'b0;
      cycle++;
      accepted = tvalid && tready;

      // handshake rules
      if (prev_stall && !(tvalid && tdata == prev_data && tlast == prev_last)) begin
        $error("beat changed or withdrawn before it was accepted");
        errors++;
      end
      if (irq_overflow !== prev_loss) begin
        $error("overflow interrupt %0b, expected %0b", irq_overflow, prev_loss);
        errors++;
      end
      irq_cycles += irq_overflow;
      if (row_closed !== prev_trailer ||
          (row_closed && row_closed_parity !== 1'(prev_trailer_row))) begin
        $error("row close pulse wrong after the trailer of row %0d", prev_trailer_row);
        errors++;
      end
      closed_seen += row_closed;

      // an error beat loaded at the previous edge left its queue then
      if (prev_can_load && tvalid && out_beat > beats_of(out_row) && !tlast) begin
        present[out_row%2]--;
      end

      // no idle cycle between the last pixel and the trailer
      if (out_beat > beats_of(out_row) && !tvalid) begin
        $error("idle cycle inside the error records of row %0d", out_row);
        errors++;
      end
      if (check_gaps && out_beat > 0 && !tvalid) gap_cycles++;

      // beat check
      if (accepted) begin
        logic [AXIS_W-1:0] expected;
        logic              exp_last;
        exp_last = 1'b0;
        if (out_beat == 0) begin
          expected = exp_header[out_row];
        end else if (out_beat <= beats_of(out_row)) begin
          expected = exp_rec[out_row*1024+out_beat-1];
        end else if (out_beat - beats_of(out_row) - 1 < exp_errors.size()) begin
          expected = error_beat(exp_errors[out_beat-beats_of(out_row)-1]);
          packet_errors_seen++;
          if (tdata[94] !== 1'(out_row)) begin
            $error("row %0d carries an error record of the other parity", out_row);
            errors++;
          end
        end else begin
          expected = {4'hF, 16'(out_row), 16'(exp_errors.size()), 16'(exp_lost), 76'd0};
          exp_last = 1'b1;
        end
        if (tdata !== expected || tlast !== exp_last) begin
          $error("row %0d beat %0d: got %h last %0b, expected %h last %0b", out_row, out_beat,
                 tdata, tlast, expected, exp_last);
          errors++;
        end

        // snapshot of the row's queue at its last pixel beat
        if (out_beat == beats_of(out_row)) begin
          exp_errors = queue_model[out_row%2];
          queue_model[out_row%2].delete();
          exp_lost = (lost[out_row%2] > 65535) ? 65535 : lost[out_row%2];
          lost[out_row%2] = 0;
        end

        if (exp_last) begin
          int latency;
          three_beat_rows += (beats_of(out_row) == 3 * NUM_PIXELS);
          latency = cycle - last_item_cycle[out_row];
          if (latency > latency_max) latency_max = latency;
          prev_trailer_row = out_row;
          out_row++;
          out_beat = 0;
          rows_closed++;
          // back-to-back: a queued header follows the trailer at once
          if (check_gaps && fine_end_cycle.exists(
              out_row
            ) && fine_end_cycle[out_row] + 2 < cycle) begin
            fork
              begin
                int row;
                row = out_row;
                @(posedge clk);
                if (!(tvalid && tdata[127:124] == 4'hA)) begin
                  $error("gap between the trailer and the header of row %0d", row);
                  errors++;
                end
              end
            join_none
          end
        end else begin
          out_beat++;
        end
      end
      prev_trailer = accepted && tlast;

      // error events of this cycle
      loss_now = 0;
      for (int src = 0; src < NUM_ERR_SRC; src++) begin
        if (err_valid[src]) begin
          int parity;
          parity = int'(err[src].parity);
          if (present[parity] < ERR_DEPTH) begin
            queue_model[parity].push_back(err[src]);
            present[parity]++;
          end else begin
            lost[parity]++;
            total_lost++;
            loss_now++;
          end
        end
      end
      for (int parity = 0; parity < 2; parity++) begin
        lost[parity] += int'(err_lost[parity]);
        total_lost += int'(err_lost[parity]);
        loss_now += int'(err_lost[parity]);
      end
      prev_loss = (loss_now > 0);
      loss_cycles += (loss_now > 0);

      prev_can_load = !tvalid || tready;
      prev_stall    = tvalid && !tready;
      prev_data     = tdata;
      prev_last     = tlast;
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    rst_n       = 1'b0;
    stats_clear = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        // reset in the middle of the second packet, then run every row again
        if (scenario == SC_RESET) begin
          wait (out_row == 1 && out_beat >= 100);
          @(negedge clk);
          rst_n = 1'b0;
          repeat (4) @(negedge clk);
          rst_n = 1'b1;
        end
        wait (out_row == num_rows);
      end
      begin
        repeat (WATCHDOG) @(posedge clk);
        $error("watchdog: %0d of %0d rows after %0d cycles", out_row, num_rows, WATCHDOG);
        errors++;
      end
    join_any
    repeat (20) @(posedge clk);
    if (stat_rows != 32'(num_rows)) begin
      $error("rows statistic %0d, expected %0d", stat_rows, num_rows);
      errors++;
    end
    if (stat_dropped != 32'(total_lost)) begin
      $error("lost statistic %0d, expected %0d", stat_dropped, total_lost);
      errors++;
    end
    if (closed_seen != num_rows) begin
      $error("%0d row close pulses, expected %0d", closed_seen, num_rows);
      errors++;
    end
    if (scenario == SC_OVERFLOW && total_lost == 0) begin
      $error("no error event was lost, the overflow case was not reached");
      errors++;
    end
    if (scenario == SC_TRUNCATE && truncated_pixels == 0) begin
      $error("no pixel had more echoes than its record holds");
      errors++;
    end
    if (filter_fields && (three_beat_rows == 0 || three_beat_rows == num_rows)) begin
      $error("%0d of %0d rows with a totals beat, both kinds expected", three_beat_rows, num_rows);
      errors++;
    end
    if (ghost_fields && (ghost_mix[0] == 0 || ghost_mix[1] == 0 || ghost_mix[2] == 0 ||
                         ghost_mix[3] == 0)) begin
      $error("rows by ghost_en and totals_beat %0d %0d %0d %0d, every mix expected",
             ghost_mix[0], ghost_mix[1], ghost_mix[2], ghost_mix[3]);
      errors++;
    end
    if (interleave && interleaved_pairs == 0) begin
      $error("no interleaved pair was run");
      errors++;
    end
    if (scenario == SC_NEXT_ROW && packet_errors_seen == 0) begin
      $error("no error record was sent");
      errors++;
    end
    $display(
      "rows %0d, error records %0d, lost %0d, truncated %0d, last item to trailer at most %0d cycles, idle cycles in packets %0d",
      out_row, packet_errors_seen, total_lost, truncated_pixels, latency_max, gap_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
