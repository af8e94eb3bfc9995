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
    input echo_meas_t [NUM_BANKS-1:0]       i_meas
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
