// =============================================================================
// mlh_bank_stats.sv : accumulator statistics over the eight banks
// =============================================================================

module mlh_bank_stats
  import mlh_pkg::*;
  import mlh_accum_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_stats_clear,
    input  logic [NUM_BANKS-1:0]                i_oow,
    input  logic [NUM_BANKS-1:0]                i_binned,
    input  logic [NUM_BANKS-1:0][SAT_CNT_W-1:0] i_sat,
    output logic [         31:0]                o_stat_oow,
    output logic [         31:0]                o_stat_binned,
    output logic [         31:0]                o_stat_sat
);

  localparam int PULSE_W = $clog2(NUM_BANKS + 1);
  localparam int SAT_W = $clog2(NUM_BANKS * 3 + 1);

  // ---------------------------------------------------------------------------
  // Pulse sums, registered to keep the adders off the counter path
  // ---------------------------------------------------------------------------
  logic [PULSE_W-1:0] oow_sum;
  logic [PULSE_W-1:0] binned_sum;
  logic [  SAT_W-1:0] sat_sum;
  logic [PULSE_W-1:0] oow_sum_r;
  logic [PULSE_W-1:0] binned_sum_r;
  logic [  SAT_W-1:0] sat_sum_r;

  always_comb begin
    oow_sum    = '0;
    binned_sum = '0;
    sat_sum    = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      oow_sum    = oow_sum + PULSE_W'(i_oow[bank]);
      binned_sum = binned_sum + PULSE_W'(i_binned[bank]);
      sat_sum    = sat_sum + SAT_W'(i_sat[bank]);
    end
  end

  // a sum in flight at a clear is dropped with it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stats_clear) begin
      oow_sum_r    <= '0;
      binned_sum_r <= '0;
      sat_sum_r    <= '0;
    end else begin
      oow_sum_r    <= oow_sum;
      binned_sum_r <= binned_sum;
      sat_sum_r    <= sat_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  mlh_sat_counter #(
      .WIDTH(32),
      .INC_W(PULSE_W)
  ) u_oow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_stats_clear),
      .i_inc  (oow_sum_r),
      .o_count(o_stat_oow)
  );

  mlh_sat_counter #(
      .WIDTH(32),
      .INC_W(PULSE_W)
  ) u_binned (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_stats_clear),
      .i_inc  (binned_sum_r),
      .o_count(o_stat_binned)
  );

  mlh_sat_counter #(
      .WIDTH(32),
      .INC_W(SAT_W)
  ) u_sat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_stats_clear),
      .i_inc  (sat_sum_r),
      .o_count(o_stat_sat)
  );

endmodule
