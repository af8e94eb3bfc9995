// =============================================================================
// mlh_tb_laser.sv : jittered laser and reference photodiode model
// =============================================================================

module mlh_tb_laser
  import mlh_tb_pkg::*;
(
    input      logic                    i_clk,
    input      logic                    i_rst_n,
    input      logic                    i_fire,
    input      logic  [TB_DITHER_W-1:0] i_fire_dither,
    input      logic  [           15:0] i_fire_row,
    output     logic                    o_ref_valid,
    output     logic  [ TB_STAMP_W-1:0] o_ref_time,
    output     logic                    o_shot_valid,
    output var shot_t                   o_shot
);

  timeunit 1ns; timeprecision 1ps;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int        ref_base = 48;
  real       ref_sigma = 1.5;
  int        ref_limit = 128;
  int        pd_latency = 3;
  longint    seed = 64'h51ab_c0de_0000_0001;
  mlh_tb_rng rng = new(seed);

  // faults, by shot index since reset
  int        drop_strobe                    [$];
  int        late_shot                      [$];
  int        late_cycles = 0;
  longint    stray_cycle                    [$];
  int        force_ref = -1;
  // strobe on the port this many cycles after each fire, when not negative
  int        strobe_after = -1;

  // ---------------------------------------------------------------------------
  // Record
  // ---------------------------------------------------------------------------
  shot_t     shots                          [$];
  longint    cycle = 0;
  int        shot_count = 0;
  int        strobe_count = 0;
  int        fire_count = 0;

  shot_t     pending                        [$];


  function automatic bit in_list(int value, ref int list[$]);
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    o_shot_valid <= 1'b0;
    o_ref_valid <= 1'b0;
    o_ref_time <= '0;

    if (!i_rst_n) begin
      pending.delete();
      shot_count <= 0;
    end else begin
      // fire, time zero is this edge
      if (i_fire) begin
        shot_t s;
        real   r;
        s.index     = shot_count;
        s.tag       = shot_count % TB_TAGS;
        s.dither    = int'(i_fire_dither);
        s.row       = int'(i_fire_row);
        r           = real'(ref_base) + ref_sigma * rng.gauss();
        s.ref_delay = (force_ref >= 0) ? force_ref : int'($floor(r + 0.5));
        if (s.ref_delay < 0) s.ref_delay = 0;
        if (s.ref_delay > ref_limit) s.ref_delay = ref_limit;
        s.fire_cycle = cycle;
        s.strobe_cycle = cycle + longint'($ceil(real'(s.dither + s.ref_delay) / STEPS_PER_CYCLE)) +
            pd_latency;
        if (strobe_after >= 0) s.strobe_cycle = cycle + strobe_after - 1;
        s.strobe_dropped = in_list(shot_count, drop_strobe);
        if (in_list(shot_count, late_shot)) s.strobe_cycle += late_cycles;
        shots.push_back(s);
        pending.push_back(s);
        o_shot       <= s;
        o_shot_valid <= 1'b1;
        shot_count   <= shot_count + 1;
        fire_count++;
      end

      // strobe, emission delay from the dithered trigger
      if (pending.size() > 0 && pending[0].strobe_cycle <= cycle) begin
        if (!pending[0].strobe_dropped) begin
          o_ref_valid <= 1'b1;
          o_ref_time  <= TB_STAMP_W'(pending[0].ref_delay);
          strobe_count++;
        end
        void'(pending.pop_front());
      end else if (stray_cycle.size() > 0 && stray_cycle[0] <= cycle) begin
        o_ref_valid <= 1'b1;
        o_ref_time  <= TB_STAMP_W'(ref_base);
        void'(stray_cycle.pop_front());
        strobe_count++;
      end
    end
  end

endmodule
