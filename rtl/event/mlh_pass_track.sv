// =============================================================================
// mlh_pass_track.sv : pass records, in-flight counts and pass end
// =============================================================================

module mlh_pass_track
  import mlh_pkg::*;
  import mlh_event_pkg::*;
#(
  parameter int NUM_PORTS = 8,
  parameter int NUM_DEC   = 32
) (
  input logic i_clk,
  input logic i_rst_n,

  // pass start and fire
  input  logic                i_run_begin,
  input  logic                i_pass_go,
  input  pass_ctx_t           i_pass_ctx,
  input  logic [        15:0] i_pass_row,
  input  logic [CYCLES_W-1:0] i_retire_time,
  input  logic [CYCLES_W-1:0] i_ref_timeout,
  input  logic [ STAMP_W-1:0] i_ref_limit,
  input  logic                i_fire,         // assertions only
  input  logic                i_fire_done,
  input  logic                i_fire_half,
  output logic                o_next_half,
  output logic [         1:0] o_open,

  // tags of the shot table
  input  logic [1:0]               i_live_halves,
  input  logic                     i_retire,
  input  logic                     i_retire_valid,
  input  logic                     i_retire_half,
  output logic [1:0][CYCLES_W-1:0] o_retire_last,
  output logic [1:0][CYCLES_W-1:0] o_timeout_last,
  output logic [1:0][ STAMP_W-1:0] o_ref_limit,
  output logic [1:0][ SHOTS_W-1:0] o_valid_shots,

  // in-flight accounting
  input logic [NUM_PORTS-1:0]      i_inflight_inc,
  input logic [NUM_PORTS-1:0]      i_inflight_inc_half,
  input logic [  NUM_DEC-1:0]      i_inflight_dec,
  input logic [  NUM_DEC-1:0]      i_inflight_dec_half,
  input logic [1:0][INFLIGHT_REJECT_W-1:0] i_reject_dec,
  input logic [NUM_BANKS-1:0][1:0] i_bank_busy,

  // pass end
  output logic       o_pass_done,
  output pass_ctx_t  o_end_ctx,
  output logic       o_pass_end,
  output pass_info_t o_pass_end_info
);

  localparam int INFLIGHT_W = 16;
  localparam int INC_W = $clog2(NUM_PORTS + 1);
  localparam int DEC_W = (($clog2(NUM_DEC + 1) > INFLIGHT_REJECT_W) ? $clog2(NUM_DEC + 1)
                                                                 : INFLIGHT_REJECT_W) + 1;
  localparam int DRAIN_W = $clog2(PASS_DRAIN + 1);

  // ---------------------------------------------------------------------------
  // Pass records, one for each half
  // ---------------------------------------------------------------------------
  logic                          next_half_r;
  logic                          end_half_r;
  logic                          pass_in_run_r;
  logic      [1:0]               open_r;
  logic      [1:0]               fired_all_r;
  logic      [1:0][        15:0] rec_row_r;
  pass_ctx_t [1:0]               rec_ctx_r;
  logic      [1:0][CYCLES_W-1:0] retire_last_r;
  logic      [1:0][CYCLES_W-1:0] timeout_last_r;
  logic      [1:0][ STAMP_W-1:0] ref_limit_r;
  logic                          pass_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= '0;
      fired_all_r   <= '0;
      rec_ctx_r     <= '0;
      end_half_r    <= 1'b0;
      next_half_r   <= 1'b0;
      pass_in_run_r <= 1'b0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (i_pass_go && next_half_r == 1'(h)) begin
          open_r[h]      <= 1'b1;
          fired_all_r[h] <= 1'b0;
          rec_ctx_r[h]   <= i_pass_ctx;
        end else begin
          if (pass_done && end_half_r == 1'(h)) open_r[h] <= 1'b0;
          if (i_fire_done && i_fire_half == 1'(h)) fired_all_r[h] <= 1'b1;
        end
      end
      if (i_run_begin) begin
        end_half_r    <= 1'b0;
        next_half_r   <= 1'b0;
        pass_in_run_r <= 1'b0;
      end else begin
        if (pass_done) end_half_r <= !end_half_r;
        if (i_pass_go) begin
          next_half_r   <= !next_half_r;
          pass_in_run_r <= 1'b1;
        end
      end
    end
  end

  // the last live and waiting cycles are kept less one, off the retire path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_row_r      <= '0;
      retire_last_r  <= '0;
      timeout_last_r <= '0;
      ref_limit_r    <= '0;
    end else if (i_pass_go) begin
      rec_row_r[next_half_r]      <= i_pass_row;
      retire_last_r[next_half_r]  <= (i_retire_time == '0) ? '0 : i_retire_time - 1'b1;
      timeout_last_r[next_half_r] <= (i_ref_timeout == '0) ? '0 : i_ref_timeout - 1'b1;
      ref_limit_r[next_half_r]    <= i_ref_limit;
    end
  end

  assign o_next_half    = next_half_r;
  assign o_open         = open_r;
  assign o_retire_last  = retire_last_r;
  assign o_timeout_last = timeout_last_r;
  assign o_ref_limit    = ref_limit_r;

  // ---------------------------------------------------------------------------
  // In-flight count per half
  // ---------------------------------------------------------------------------
  // The sums are registered before the counters, so a half is idle only when
  // both its counter and the sums on their way to it are zero.
  logic [1:0][     INC_W-1:0] inc_sum_r;
  logic [1:0][     DEC_W-1:0] dec_sum_r;
  logic [1:0][INFLIGHT_W-1:0] inflight_r;
  logic [1:0]                 half_idle;
  logic [1:0]                 half_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_sum_r  <= '0;
      dec_sum_r  <= '0;
      inflight_r <= '0;
    end else begin
      inc_sum_r[0] <= INC_W'($countones(i_inflight_inc & ~i_inflight_inc_half));
      inc_sum_r[1] <= INC_W'($countones(i_inflight_inc & i_inflight_inc_half));
      dec_sum_r[0] <= DEC_W'($countones(i_inflight_dec & ~i_inflight_dec_half))
                      + DEC_W'(i_reject_dec[0]);
      dec_sum_r[1] <= DEC_W'($countones(i_inflight_dec & i_inflight_dec_half))
                      + DEC_W'(i_reject_dec[1]);
      for (int h = 0; h < 2; h++) begin
        inflight_r[h] <= inflight_r[h] + INFLIGHT_W'(inc_sum_r[h]) - INFLIGHT_W'(dec_sum_r[h]);
      end
    end
  end

  always_comb begin
    half_busy = '0;
    for (int b = 0; b < NUM_BANKS; b++) half_busy = half_busy | i_bank_busy[b];
    for (int h = 0; h < 2; h++) begin
      half_idle[h] = inflight_r[h] == '0 && inc_sum_r[h] == '0 && dec_sum_r[h] == '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass end, per half and in start order
  // ---------------------------------------------------------------------------
  // Passes alternate halves, so the oldest pass that has not ended is on the
  // half after the last one that ended.
  logic [1:0][DRAIN_W-1:0] since_retire_r;
  logic [1:0][SHOTS_W-1:0] valid_count_r;
  logic [1:0]              half_retire;
  logic [1:0]              half_ready;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      half_retire[h] = i_retire && i_retire_half == 1'(h);
      half_ready[h]  = open_r[h] && fired_all_r[h] && !i_live_halves[h] && !half_retire[h]
                    && since_retire_r[h] == DRAIN_W'(PASS_DRAIN)
                    && half_idle[h] && !half_busy[h];
    end
  end

  assign pass_done = half_ready[end_half_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_retire_r <= '0;
      valid_count_r  <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (half_retire[h]) since_retire_r[h] <= '0;
        else if (since_retire_r[h] != DRAIN_W'(PASS_DRAIN))
          since_retire_r[h] <= since_retire_r[h] + 1'b1;
        if (i_pass_go && i_pass_ctx.half == 1'(h)) begin
          valid_count_r[h] <= '0;
        end else if (half_retire[h] && i_retire_valid) begin
          valid_count_r[h] <= valid_count_r[h] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass end pulse and record
  // ---------------------------------------------------------------------------
  logic       pass_end_r;
  pass_info_t pass_end_info_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pass_end_r <= 1'b0;
    else pass_end_r <= pass_done;
  end

  always_ff @(posedge i_clk) begin
    if (pass_done) begin
      pass_end_info_r.row         <= rec_row_r[end_half_r];
      pass_end_info_r.valid_shots <= valid_count_r[end_half_r];
      pass_end_info_r.ctx         <= rec_ctx_r[end_half_r];
    end
  end

  assign o_pass_done     = pass_done;
  assign o_end_ctx       = rec_ctx_r[end_half_r];
  assign o_valid_shots   = valid_count_r;
  assign o_pass_end      = pass_end_r;
  assign o_pass_end_info = pass_end_info_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inflight_r[0] + INFLIGHT_W'(inc_sum_r[0]) >= INFLIGHT_W'(dec_sum_r[0])
    && inflight_r[1] + INFLIGHT_W'(inc_sum_r[1]) >= INFLIGHT_W'(dec_sum_r[1]));

  a_fire_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire |-> open_r[i_fire_half] && !fired_all_r[i_fire_half]);

  a_done_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire_done |-> open_r[i_fire_half]);

  a_end_after_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_done |-> open_r[end_half_r] && fired_all_r[end_half_r]);

  a_one_firing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(open_r & ~fired_all_r));

  a_start_next_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_go |-> i_pass_ctx.half == next_half_r);

  a_start_free_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_go |-> !open_r[next_half_r]);

  a_end_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r != '0 |-> open_r[end_half_r]);

  a_halves_alternate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pass_go |-> i_pass_ctx.half == (pass_in_run_r ? !i_fire_half : 1'b0));

  a_tag_pass_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_live_halves & ~open_r) == '0);

  a_retire_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> open_r[i_retire_half]);
`endif

endmodule
