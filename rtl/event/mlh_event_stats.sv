// =============================================================================
// mlh_event_stats.sv : late and invalid-shot event counters
// =============================================================================

module mlh_event_stats #(
  parameter int NUM_PORTS = 8
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic                 i_stats_clear,
  input  logic [NUM_PORTS-1:0] i_late,
  input  logic [NUM_PORTS-1:0] i_invalid,
  output logic [         31:0] o_stat_late,
  output logic [         31:0] o_stat_invalid
);

  localparam int INC_W = $clog2(NUM_PORTS + 1);

  // ---------------------------------------------------------------------------
  // Pulses summed over ports
  // ---------------------------------------------------------------------------
  logic [INC_W-1:0] late_sum_r;
  logic [INC_W-1:0] invalid_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_sum_r    <= '0;
      invalid_sum_r <= '0;
    end else begin
      late_sum_r    <= INC_W'($countones(i_late));
      invalid_sum_r <= INC_W'($countones(i_invalid));
    end
  end

  mlh_sat_counter #(
    .INC_W(INC_W)
  ) u_cnt_late (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (late_sum_r),
    .o_count(o_stat_late)
  );

  mlh_sat_counter #(
    .INC_W(INC_W)
  ) u_cnt_invalid (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (invalid_sum_r),
    .o_count(o_stat_invalid)
  );

endmodule
