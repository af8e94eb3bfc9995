// =============================================================================
// mlh_shot_fire.sv : laser fire timing, dither and pass wait
// =============================================================================

module mlh_shot_fire
  import mlh_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // run and pass that fires
  input logic                i_run_begin,
  input logic                i_interleaved,
  input logic                i_pass_go,
  input logic [ SHOTS_W-1:0] i_pass_shots,
  input logic [CYCLES_W-1:0] i_shot_period,
  input logic [DITHER_W-1:0] i_dither_mask,
  input logic [        15:0] i_pass_row,

  // shot of this cycle, to the shot table
  input  logic                i_firing,
  input  logic                i_next_free,
  output logic                o_shot,
  output logic [DITHER_W-1:0] o_shot_dither,
  output logic                o_shots_left,

  // laser
  output logic                o_fire,
  output logic [DITHER_W-1:0] o_fire_dither,
  output logic [        15:0] o_fire_row,

  // statistics
  input  logic        i_stats_clear,
  output logic [31:0] o_stat_shots,
  output logic [31:0] o_stat_pass_wait
);

  localparam int GAP_W = 24;
  localparam logic [15:0] LFSR_SEED = 16'hACE1;

  // ---------------------------------------------------------------------------
  // Settings of the pass that fires
  // ---------------------------------------------------------------------------
  logic [ SHOTS_W-1:0] shots_r;
  logic [CYCLES_W-1:0] period_r;
  logic [DITHER_W-1:0] dither_mask_r;
  logic [        15:0] pass_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shots_r       <= '0;
      period_r      <= CYCLES_W'(1);
      dither_mask_r <= '0;
      pass_row_r    <= '0;
    end else if (i_pass_go) begin
      shots_r       <= i_pass_shots;
      period_r      <= (i_shot_period == '0) ? CYCLES_W'(1) : i_shot_period;
      dither_mask_r <= i_dither_mask;
      pass_row_r    <= i_pass_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Fire timing
  // ---------------------------------------------------------------------------
  logic               fire;
  logic               first_shot_r;
  logic               pass_first_r;
  logic               run_fired_r;
  logic [SHOTS_W-1:0] fired_r;
  logic [  GAP_W-1:0] since_fire_r;
  logic               shots_left;

  // The counter is 1 in the cycle after a fire, and the period register holds
  // at least 1, so the compare needs no decrement on the fire path.
  assign shots_left = fired_r != shots_r;
  assign fire       = i_firing && shots_left && i_next_free
                   && (first_shot_r || since_fire_r >= GAP_W'(period_r));

  // In an interleaved run only the first shot of the run is free of the
  // period, so the interval across a pass boundary stays one shot period.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fired_r      <= '0;
      first_shot_r <= 1'b0;
      pass_first_r <= 1'b0;
      run_fired_r  <= 1'b0;
      since_fire_r <= '0;
    end else begin
      if (i_pass_go) begin
        fired_r      <= '0;
        first_shot_r <= !i_interleaved || !run_fired_r;
        pass_first_r <= 1'b1;
      end else if (fire) begin
        fired_r      <= fired_r + 1'b1;
        first_shot_r <= 1'b0;
        pass_first_r <= 1'b0;
      end
      if (i_run_begin) run_fired_r <= 1'b0;
      else if (fire) run_fired_r <= 1'b1;
      if (fire) since_fire_r <= GAP_W'(1);
      else if (since_fire_r != '1) since_fire_r <= since_fire_r + 1'b1;
    end
  end

  assign o_shot       = fire;
  assign o_shots_left = shots_left;

  // ---------------------------------------------------------------------------
  // Dither LFSR, x^16 + x^14 + x^13 + x^11 + 1
  // ---------------------------------------------------------------------------
  logic [        15:0] lfsr_r;
  logic [        15:0] lfsr_nxt;
  logic                fire_r;
  logic [DITHER_W-1:0] fire_dither_r;
  logic [        15:0] fire_row_r;
  logic [DITHER_W-1:0] dither;

  assign lfsr_nxt = {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
  assign dither   = lfsr_nxt[DITHER_W-1:0] & dither_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r        <= LFSR_SEED;
      fire_r        <= 1'b0;
      fire_dither_r <= '0;
      fire_row_r    <= '0;
    end else begin
      lfsr_r <= lfsr_nxt;
      fire_r <= fire;
      if (fire) begin
        fire_dither_r <= dither;
        fire_row_r    <= pass_row_r;
      end
    end
  end

  assign o_shot_dither = dither;

  // gated by the reset, so a random start value of fire_r never reaches the
  // laser before the first reset edge clears it
  assign o_fire        = fire_r && i_rst_n;
  assign o_fire_dither = fire_dither_r;
  assign o_fire_row    = fire_row_r;

  // ---------------------------------------------------------------------------
  // Pass wait
  // ---------------------------------------------------------------------------
  // The interval to the first shot of a pass is taken at its fire and the
  // excess over the period added two cycles later, off the fire path.
  logic             wait_valid_r;
  logic [GAP_W-1:0] wait_gap_r;
  logic [GAP_W-1:0] wait_period;
  logic [GAP_W-1:0] wait_excess_r;

  // period_r holds from the pass start, and a pass never starts in a fire
  // cycle, so it is still the fired pass's period one cycle after the fire
  assign wait_period = GAP_W'(period_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r  <= 1'b0;
      wait_gap_r    <= '0;
      wait_excess_r <= '0;
    end else begin
      wait_valid_r <= fire && pass_first_r && i_interleaved && run_fired_r;
      wait_gap_r   <= since_fire_r;

      if (wait_valid_r && wait_gap_r > wait_period) wait_excess_r <= wait_gap_r - wait_period;
      else wait_excess_r <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  mlh_sat_counter #(
    .INC_W(GAP_W)
  ) u_cnt_pass_wait (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (wait_excess_r),
    .o_count(o_stat_pass_wait)
  );

  mlh_sat_counter u_cnt_shots (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (fire_r),
    .o_count(o_stat_shots)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_not_firing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_go |-> !i_firing);

  a_wait_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_valid_r |-> $stable(period_r));

  a_fire_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire && !first_shot_r |-> since_fire_r >= GAP_W'(period_r) && run_fired_r);

  a_shot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fired_r <= shots_r);
`endif

endmodule
