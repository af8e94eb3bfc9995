// =============================================================================
// mlh_peak_collect.sv : local maxima, window maximum and candidate collector
// =============================================================================

module mlh_peak_collect
  import mlh_pkg::*;
  import mlh_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,

    input peak_cfg_t [       1:0] i_cfg,
    input logic      [CBIN_W-1:0] i_fine_ambient,

    input logic                           i_valid,
    input word_meta_t                     i_meta,
    input bin_t       [BINS_PER_WORD-1:0] i_bins,

    output logic       o_decide_valid,
    output word_meta_t o_decide_meta,

    output logic                       o_valid,
    output word_meta_t                 o_meta,
    output peak_slot_t [NUM_CANDS-1:0] o_list,
    output index_t                     o_win_bin,
    output logic       [   FILT_W-1:0] o_win_prev,
    output logic       [   FILT_W-1:0] o_win_peak,
    output logic       [   FILT_W-1:0] o_win_next,
    output logic       [     CBIN_W:0] o_half,
    output logic                       o_peak_above
);

  localparam int NB = BINS_PER_WORD;

  // ---------------------------------------------------------------------------
  // Decision, local maxima and window maximum
  // ---------------------------------------------------------------------------
  // Output word m holds bins 2m and 2m+1. Its arrival decides the bins of
  // word m-1, whose right neighbours it holds.
  index_t                  filt_bins;
  index_t                  bin_even;
  index_t                  bin_odd;
  logic                    even_ok;
  logic                    odd_ok;
  logic                    even_max;
  logic                    odd_max;

  bin_t       [    NB-1:0] prev_r;
  logic       [FILT_W-1:0] before_r;  // y of bin 2m-3
  logic                    d_valid_r;
  word_meta_t              d_meta_r;
  peak_slot_t              d_new_r;

  // window maximum
  index_t                  best_bin_r;
  logic       [FILT_W-1:0] best_prev_r;
  logic       [FILT_W-1:0] best_peak_r;
  logic       [FILT_W-1:0] best_next_r;
  logic       [CBIN_W-1:0] best_c_r;

  assign filt_bins = pick_bins(
      i_cfg[i_meta.pass.parity].coarse_bins, i_cfg[i_meta.pass.parity].fine_bins, i_meta.pass.pass
  );
  assign bin_even = index_t'((i_meta.index - index_t'(3)) <<< 1);
  assign bin_odd = bin_even + index_t'(1);
  assign even_ok = (bin_even >= 0) && (bin_even < filt_bins);
  assign odd_ok = (bin_odd >= 0) && (bin_odd < filt_bins);
  assign even_max = even_ok && (bin_even == 0 || prev_r[0].y > before_r)
                            && (bin_even == filt_bins - 1 || prev_r[0].y >= prev_r[1].y);
  assign odd_max  = odd_ok && (bin_odd == 0 || prev_r[1].y > prev_r[0].y)
                           && (bin_odd == filt_bins - 1 || prev_r[1].y >= i_bins[0].y);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else if (i_en) begin
      d_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && i_valid) begin
      d_meta_r <= i_meta;
      before_r <= prev_r[1].y;
      prev_r   <= i_bins;

      d_new_r  <= '0;
      if (even_max) begin
        d_new_r <= '{
            valid: 1'b1,
            bin: BIN_IDX_W'(bin_even),
            y: prev_r[0].y,
            box: prev_r[0].box,
            count: prev_r[0].count,
            prob: prev_r[0].prob,
            cap: prev_r[0].cap
        };
      end else if (odd_max) begin
        d_new_r <= '{
            valid: 1'b1,
            bin: BIN_IDX_W'(bin_odd),
            y: prev_r[1].y,
            box: prev_r[1].box,
            count: prev_r[1].count,
            prob: prev_r[1].prob,
            cap: prev_r[1].cap
        };
      end

      // the odd bin competes with the even bin's result in the same cycle
      if (even_ok && (bin_even == 0 || prev_r[0].y > best_peak_r)) begin
        best_bin_r  <= bin_even;
        best_prev_r <= before_r;
        best_peak_r <= prev_r[0].y;
        best_next_r <= prev_r[1].y;
        best_c_r    <= prev_r[0].c;
        if (odd_ok && prev_r[1].y > prev_r[0].y) begin
          best_bin_r  <= bin_odd;
          best_prev_r <= prev_r[0].y;
          best_peak_r <= prev_r[1].y;
          best_next_r <= i_bins[0].y;
          best_c_r    <= prev_r[1].c;
        end
      end else if (odd_ok && (bin_odd == 0 || prev_r[1].y > best_peak_r)) begin
        best_bin_r  <= bin_odd;
        best_prev_r <= prev_r[0].y;
        best_peak_r <= prev_r[1].y;
        best_next_r <= i_bins[0].y;
        best_c_r    <= prev_r[1].c;
      end
    end
  end

  assign o_decide_valid = d_valid_r;
  assign o_decide_meta  = d_meta_r;

  // ---------------------------------------------------------------------------
  // Collector, eight candidates sorted by strength
  // ---------------------------------------------------------------------------
  peak_slot_t [NUM_CANDS-1:0] list_r;
  logic                       last_valid_r;
  logic       [BIN_IDX_W-1:0] last_bin_r;
  logic       [          2:0] last_slot_r;
  logic       [   FILT_W-1:0] last_y_r;

  logic       [          3:0] d_taps;
  logic                       within_span;
  logic                       insert;
  peak_slot_t [NUM_CANDS-1:0] compact;
  peak_slot_t [NUM_CANDS-1:0] merged;
  int                         remove_at;
  int                         position;

  assign d_taps      = i_cfg[d_meta_r.pass.parity].taps;
  assign within_span = last_valid_r && ((d_new_r.bin - last_bin_r) < BIN_IDX_W'(d_taps));

  always_comb begin
    // The last kept candidate is always the latest one inserted, so its slot
    // is known from that insert and no bin compare is needed here.
    remove_at = within_span ? int'(last_slot_r) : NUM_CANDS;
    for (int slot = 0; slot < NUM_CANDS; slot++) begin
      if (slot < remove_at) begin
        compact[slot] = list_r[slot];
      end else if (slot + 1 < NUM_CANDS) begin
        compact[slot] = list_r[slot+1];
      end else begin
        compact[slot] = '0;
      end
    end
    // compare against the stored list to keep the compaction off this path
    position = 0;
    for (int slot = 0; slot < NUM_CANDS; slot++) begin
      if (list_r[slot].valid && slot != remove_at && list_r[slot].y >= d_new_r.y) begin
        position++;
      end
    end
    for (int slot = 0; slot < NUM_CANDS; slot++) begin
      if (slot < position) begin
        merged[slot] = compact[slot];
      end else if (slot == position) begin
        merged[slot] = d_new_r;
      end else begin
        merged[slot] = compact[slot-1];
      end
    end
    insert = d_new_r.valid && (!within_span || d_new_r.y > last_y_r) && position < NUM_CANDS;
  end

  logic                    c_valid_r;
  word_meta_t              c_meta_r;
  index_t                  win_bin_r;
  logic       [FILT_W-1:0] win_prev_r;
  logic       [FILT_W-1:0] win_peak_r;
  logic       [FILT_W-1:0] win_next_r;
  logic       [  CBIN_W:0] half_r;
  logic                    peak_above_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r    <= 1'b0;
      last_valid_r <= 1'b0;
      for (int slot = 0; slot < NUM_CANDS; slot++) begin
        list_r[slot].valid <= 1'b0;
      end
    end else if (i_en) begin
      c_valid_r <= d_valid_r;
      if (d_valid_r && d_meta_r.start) begin
        last_valid_r <= 1'b0;
        for (int slot = 0; slot < NUM_CANDS; slot++) begin
          list_r[slot].valid <= 1'b0;
        end
      end else if (d_valid_r && insert) begin
        list_r       <= merged;
        last_valid_r <= 1'b1;
        last_bin_r   <= d_new_r.bin;
        last_slot_r  <= 3'(position);
        last_y_r     <= d_new_r.y;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && d_valid_r) begin
      c_meta_r     <= d_meta_r;
      win_bin_r    <= best_bin_r;
      win_prev_r   <= best_prev_r;
      win_peak_r   <= best_peak_r;
      win_next_r   <= best_next_r;
      half_r       <= (CBIN_W + 1)'(best_c_r) + (CBIN_W + 1)'(i_fine_ambient);
      peak_above_r <= best_c_r > i_fine_ambient;
    end
  end

  assign o_valid      = c_valid_r;
  assign o_meta       = c_meta_r;
  assign o_list       = list_r;
  assign o_win_bin    = win_bin_r;
  assign o_win_prev   = win_prev_r;
  assign o_win_peak   = win_peak_r;
  assign o_win_next   = win_next_r;
  assign o_half       = half_r;
  assign o_peak_above = peak_above_r;

  // fields used only in part
  logic unused_bits;

  assign unused_bits = ^{i_cfg, d_taps};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_sorted : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    list_r[1].valid |-> list_r[0].valid && list_r[0].y >= list_r[1].y)
    else $error("collector out of order");
  // verilog_format: on
`endif

endmodule
