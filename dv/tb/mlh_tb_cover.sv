// =============================================================================
// mlh_tb_cover.sv : cover points of the top-level test plan
// =============================================================================

module mlh_tb_cover
  import mlh_pkg::*;
#(
    parameter int NUM_PORTS = 8
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic       [NUM_PORTS-1:0]       i_ev_valid,
    input logic       [NUM_PORTS-1:0]       i_ev_seg,
    input logic       [NUM_PORTS-1:0][15:0] i_ev_data,
    input logic       [NUM_PORTS-1:0]       i_ev_parity,
    input port_stats_t [NUM_PORTS-1:0]      i_port_stats,
    input logic                             i_tvalid,
    input logic                             i_tready,
    input logic                             i_psel,
    input logic                             i_penable,
    input logic                             i_pwrite,
    input logic                             i_pready,
    input logic                             i_pslverr,
    input logic       [         11:0]       i_paddr,
    input logic       [         31:0]       i_pwdata,
    input logic                             i_row_start,
    input logic                             i_row_parity,
    input row_cfg_t   [          1:0]       i_row_cfg,
    input logic       [          2:0]       i_seq_state,
    input logic                             i_seq_fine,
    input logic       [NUM_BANKS-1:0]       i_meas_valid,
    input logic       [NUM_BANKS-1:0]       i_meas_ready,
    input echo_meas_t [NUM_BANKS-1:0]       i_meas,
    input logic                             i_fire,
    input logic       [         15:0]       i_fire_row,
    input logic       [         31:0]       i_prdata,
    input logic       [        127:0]       i_tdata,
    input logic                             i_tlast,
    input logic                             i_awvalid,
    input logic                             i_awready,
    input logic       [          3:0]       i_awid,
    input int                               i_retire_cycles
);

  timeunit 1ns; timeprecision 1ps;

  // ===========================================================================
  // Link faults on the pins, by half
  // ===========================================================================
  typedef enum int {
    FAULT_PARITY_UPPER,
    FAULT_PARITY_LOWER,
    FAULT_SLIP_UPPER,
    FAULT_SLIP_LOWER
  } pin_fault_e;

  covergroup pin_fault_cg with function sample (int port, int fault);
    cp_started: coverpoint fault {bins started = {-1};}
    cp_port: coverpoint port iff (fault >= 0) {bins port[] = {[0 : NUM_PORTS - 1]};}
    cp_fault: coverpoint fault {
      bins parity_upper = {FAULT_PARITY_UPPER};
      bins parity_lower = {FAULT_PARITY_LOWER};
      bins slip_upper = {FAULT_SLIP_UPPER};
      bins slip_lower = {FAULT_SLIP_LOWER};
    }
  endgroup

  pin_fault_cg                 pin_fault_cover = new();
  logic        [NUM_PORTS-1:0] upper_open;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_open <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_ev_valid[port]) begin
          if (^{i_ev_data[port], i_ev_parity[port]}) begin
            pin_fault_cover.sample(port, i_ev_seg[port] ? FAULT_PARITY_LOWER : FAULT_PARITY_UPPER);
          end else if (!i_ev_seg[port] && upper_open[port]) begin
            pin_fault_cover.sample(port, FAULT_SLIP_UPPER);
          end else if (i_ev_seg[port] && !upper_open[port]) begin
            pin_fault_cover.sample(port, FAULT_SLIP_LOWER);
          end
          upper_open[port] <= !i_ev_seg[port] && !(^{i_ev_data[port], i_ev_parity[port]});
        end
      end
    end
  end

  // ===========================================================================
  // Link error classes counted by the block
  // ===========================================================================
  covergroup link_class_cg with function sample (int port, int kind);
    cp_started: coverpoint kind {bins started = {-1};}
    cp_port: coverpoint port iff (kind >= 0) {bins port[] = {[0 : NUM_PORTS - 1]};}
    cp_class: coverpoint kind {
      bins single = {STAT_P_SINGLE};
      bins multi = {STAT_P_MULTI};
      bins slip = {STAT_P_SLIP};
      bins down = {STAT_P_DOWN};
      bins prbs_single = {STAT_P_PRBS_SINGLE};
      bins prbs_multi = {STAT_P_PRBS_MULTI};
      bins overrun = {STAT_P_OVERRUN};
      bins down_shots = {STAT_P_DOWN_SHOTS};
    }
  endgroup

  link_class_cg link_class_cover = new();
  logic [NUM_PORTS*STAT_PORT_SLOTS-1:0][31:0] port_stats;
  logic [NUM_PORTS*STAT_PORT_SLOTS-1:0][31:0] port_stats_r;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_slots
    assign port_stats[port*STAT_PORT_SLOTS+:STAT_PORT_SLOTS] = port_stats_slots(i_port_stats[port]);
  end

  always @(posedge i_clk) begin
    for (int slot = 0; slot < NUM_PORTS * STAT_PORT_SLOTS; slot++) begin
      if (i_rst_n && port_stats[slot] > port_stats_r[slot])
        link_class_cover.sample(slot / STAT_PORT_SLOTS, slot % STAT_PORT_SLOTS);
      port_stats_r[slot] <= port_stats[slot];
    end
  end

  // ===========================================================================
  // Stream stall pattern
  // ===========================================================================
  covergroup stall_cg with function sample (int cycles);
    cp_started: coverpoint cycles {bins started = {-1};}
    cp_stall: coverpoint cycles {
      bins none = {0};
      bins short_stall = {[1 : 3]};
      bins medium_stall = {[4 : 15]};
      bins long_stall = {[16 : $]};
    }
  endgroup

  stall_cg stall_cover = new();
  int      stalled = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && i_tvalid) begin
      if (i_tready) begin
        stall_cover.sample(stalled);
        stalled <= 0;
      end else begin
        stalled <= stalled + 1;
      end
    end
  end

  // ===========================================================================
  // Bin widths and counts of every row
  // ===========================================================================
  covergroup row_cfg_cg with function sample (row_cfg_t cfg, int mark);
    cp_started: coverpoint mark {bins started = {-1};}
    cp_coarse_width: coverpoint cfg.coarse_width iff (mark >= 0);
    cp_fine_width: coverpoint cfg.fine_width iff (mark >= 0);
    cp_widths: coverpoint {
      cfg.coarse_width, cfg.fine_width
    } iff (mark >= 0) {
      bins coarse_1ns_fine_62ps = {4'b00_00};
      bins coarse_1ns_fine_500ps = {4'b00_11};
      bins coarse_8ns_fine_500ps = {4'b11_11};
    }
    cp_coarse_bins: coverpoint cfg.coarse_bins iff (mark >= 0) {
      bins lowest = {128}; bins middle = {[129 : 511]}; bins highest = {512};
    }
    cp_fine_bins: coverpoint cfg.fine_bins iff (mark >= 0) {
      bins lowest = {16}; bins middle = {[17 : 63]}; bins highest = {64};
    }
    cp_coarse_shots: coverpoint cfg.coarse_shots iff (mark >= 0) {
      bins lowest = {16}; bins middle = {[17 : 1023]}; bins highest = {1024};
    }
    cp_fine_shots: coverpoint cfg.fine_shots iff (mark >= 0) {
      bins lowest = {16}; bins middle = {[17 : 1023]}; bins highest = {1024};
    }
  endgroup

  row_cfg_cg row_cfg_cover = new();
  logic      row_loaded_r = 1'b0;
  logic      row_loaded_parity_r;

  // the active set is loaded at the row start edge, so it is sampled a cycle later
  always @(posedge i_clk) begin
    row_loaded_r        <= i_rst_n && i_row_start;
    row_loaded_parity_r <= i_row_parity;
    if (row_loaded_r) row_cfg_cover.sample(i_row_cfg[row_loaded_parity_r], 0);
  end

  // ===========================================================================
  // Commit in each row phase
  // ===========================================================================
  typedef enum int {
    PHASE_IDLE,
    PHASE_ROW_WAIT,
    PHASE_COARSE,
    PHASE_ZOOM,
    PHASE_FINE,
    PHASE_RUN_END
  } phase_e;

  covergroup commit_cg with function sample (int phase, bit refused);
    cp_started: coverpoint phase {bins started = {-1};}
    cp_phase: coverpoint phase {
      bins idle = {PHASE_IDLE};
      bins row_wait = {PHASE_ROW_WAIT};
      bins coarse = {PHASE_COARSE};
      bins zoom = {PHASE_ZOOM};
      bins fine = {PHASE_FINE};
      bins run_end = {PHASE_RUN_END};
    }
    cp_refused: coverpoint refused iff (phase >= 0);
  endgroup

  commit_cg commit_cover = new();

  // sequencer state encodings, in declaration order
  function automatic int phase_of(logic [2:0] state, logic fine);
    case (state)
      3'd0: return PHASE_IDLE;
      3'd1, 3'd2, 3'd3: return PHASE_ROW_WAIT;
      3'd4, 3'd5: return fine ? PHASE_FINE : PHASE_COARSE;
      3'd6: return PHASE_ZOOM;
      default: return PHASE_RUN_END;
    endcase
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && i_psel && i_penable && i_pready && i_pwrite && i_paddr == 12'h008 && i_pwdata[2])
      commit_cover.sample(phase_of(i_seq_state, i_seq_fine), i_pslverr);
  end

  // ===========================================================================
  // Echo position in its fine window
  // ===========================================================================
  typedef enum int {
    ECHO_FIRST_BIN,
    ECHO_INSIDE,
    ECHO_LAST_BIN
  } position_e;

  covergroup echo_cg with function sample (int position, bit at_edge);
    cp_started: coverpoint position {bins started = {-1};}
    cp_position: coverpoint position {
      bins first_bin = {ECHO_FIRST_BIN};
      bins middle = {ECHO_INSIDE};
      bins last_bin = {ECHO_LAST_BIN};
    }
    cp_at_edge: coverpoint at_edge iff (position >= 0);
  endgroup

  echo_cg echo_cover = new();

  // ===========================================================================
  // Interleaved runs on the pins
  // ===========================================================================
  localparam logic [11:0] CTRL_ADDR = 12'h008;
  localparam logic [11:0] ROWS_ADDR = 12'h024;
  localparam logic [11:0] STATS_ADDR = 12'h600;
  localparam int PASS_WAIT_SLOT = 78;
  localparam bit SMALL_BUILD = NUM_PORTS < 8;

  typedef enum int {
    MODE_RELEASE,
    MODE_INTERLEAVED
  } run_mode_e;

  typedef enum int {
    KIND_C_TO_C,
    KIND_C_TO_F,
    KIND_F_TO_F,
    KIND_F_TO_C
  } pass_kind_e;

  typedef enum int {
    LONE_ODD_COUNT,
    LONE_STOP,
    LONE_COARSE_DUMP
  } lone_reason_e;

  typedef enum int {
    TWO_PARITIES_DOWN,
    TWO_PARITIES_RELOCK
  } two_parities_e;

  covergroup run_mode_cg with function sample (int mode, bit small_build);
    cp_started: coverpoint mode {bins started = {-1};}
    cp_mode: coverpoint {mode[0], small_build} iff (mode >= 0) {
      bins release_large = {2'b00};
      bins release_small = {2'b01};
      bins interleaved_large = {2'b10};
      bins interleaved_small = {2'b11};
    }
  endgroup

  covergroup boundary_cg with function sample (int kind, bit other_live);
    cp_started: coverpoint kind {bins started = {-1};}
    cp_kind: coverpoint kind {
      bins c_to_c = {KIND_C_TO_C};
      bins c_to_f = {KIND_C_TO_F};
      bins f_to_f = {KIND_F_TO_F};
      bins f_to_c = {KIND_F_TO_C};
    }
    cp_other_live: coverpoint other_live iff (kind >= 0) {
      bins retired = {1'b0}; bins live = {1'b1};
    }
  endgroup

  covergroup lone_row_cg with function sample (int reason);
    cp_started: coverpoint reason {bins started = {-1};}
    cp_reason: coverpoint reason {
      bins odd_count = {LONE_ODD_COUNT};
      bins stop = {LONE_STOP};
      bins coarse_dump = {LONE_COARSE_DUMP};
    }
  endgroup

  covergroup two_parities_cg with function sample (int kind);
    cp_started: coverpoint kind {bins started = {-1};}
    cp_kind: coverpoint kind {
      bins port_down = {TWO_PARITIES_DOWN};
      bins relock = {TWO_PARITIES_RELOCK};
    }
  endgroup

  covergroup pass_wait_cg with function sample (int mark, bit nonzero);
    cp_started: coverpoint mark {bins started = {-1};}
    cp_pass_wait: coverpoint nonzero iff (mark >= 0) {
      bins zero = {1'b0}; bins nonzero = {1'b1};
    }
  endgroup

  run_mode_cg     run_mode_cover = new();
  boundary_cg     boundary_cover = new();
  lone_row_cg     lone_row_cover = new();
  two_parities_cg two_parities_cover = new();
  pass_wait_cg    pass_wait_cover = new();

  // run state from the APB writes
  bit             run_interleaved = 1'b0;
  bit             run_stopped = 1'b0;
  int             rows_to_run = 0;
  int             rows_written = 0;
  bit             stats_cleared = 1'b0;

  // fire blocks of each row, one a pass in a paired row, one in all for a
  // lone row
  int             fire_blocks[int];
  bit             any_fire = 1'b0;
  int             previous_row;
  longint         previous_fire;
  longint         cycle = 0;
  bit             coarse_dumped[4];
  bit             dump_neighbour[int];

  // receiver records of each port since reset
  int             down_records[NUM_PORTS];
  int             relock_records[NUM_PORTS];

  function automatic bit apb_done(bit write);
    return i_rst_n && i_psel && i_penable && i_pready && !i_pslverr && (i_pwrite == write);
  endfunction

  always @(posedge i_clk) begin
    logic [3:0] beat_type;
    cycle <= cycle + 1;
    beat_type = i_tdata[127:124];

    if (!i_rst_n) begin
      run_interleaved = 1'b0;
      run_stopped     = 1'b0;
      stats_cleared   = 1'b0;
      any_fire        = 1'b0;
      fire_blocks.delete();
      dump_neighbour.delete();
      coarse_dumped   = '{default: 1'b0};
      down_records    = '{default: 0};
      relock_records  = '{default: 0};
    end else begin
      // run start, stop and row count
      if (apb_done(1'b1) && i_paddr == ROWS_ADDR) rows_written = int'(i_pwdata[15:0]);
      if (apb_done(1'b1) && i_paddr == CTRL_ADDR) begin
        if (i_pwdata[0]) begin
          run_interleaved = i_pwdata[4];
          run_stopped     = 1'b0;
          rows_to_run     = rows_written;
          any_fire        = 1'b0;
          fire_blocks.delete();
          dump_neighbour.delete();
          run_mode_cover.sample(i_pwdata[4] ? MODE_INTERLEAVED : MODE_RELEASE, SMALL_BUILD);
        end
        if (i_pwdata[1]) run_stopped = 1'b1;
        if (i_pwdata[3]) stats_cleared = 1'b1;
      end

      // pass boundaries of an interleaved run, seen as a change of o_fire_row
      if (i_fire) begin
        int row;
        row = int'(i_fire_row);
        if (!fire_blocks.exists(row)) begin
          fire_blocks[row]       = 0;
          coarse_dumped[row % 4] = 1'b0;
        end
        if (any_fire && row != previous_row && run_interleaved) begin
          bit from_fine;
          bit to_fine;
          from_fine = fire_blocks[previous_row] > 1;
          to_fine   = fire_blocks[row] > 0;
          boundary_cover.sample(
              from_fine ? (to_fine ? KIND_F_TO_F : KIND_F_TO_C) : (to_fine ? KIND_C_TO_F : KIND_C_TO_C),
              cycle - previous_fire < longint'((i_retire_cycles == 0) ? 1 : i_retire_cycles));
        end
        if (!any_fire || row != previous_row) fire_blocks[row]++;
        any_fire      = 1'b1;
        previous_row  = row;
        previous_fire = cycle;
      end

      // coarse dumps by row slot; a lone row before a coarse dump row learns
      // its reason only at that row's dump
      if (i_awvalid && i_awready && !i_awid[1]) begin
        int slot;
        int waiting[$];
        // block variables are static, so the queue is emptied first
        waiting.delete();
        slot = int'({i_awid[2], i_awid[0]});
        coarse_dumped[slot] = 1'b1;
        foreach (dump_neighbour[row]) if ((row + 1) % 4 == slot) waiting.push_back(row);
        foreach (waiting[i]) begin
          lone_row_cover.sample(LONE_COARSE_DUMP);
          dump_neighbour.delete(waiting[i]);
        end
      end

      // lone rows and receiver records on the stream
      if (i_tvalid && i_tready) begin
        if (beat_type == 4'hF && run_interleaved) begin
          int row;
          row = int'(i_tdata[123:108]);
          if (fire_blocks.exists(row) && fire_blocks[row] == 1) begin
            if (coarse_dumped[row % 4]
                || (fire_blocks.exists(row + 1) && coarse_dumped[(row + 1) % 4]))
              lone_row_cover.sample(LONE_COARSE_DUMP);
            else if (run_stopped) lone_row_cover.sample(LONE_STOP);
            else if (rows_to_run > 0 && row == rows_to_run - 1) lone_row_cover.sample(LONE_ODD_COUNT);
            else dump_neighbour[row] = 1'b1;
          end
        end
        if (beat_type == 4'hE && i_tdata[123:120] == 4'd1 && int'(i_tdata[103:96]) < NUM_PORTS) begin
          if (i_tdata[119:112] == 8'd1) down_records[i_tdata[103:96]]++;
          if (i_tdata[119:112] == 8'd2) relock_records[i_tdata[103:96]]++;
        end
      end

      // A port's down or relock records beyond its port-down count show an
      // event raised for two parities, since a port relocks at most once for
      // each time it went down. Lost records only lower the counts.
      if (apb_done(1'b0) && i_paddr >= STATS_ADDR) begin
        int slot;
        slot = int'(i_paddr - STATS_ADDR) / 4;
        if (slot == PASS_WAIT_SLOT) pass_wait_cover.sample(0, i_prdata != 0);
        if (slot < 8 * NUM_PORTS && slot % 8 == STAT_P_DOWN && !stats_cleared) begin
          if (down_records[slot/8] > int'(i_prdata)) two_parities_cover.sample(TWO_PARITIES_DOWN);
          if (relock_records[slot/8] > int'(i_prdata)) two_parities_cover.sample(TWO_PARITIES_RELOCK);
        end
      end
    end
  end

  // ===========================================================================
  // Coincidence filter on the pins
  // ===========================================================================
  // The pairs and decisions below come from a tracker of the rule of its own
  // that reads the event halves, o_fire with o_fire_row, and the APB writes
  // of CAL, GLB_LINK, GLB_COINC and CTRL. The row settings are those of the
  // active sets already sampled for the row set cover. It takes a tag's shot
  // from the fires in turn since reset, sees no invalid shot, refused commit
  // or admission, and so counts every intact event of a filtered row as
  // admitted. Pattern words of the PRBS mode are not events and are skipped.
  localparam int NUM_PIXELS = 16 * NUM_PORTS;
  localparam logic [11:0] LINK_ADDR = 12'h020;
  localparam logic [11:0] COINC_ADDR = 12'h02C;
  localparam logic [11:0] CAL_ADDR = 12'h800;

  typedef enum int {
    PAIR_ONE_PORT,
    PAIR_BACK_TO_BACK,
    PAIR_ACROSS_PORTS,
    PAIR_SAME_CYCLE
  } pair_kind_e;

  typedef enum int {
    END_EXPIRY,
    END_RETIRE
  } copy_end_e;

  typedef struct {
    int     pixel;
    int     port;
    longint shot;
    int     calibrated;
    longint cycle;
    longint retire_at;
    int     window;
    int     need;
    bit     lower_hit;
    bit     upper_hit;
  } coinc_copy_t;

  covergroup coinc_pair_cg with function sample (int kind);
    cp_started: coverpoint kind {bins started = {-1};}
    cp_kind: coverpoint kind {
      bins one_port = {PAIR_ONE_PORT};
      bins back_to_back = {PAIR_BACK_TO_BACK};
      bins across_ports = {PAIR_ACROSS_PORTS};
      bins same_cycle = {PAIR_SAME_CYCLE};
    }
  endgroup

  covergroup coinc_decision_cg with function sample (int need, bit row_end, bit kept, int ending);
    cp_started: coverpoint need {bins started = {-1};}
    cp_min_1: coverpoint kept iff (need == 1 && !row_end) {bins rejected = {0}; bins kept = {1};}
    cp_min_2: coverpoint kept iff (need == 2 && !row_end) {bins rejected = {0}; bins kept = {1};}
    cp_row_end: coverpoint kept iff (need >= 0 && row_end) {bins rejected = {0}; bins kept = {1};}
    cp_reject_at: coverpoint ending iff (need >= 0 && !kept) {
      bins expiry = {END_EXPIRY}; bins retire = {END_RETIRE};
    }
  endgroup

  covergroup coinc_total_cg with function sample (int mark, bit saturated);
    cp_started: coverpoint mark {bins started = {-1};}
    cp_saturated: coverpoint saturated iff (mark >= 0) {bins saturated = {1};}
  endgroup

  covergroup coinc_boundary_cg with function sample (int kind, bit from_filtered, bit to_filtered);
    cp_started: coverpoint kind {bins started = {-1};}
    cp_filtered: coverpoint {from_filtered, to_filtered} iff (kind >= 0) {
      bins filtered_to_filtered = {2'b11};
      bins filtered_to_unfiltered = {2'b10};
      bins unfiltered_to_filtered = {2'b01};
    }
  endgroup

  covergroup coinc_down_cg with function sample (int port, bit filtered);
    cp_started: coverpoint port {bins started = {-1};}
    cp_filtered_row: coverpoint filtered iff (port >= 0) {bins filtered = {1};}
  endgroup

  coinc_pair_cg     coinc_pair_cover = new();
  coinc_decision_cg coinc_decision_cover = new();
  coinc_total_cg    coinc_total_cover = new();
  coinc_boundary_cg coinc_boundary_cover = new();
  coinc_down_cg     coinc_down_cover = new();

  // shots of the eight tags
  int               tag_next = 0;
  longint           tag_shot[8];
  longint           tag_fire[8];
  int               tag_row[8];
  longint           shots_fired = 0;
  int               last_row = -1;
  logic [31:0]      down_seen[NUM_PORTS];

  // calibration of the shadow and of each active set, hold of the run
  logic signed [11:0] cal_shadow[NUM_PIXELS];
  logic signed [11:0] cal_active[2][NUM_PIXELS];
  bit               commit_asked = 1'b0;
  bit               latest_parity = 1'b0;
  bit               prbs_words = 1'b0;
  int               hold_written = 472;
  int               hold_run = 472;

  // event halves and the compare line
  logic [NUM_PORTS-1:0]       upper_seen;
  logic [NUM_PORTS-1:0][15:0] upper_half;
  coinc_copy_t                coinc_line[$];

  // stream position for the totals beats
  int               beat_index = 0;
  bit               totals_row = 1'b0;
  int               record_pixels = 0;

  function automatic bit row_filtered(int row);
    return i_row_cfg[row%2].coinc_en;
  endfunction

  function automatic void coinc_close(coinc_copy_t c, int ending);
    bit row_end;
    bit kept;
    row_end = (c.pixel == 0 || c.pixel == NUM_PIXELS - 1);
    if (row_end) kept = c.lower_hit || c.upper_hit;
    else kept = (int'(c.lower_hit) + int'(c.upper_hit)) >= c.need;
    coinc_decision_cover.sample(c.need, row_end, kept, ending);
  endfunction

  function automatic void coinc_enter(int port, logic [31:0] word);
    coinc_copy_t e;
    int          tag;
    int          parity;
    tag    = int'(word[3:1]);
    parity = tag_row[tag] % 2;
    if (!i_row_cfg[parity].coinc_en) return;
    e.pixel      = int'(word[31:25]);
    e.port       = port;
    e.shot       = tag_shot[tag];
    e.calibrated = int'(word[24:10]) - int'(cal_active[parity][e.pixel%NUM_PIXELS]);
    e.cycle      = cycle;
    e.retire_at  = tag_fire[tag] + longint'((i_row_cfg[parity].retire_time == 0) ? 1
                                            : i_row_cfg[parity].retire_time);
    e.window     = int'(i_row_cfg[parity].coinc_window);
    e.need       = int'(i_row_cfg[parity].coinc_min);
    e.lower_hit  = 1'b0;
    e.upper_hit  = 1'b0;
    foreach (coinc_line[i]) begin
      int gap;
      int apart;
      if (coinc_line[i].shot != e.shot) continue;
      if (coinc_line[i].pixel != e.pixel - 1 && coinc_line[i].pixel != e.pixel + 1) continue;
      apart = coinc_line[i].calibrated - e.calibrated;
      if (apart < -e.window || apart > e.window) continue;
      gap = int'(e.cycle - coinc_line[i].cycle);
      if (coinc_line[i].port == port)
        coinc_pair_cover.sample((gap == 2) ? PAIR_BACK_TO_BACK : PAIR_ONE_PORT);
      else coinc_pair_cover.sample((gap == 0) ? PAIR_SAME_CYCLE : PAIR_ACROSS_PORTS);
      if (coinc_line[i].pixel < e.pixel) begin
        e.lower_hit               = 1'b1;
        coinc_line[i].upper_hit = 1'b1;
      end else begin
        e.upper_hit               = 1'b1;
        coinc_line[i].lower_hit = 1'b1;
      end
    end
    coinc_line.push_back(e);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_next     = 0;
      shots_fired  = 0;
      last_row     = -1;
      down_seen    = '{default: '0};
      commit_asked = 1'b0;
      latest_parity = 1'b0;
      prbs_words   = 1'b0;
      hold_written = 472;
      hold_run     = 472;
      upper_seen   = '0;
      beat_index   = 0;
      coinc_line.delete();
      foreach (cal_shadow[p]) begin
        cal_shadow[p]    = '0;
        cal_active[0][p] = '0;
        cal_active[1][p] = '0;
      end
      foreach (tag_row[t]) begin
        tag_row[t]  = 0;
        tag_shot[t] = -1;
        tag_fire[t] = 0;
      end
    end else begin
      // settings written over APB
      if (apb_done(1'b1)) begin
        if (i_paddr == LINK_ADDR) prbs_words = i_pwdata[0];
        if (i_paddr == COINC_ADDR) hold_written = int'(i_pwdata[9:0]);
        if (i_paddr >= CAL_ADDR && i_paddr < CAL_ADDR + 12'(4 * NUM_PIXELS))
          cal_shadow[(i_paddr-CAL_ADDR)/4] = i_pwdata[11:0];
        if (i_paddr == CTRL_ADDR && i_pwdata[0]) hold_run = hold_written;
        if (i_paddr == CTRL_ADDR && i_pwdata[2]) commit_asked = 1'b1;
      end
      if (row_loaded_r) begin
        foreach (cal_shadow[p])
          cal_active[row_loaded_parity_r][p] = commit_asked ? cal_shadow[p]
                                                            : cal_active[latest_parity][p];
        commit_asked  = 1'b0;
        latest_parity = row_loaded_parity_r;
      end

      // shots by tag, and pass boundaries of interleaved runs next to a
      // filtered row
      if (i_fire) begin
        if (run_interleaved && last_row >= 0 && int'(i_fire_row) != last_row
            && (row_filtered(last_row) || row_filtered(int'(i_fire_row))))
          coinc_boundary_cover.sample(0, row_filtered(last_row), row_filtered(int'(i_fire_row)));
        tag_shot[tag_next] = shots_fired;
        tag_fire[tag_next] = cycle;
        tag_row[tag_next]  = int'(i_fire_row);
        last_row           = int'(i_fire_row);
        shots_fired++;
        tag_next = (tag_next + 1) % 8;
      end

      // copies that end at their hold or at their tag's retire
      for (int i = coinc_line.size() - 1; i >= 0; i--) begin
        if (cycle > coinc_line[i].retire_at) begin
          coinc_close(coinc_line[i], END_RETIRE);
          coinc_line.delete(i);
        end else if (cycle - coinc_line[i].cycle >= longint'(hold_run)) begin
          coinc_close(coinc_line[i], END_EXPIRY);
          coinc_line.delete(i);
        end
      end

      // events whose lower half arrives intact, lowest port first
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_ev_valid[port]) begin
          bit good;
          good = !(^{i_ev_data[port], i_ev_parity[port]});
          if (good && i_ev_seg[port] && upper_seen[port] && !prbs_words)
            coinc_enter(port, {upper_half[port], i_ev_data[port]});
          upper_seen[port] = good && !i_ev_seg[port];
          upper_half[port] = i_ev_data[port];
        end
      end

      // port-down counts while a filtered row fires
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_stats[port*STAT_PORT_SLOTS+STAT_P_DOWN] > down_seen[port] && last_row >= 0)
          coinc_down_cover.sample(port, row_filtered(last_row));
        down_seen[port] = port_stats[port*STAT_PORT_SLOTS+STAT_P_DOWN];
      end

      // totals beats of each record
      if (i_tvalid && i_tready) begin
        if (beat_index == 0) begin
          totals_row    = i_tdata[40];
          record_pixels = int'(i_tdata[63:56]) + 1;
        end else if (totals_row && beat_index <= 3 * record_pixels && beat_index % 3 == 0) begin
          coinc_total_cover.sample(0, i_tdata[63:48] == 16'hffff || i_tdata[47:32] == 16'hffff);
        end
        beat_index = i_tlast ? 0 : beat_index + 1;
      end
    end
  end

  // ===========================================================================
  // Ghost decisions
  // ===========================================================================
  // The testbench samples this group from the transaction model's ghost
  // decisions once a test is scored, since the pins show only the counts.
  // A ghost is sampled at the smallest distance of a source that rejects it.
  covergroup ghost_cg with function sample (int kind, int value);
    cp_started: coverpoint kind {bins started = {-1};}
    cp_row: coverpoint value iff (kind == mlh_tb_pkg::GHOST_COVER_ROW) {
      bins release_run = {0}; bins interleaved_run = {1};
    }
    cp_distance: coverpoint value iff (kind == mlh_tb_pkg::GHOST_COVER_DISTANCE) {
      bins pixels[] = {[1 : 8]};
    }
    cp_tol_edge: coverpoint value iff (kind == mlh_tb_pkg::GHOST_COVER_TOL_EDGE) {
      bins zero = {0}; bins middle = {[1 : 6]}; bins seven = {7};
    }
    cp_capped_source: coverpoint kind iff (kind == mlh_tb_pkg::GHOST_COVER_CAPPED_SOURCE) {
      bins seen = {mlh_tb_pkg::GHOST_COVER_CAPPED_SOURCE};
    }
    cp_capped_kept: coverpoint kind iff (kind == mlh_tb_pkg::GHOST_COVER_CAPPED_KEPT) {
      bins seen = {mlh_tb_pkg::GHOST_COVER_CAPPED_KEPT};
    }
    cp_all_ghosts: coverpoint kind iff (kind == mlh_tb_pkg::GHOST_COVER_ALL_GHOSTS) {
      bins seen = {mlh_tb_pkg::GHOST_COVER_ALL_GHOSTS};
    }
    cp_other_group: coverpoint kind iff (kind == mlh_tb_pkg::GHOST_COVER_OTHER_GROUP) {
      bins seen = {mlh_tb_pkg::GHOST_COVER_OTHER_GROUP};
    }
  endgroup

  ghost_cg ghost_cover = new();

  function automatic void sample_ghost(int kind, int value);
    ghost_cover.sample(kind, value);
  endfunction

  // ===========================================================================
  // Start marks
  // ===========================================================================
  // A covergroup that is never sampled reports stale counts in Verilator, so
  // every group is sampled once at time zero into its started bin only, and
  // the coverage report trusts a group's counts only where that bin reads one.
  initial begin
    pin_fault_cover.sample(0, -1);
    link_class_cover.sample(0, -1);
    stall_cover.sample(-1);
    row_cfg_cover.sample('0, -1);
    commit_cover.sample(-1, 1'b0);
    echo_cover.sample(-1, 1'b0);
    run_mode_cover.sample(-1, 1'b0);
    boundary_cover.sample(-1, 1'b0);
    lone_row_cover.sample(-1);
    two_parities_cover.sample(-1);
    pass_wait_cover.sample(-1, 1'b0);
    coinc_pair_cover.sample(-1);
    coinc_decision_cover.sample(-1, 1'b0, 1'b0, 0);
    coinc_total_cover.sample(-1, 1'b0);
    coinc_boundary_cover.sample(-1, 1'b0, 1'b0);
    coinc_down_cover.sample(-1, 1'b0);
    ghost_cover.sample(-1, 0);
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (i_meas_valid[bank] && i_meas_ready[bank] && i_meas[bank].found) begin
          int last;
          last = int'(i_row_cfg[i_meas[bank].parity].fine_bins) - 1;
          echo_cover.sample(
              (i_meas[bank].peak_bin == 0) ? ECHO_FIRST_BIN :
              (int'(i_meas[bank].peak_bin) == last) ? ECHO_LAST_BIN : ECHO_INSIDE,
              i_meas[bank].at_edge);
        end
      end
    end
  end

endmodule
