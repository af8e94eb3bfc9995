// =============================================================================
// mlh_tb_link_monitor.sv : event link decoder and sensor contract checks
// =============================================================================

module mlh_tb_link_monitor
  import mlh_tb_pkg::*;
#(
    parameter int NUM_PIXELS = 128,
    parameter int NUM_PORTS  = 8
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic [NUM_PORTS-1:0]                i_ev_valid,
    input logic [NUM_PORTS-1:0]                i_ev_seg,
    input logic [NUM_PORTS-1:0][TB_HALF_W-1:0] i_ev_data,
    input logic [NUM_PORTS-1:0]                i_ev_parity,
    input logic                                i_fire,
    input logic                                i_ref_valid
);

  timeunit 1ns; timeprecision 1ps;

  // ---------------------------------------------------------------------------
  // Settings and results
  // ---------------------------------------------------------------------------
  bit                     check_contract = 1'b1;
  int                     retire_cycles = 4600;

  event_t                 received              [         $];
  int                     parity_errors         [ NUM_PORTS];
  int                     slips                 [ NUM_PORTS];
  int                     contract_errors = 0;
  longint                 cycle = 0;

  // ---------------------------------------------------------------------------
  // Shot state
  // ---------------------------------------------------------------------------
  int                     fires = 0;
  int                     strobes = 0;
  longint                 fire_cycle_of_tag     [   TB_TAGS];
  int                     shot_of_tag           [   TB_TAGS];
  bit                     strobe_seen           [   TB_TAGS];
  int                     last_stamp            [NUM_PIXELS] [TB_TAGS];
  int                     open_shot             [NUM_PIXELS] [TB_TAGS];

  // ---------------------------------------------------------------------------
  // Per port reassembly
  // ---------------------------------------------------------------------------
  bit                     have_upper            [ NUM_PORTS];
  logic   [TB_HALF_W-1:0] upper                 [ NUM_PORTS];
  bit                     drop_partner          [ NUM_PORTS];

  function automatic void violation(string what);
    contract_errors++;
    if (check_contract) $error("sensor contract: %s", what);
  endfunction

  function automatic void take(int port, logic [31:0] w);
    event_t e;
    int     tag;
    e.pixel      = int'(w[31:25]);
    e.stamp      = int'(w[24:10]);
    e.tot        = int'(w[9:4]);
    e.tag        = int'(w[3:1]);
    e.first      = w[0];
    e.port       = port;
    e.sent_cycle = cycle;
    e.fault      = INJ_NONE;
    e.lost       = 1'b0;
    tag          = e.tag;
    e.shot       = shot_of_tag[tag];
    received.push_back(e);

    if (e.pixel >= NUM_PIXELS || e.pixel / TB_PIX_PER_PORT != port)
      violation($sformatf("pixel %0d on port %0d", e.pixel, port));
    else begin
      if (!strobe_seen[tag])
        violation($sformatf("pixel %0d tag %0d before its strobe", e.pixel, tag));
      if (cycle - fire_cycle_of_tag[tag] > retire_cycles)
        violation($sformatf("pixel %0d tag %0d after the retire time", e.pixel, tag));
      if (e.first) begin
        open_shot[e.pixel][tag]  = e.shot;
        last_stamp[e.pixel][tag] = e.stamp;
      end else if (open_shot[e.pixel][tag] != e.shot) begin
        violation($sformatf("pixel %0d tag %0d without a first event", e.pixel, tag));
      end else begin
        if (e.stamp < last_stamp[e.pixel][tag])
          violation($sformatf("pixel %0d tag %0d out of order", e.pixel, tag));
        last_stamp[e.pixel][tag] = e.stamp;
      end
    end
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      fires = 0;
      strobes = 0;
      have_upper = '{default: 1'b0};
      drop_partner = '{default: 1'b0};
      strobe_seen = '{default: 1'b0};
      foreach (open_shot[p, t]) open_shot[p][t] = -1;
    end else begin
      if (i_fire) begin
        int tag;
        tag                    = fires % TB_TAGS;
        fire_cycle_of_tag[tag] = cycle;
        shot_of_tag[tag]       = fires;
        strobe_seen[tag]       = 1'b0;
        fires++;
      end
      if (i_ref_valid && strobes < fires) begin
        strobe_seen[strobes%TB_TAGS] = 1'b1;
        strobes++;
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_ev_valid[port]) begin
          if (even_parity(i_ev_data[port]) != i_ev_parity[port]) begin
            parity_errors[port]++;
            drop_partner[port] = !i_ev_seg[port];
            have_upper[port]   = 1'b0;
          end else if (!i_ev_seg[port]) begin
            if (have_upper[port]) slips[port]++;
            have_upper[port]   = 1'b1;
            upper[port]        = i_ev_data[port];
            drop_partner[port] = 1'b0;
          end else if (drop_partner[port]) begin
            drop_partner[port] = 1'b0;
          end else if (!have_upper[port]) begin
            slips[port]++;
          end else begin
            have_upper[port] = 1'b0;
            take(port, {upper[port], i_ev_data[port]});
          end
        end
      end
    end
  end

endmodule
