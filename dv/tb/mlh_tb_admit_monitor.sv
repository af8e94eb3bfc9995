// =============================================================================
// mlh_tb_admit_monitor.sv : admission decisions and bank queue levels
// =============================================================================

module mlh_tb_admit_monitor
  import mlh_pkg::*;
  import mlh_model_pkg::*;
#(
    parameter int NUM_PORTS   = 8,
    parameter int QUEUE_DEPTH = 96,
    parameter int LEVEL_W     = 7
) (
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input longint                                          i_cycle,
    input logic    [NUM_PORTS-1:0]                         i_valid,
    input cevent_t [NUM_PORTS-1:0]                         i_event,
    input logic    [NUM_PORTS-1:0][ 1:0][             5:0] i_threshold,
    input logic    [NUM_PORTS-1:0][NUM_BANKS-1:0][LEVEL_W-1:0] i_level,
    input logic    [2*NUM_PORTS-1:0]                       i_inflight_dec,
    input logic    [NUM_BANKS-1:0]                         i_bq_valid,
    input logic    [NUM_BANKS-1:0]                         i_bq_ready
);

  timeunit 1ns; timeprecision 1ps;

  mlh_admit_log log = new();
  bit           enable = 1'b0;

  // events presented in the previous cycle, resolved by the decrements
  bit         pending    [NUM_PORTS];
  admit_rec_t pending_rec[NUM_PORTS];
  int         level_last [NUM_BANKS];
  bit         pop_last   [NUM_BANKS];
  bit         have_last;

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------
  // The decrement bits of a port are registered, one cycle after the event,
  // so a record is completed one edge after it is taken.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      log.clear();
      pending   = '{default: 1'b0};
      have_last = 1'b0;
    end else if (enable) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (pending[port]) begin
          pending_rec[port].dropped = i_inflight_dec[port];
          pending_rec[port].overrun = i_inflight_dec[NUM_PORTS+port];
          log.add(pending_rec[port]);
        end else if (i_inflight_dec[port] || i_inflight_dec[NUM_PORTS+port]) begin
          log.level_faults.push_back($sformatf(
                                     "cycle %0d port %0d: in-flight decrement with no event before it",
                                     i_cycle, port));
        end
        pending[port] = i_valid[port];
        if (i_valid[port]) begin
          admit_rec_t r;
          r.cycle       = i_cycle;
          r.port        = port;
          r.pixel       = int'(i_event[port].pixel);
          r.tag         = int'(i_event[port].tag);
          r.first       = i_event[port].first;
          r.parity      = int'(i_event[port].ctx.parity);
          r.level       = int'(i_level[port][i_event[port].pixel%NUM_BANKS]);
          r.threshold   = int'(i_threshold[port][i_event[port].ctx.parity]);
          r.dropped     = 1'b0;
          r.overrun     = 1'b0;
          pending_rec[port] = r;
        end
      end
      levels();
    end
  end

  // ---------------------------------------------------------------------------
  // Bank queue levels
  // ---------------------------------------------------------------------------
  // Each level is the queue's occupancy at the start of the cycle: zero
  // exactly when the queue shows no head, the same at every port, and from
  // one cycle to the next it falls only by the head taken and rises by at
  // most one event a port.
  function automatic void levels();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      int level;
      bit pop;
      level = int'(i_level[0][bank]);
      pop   = i_bq_valid[bank] && i_bq_ready[bank];
      for (int port = 1; port < NUM_PORTS; port++)
      if (int'(i_level[port][bank]) != level)
        fault($sformatf("bank %0d level %0d at port 0, %0d at port %0d", bank, level,
                        i_level[port][bank], port));
      if ((level != 0) != i_bq_valid[bank])
        fault($sformatf("bank %0d level %0d with head valid %0d", bank, level, i_bq_valid[bank]));
      if (level > QUEUE_DEPTH) fault($sformatf("bank %0d level %0d", bank, level));
      if (have_last) begin
        int taken;
        taken = level - level_last[bank] + int'(pop_last[bank]);
        if (taken < 0 || taken > NUM_PORTS)
          fault($sformatf("bank %0d level from %0d to %0d with %0d head taken", bank,
                          level_last[bank], level, pop_last[bank]));
        else log.takes[bank] += taken;
      end
      log.pops[bank] += pop;
      if (level > log.max_level[bank]) log.max_level[bank] = level;
      level_last[bank] = level;
      pop_last[bank]   = pop;
    end
    have_last = 1'b1;
  endfunction

  function automatic void fault(string s);
    if (log.level_faults.size() < 20) log.level_faults.push_back($sformatf("cycle %0d %s", i_cycle, s));
  endfunction

endmodule
