// =============================================================================
// mlh_peak_measure.sv : fine window store and echo measurement
// =============================================================================

module mlh_peak_measure
  import mlh_pkg::*;
  import mlh_lane_pkg::*;
#(
    parameter int PIX_PER_BANK = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,

    input peak_cfg_t   [1:0]                                                  i_cfg,
    input zoom_pixel_t [1:0][PIX_PER_BANK-1:0]                                i_zoom,
    input logic        [1:0][PIX_PER_BANK-1:0][MAX_WINDOWS-1:0][TOTSUM_W-1:0] i_tot_sum,

    input logic                            i_filt_valid,
    input word_meta_t                      i_filt_meta,
    input bin_t        [BINS_PER_WORD-1:0] i_filt_bins,
    input index_t                          i_store_word,
    input block_meta_t [              1:0] i_blocks,

    input logic                    i_fire,
    input word_meta_t              i_meta,
    input index_t                  i_win_bin,
    input logic       [FILT_W-1:0] i_win_prev,
    input logic       [FILT_W-1:0] i_win_peak,
    input logic       [FILT_W-1:0] i_win_next,
    input logic       [  CBIN_W:0] i_half,
    input logic                    i_peak_above,

    input logic [CBIN_W-1:0] i_fine_ambient,
    input logic [FILT_W-1:0] i_fine_response,
    input logic [ THR_W-1:0] i_fine_thr,

    output logic o_room,

    output logic       o_meas_valid,
    output echo_meas_t o_meas,
    input  logic       i_meas_ready
);

  localparam int PIX_W = (PIX_PER_BANK > 1) ? $clog2(PIX_PER_BANK) : 1;  // local pixel bits in use
  localparam int STORE_W = WINDOW_WORDS;
  localparam int MEAS_DEPTH = 4;
  localparam int HALF_TAPS = NUM_SLOTS / 2;

  // ---------------------------------------------------------------------------
  // Window store
  // ---------------------------------------------------------------------------
  logic [STORE_W-1:0][BINS_PER_WORD-1:0][CBIN_W-1:0] store_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_filt_valid) begin
      if (i_filt_meta.pass.pass == PASS_FINE && i_filt_meta.index >= index_t'(2)
          && i_filt_meta.index < index_t'(STORE_W + 2)) begin
        store_r[i_store_word[4:0]] <= {i_filt_bins[1].c, i_filt_bins[0].c};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fine finish, echo measurement
  // ---------------------------------------------------------------------------
  localparam int SPAN_BINS = 2 * HALF_TAPS + 1;
  localparam int LOW_W = 16;  // y - R is split at this bit over two steps
  localparam int HIGH_W = FILT_W - LOW_W;

  logic        [          5:0]             fine_step_r;
  block_meta_t                             w_meta_r;
  pass_ctx_t                               w_pass_r;
  index_t                                  w_bin_r;
  logic        [   FILT_W-1:0]             w_peak_r;
  logic        [          2:0][   LOW_W:0] w_low_r;  // prev, peak, next less R, low part
  logic        [          2:0][HIGH_W-1:0] w_high_r;
  logic                                    w_above_en_r;
  logic        [SPAN_BINS-1:0][CBIN_W-1:0] w_span_r;
  logic        [SPAN_BINS-1:0]             w_inside_r;
  logic        [2*STORE_W-1:0]             w_above_r;
  logic        [   CBIN_W-1:0]             w_ambient_r;
  logic        [   HIGH_W-1:0]             w_response_r;  // high part of R
  logic        [    THR_W-1:0]             w_thr_r;

  index_t                                  c_bins;
  logic        [          2:0]             c_half_taps;

  assign c_bins = pick_bins(
      i_cfg[i_meta.pass.parity].coarse_bins, i_cfg[i_meta.pass.parity].fine_bins, i_meta.pass.pass
  );
  assign c_half_taps = i_cfg[i_meta.pass.parity].half_taps;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_step_r <= '0;
    end else begin
      fine_step_r <= {fine_step_r[4:0], i_fire};
    end
  end

  // step 0, span bins and half-maximum compare, while the store still holds
  // the window
  always_ff @(posedge i_clk) begin
    if (i_fire) begin
      w_meta_r     <= i_blocks[i_meta.slot];
      w_pass_r     <= i_meta.pass;
      w_bin_r      <= i_win_bin;
      w_peak_r     <= i_win_peak;
      w_low_r[0]   <= {1'b0, i_win_prev[LOW_W-1:0]} - {1'b0, i_fine_response[LOW_W-1:0]};
      w_low_r[1]   <= {1'b0, i_win_peak[LOW_W-1:0]} - {1'b0, i_fine_response[LOW_W-1:0]};
      w_low_r[2]   <= {1'b0, i_win_next[LOW_W-1:0]} - {1'b0, i_fine_response[LOW_W-1:0]};
      w_high_r[0]  <= i_win_prev[FILT_W-1:LOW_W];
      w_high_r[1]  <= i_win_peak[FILT_W-1:LOW_W];
      w_high_r[2]  <= i_win_next[FILT_W-1:LOW_W];
      w_above_en_r <= i_peak_above;
      w_ambient_r  <= i_fine_ambient;
      w_response_r <= i_fine_response[FILT_W-1:LOW_W];
      w_thr_r      <= i_fine_thr;
      for (int offset = 0; offset < SPAN_BINS; offset++) begin
        index_t bin;
        bin = i_win_bin + index_t'(offset - HALF_TAPS);
        if (bin >= 0 && bin < c_bins && (offset - HALF_TAPS <= int'(c_half_taps))
            && (HALF_TAPS - offset <= int'(c_half_taps))) begin
          w_span_r[offset]   <= store_r[bin[5:1]][bin[0]];
          w_inside_r[offset] <= 1'b1;
        end else begin
          w_span_r[offset]   <= '0;
          w_inside_r[offset] <= 1'b0;
        end
      end
      for (int bin = 0; bin < 2 * STORE_W; bin++) begin
        w_above_r[bin] <= (index_t'(bin) < c_bins)
                          && ({1'b0, store_r[bin/2][bin%2], 1'b0} >= {1'b0, i_half});
      end
    end
  end

  // step 1, signal above ambient in two parts, and width
  localparam int SIG_SPLIT_W = CBIN_W / 2;  // the signal and its sums are split here
  localparam int SIG_PART_W = SIG_SPLIT_W + 5;

  logic [SPAN_BINS-1:0][SIG_SPLIT_W:0] x_low_r;  // low part less ambient, with borrow
  logic [SPAN_BINS-1:0][CBIN_W-SIG_SPLIT_W:0] x_high_r;
  logic [SPAN_BINS-1:0] x_inside_r;
  logic [6:0] x_width_r;
  logic signed [FILT_W:0] x_prev_r;
  logic signed [FILT_W:0] x_peak_r;
  logic signed [FILT_W:0] x_next_r;
  logic x_found_r;
  logic [6:0] above_count;
  logic signed [FILT_W:0] x_diff[3];

  // y - R in two parts, the low part and its borrow from step 0
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      x_diff[k] = {
        {1'b0, w_high_r[k]} - {1'b0, w_response_r} - (HIGH_W + 1)'(w_low_r[k][LOW_W]),
        w_low_r[k][LOW_W-1:0]
      };
    end
  end

  always_comb begin
    above_count = '0;
    for (int bin = 0; bin < 2 * STORE_W; bin++) begin
      above_count = above_count + 7'(w_above_r[bin]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int offset = 0; offset < SPAN_BINS; offset++) begin
      x_low_r[offset] <= {1'b0, w_span_r[offset][SIG_SPLIT_W-1:0]}
                       - {1'b0, w_ambient_r[SIG_SPLIT_W-1:0]};
      x_high_r[offset] <= {1'b0, w_span_r[offset][CBIN_W-1:SIG_SPLIT_W]}
                        - {1'b0, w_ambient_r[CBIN_W-1:SIG_SPLIT_W]};
    end
    x_inside_r <= w_inside_r;
    x_width_r  <= w_above_en_r ? above_count : '0;
    x_prev_r   <= x_diff[0];
    x_peak_r   <= x_diff[1];
    x_next_r   <= x_diff[2];
    x_found_r  <= THR_W'(w_peak_r) >= w_thr_r;
  end

  // step 2, signal clamped at zero
  logic        [SPAN_BINS-1:0][1:0][SIG_SPLIT_W-1:0] u_signal_r;
  logic        [          6:0]                       u_width_r;
  logic signed [     FILT_W:0]                       u_prev_r;
  logic signed [     FILT_W:0]                       u_peak_r;
  logic signed [     FILT_W:0]                       u_next_r;
  logic                                              u_found_r;

  always_ff @(posedge i_clk) begin
    for (int offset = 0; offset < SPAN_BINS; offset++) begin
      logic [CBIN_W-SIG_SPLIT_W:0] high;
      high = x_high_r[offset] - (CBIN_W - SIG_SPLIT_W + 1)'(x_low_r[offset][SIG_SPLIT_W]);
      if (x_inside_r[offset] && !high[CBIN_W-SIG_SPLIT_W]) begin
        u_signal_r[offset][0] <= x_low_r[offset][SIG_SPLIT_W-1:0];
        u_signal_r[offset][1] <= high[CBIN_W-SIG_SPLIT_W-1:0];
      end else begin
        u_signal_r[offset] <= '0;
      end
    end
    u_width_r <= x_width_r;
    u_prev_r  <= x_prev_r;
    u_peak_r  <= x_peak_r;
    u_next_r  <= x_next_r;
    u_found_r <= x_found_r;
  end

  // step 3, centroid sums of the low and the high parts
  logic        [     1:0][SIG_PART_W-1:0] v_den_r;
  logic        [     1:0][SIG_PART_W-1:0] v_right_r;
  logic        [     1:0][SIG_PART_W-1:0] v_left_r;
  logic        [     6:0]                 v_width_r;
  logic signed [FILT_W:0]                 v_prev_r;
  logic signed [FILT_W:0]                 v_peak_r;
  logic signed [FILT_W:0]                 v_next_r;
  logic                                   v_found_r;

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < 2; part++) begin
      logic [SIG_PART_W-1:0] den;
      logic [SIG_PART_W-1:0] right;
      logic [SIG_PART_W-1:0] left;
      den   = '0;
      right = '0;
      left  = '0;
      for (int offset = 0; offset < SPAN_BINS; offset++) begin
        den = den + SIG_PART_W'(u_signal_r[offset][part]);
        if (offset > HALF_TAPS) begin
          right = right + SIG_PART_W'(u_signal_r[offset][part]) * SIG_PART_W'(offset - HALF_TAPS);
        end else if (offset < HALF_TAPS) begin
          left = left + SIG_PART_W'(u_signal_r[offset][part]) * SIG_PART_W'(HALF_TAPS - offset);
        end
      end
      v_den_r[part]   <= den;
      v_right_r[part] <= right;
      v_left_r[part]  <= left;
    end
    v_width_r <= u_width_r;
    v_prev_r  <= u_prev_r;
    v_peak_r  <= u_peak_r;
    v_next_r  <= u_next_r;
    v_found_r <= u_found_r;
  end

  // step 4, centroid sums
  logic        [  CSUM_W-1:0] y_den_r;
  logic signed [SIG_PART_W:0] y_num_low_r;  // right less left, low and high part
  logic signed [SIG_PART_W:0] y_num_high_r;
  logic        [         6:0] y_width_r;
  logic signed [    FILT_W:0] y_prev_r;
  logic signed [    FILT_W:0] y_peak_r;
  logic signed [    FILT_W:0] y_next_r;
  logic                       y_found_r;

  function automatic logic [CNUM_W-2:0] join_parts(input logic [1:0][SIG_PART_W-1:0] parts);
    return {
      (CNUM_W - 1 - SIG_SPLIT_W)'(parts[1])
          + (CNUM_W - 1 - SIG_SPLIT_W)'(parts[0][SIG_PART_W-1:SIG_SPLIT_W]),
      parts[0][SIG_SPLIT_W-1:0]
    };
  endfunction

  always_ff @(posedge i_clk) begin
    y_den_r <= CSUM_W'(join_parts(v_den_r));
    y_num_low_r <= $signed({1'b0, v_right_r[0]}) - $signed({1'b0, v_left_r[0]});
    y_num_high_r <= $signed({1'b0, v_right_r[1]}) - $signed({1'b0, v_left_r[1]});
    y_width_r <= v_width_r;
    y_prev_r <= v_prev_r;
    y_peak_r <= v_peak_r;
    y_next_r <= v_next_r;
    y_found_r <= v_found_r;
  end

  // step 5, record, with the zoom entry and the ToT sum of the window taken
  // at step 1 to keep the other units' tables off the queue write
  zoom_pixel_t                w_zoom_r;
  logic        [TOTSUM_W-1:0] w_tot_sum_r;
  peak_cfg_t                  w_cfg;
  echo_meas_t                 meas;
  logic                       meas_push;
  logic                       meas_full;
  logic                       meas_empty;
  logic        [         2:0] meas_level;
  logic        [         2:0] tap_count;
  logic        [CBIN_W+3-1:0] noise;
  logic        [CBIN_W+3-1:0] noise_r;

  assign w_cfg     = i_cfg[w_pass_r.parity];
  assign meas_push = fine_step_r[5];
  assign tap_count = 3'(w_cfg.taps - 4'd1);
  assign noise     = (CBIN_W + 3)'(w_ambient_r) * (CBIN_W + 3)'({1'b0, tap_count} + 4'd1);

  always_ff @(posedge i_clk) begin
    if (fine_step_r[0]) begin
      w_zoom_r    <= i_zoom[w_pass_r.parity][w_meta_r.lpix[PIX_W-1:0]];
      w_tot_sum_r <= i_tot_sum[w_pass_r.half][w_meta_r.lpix[PIX_W-1:0]][w_meta_r.window];
      noise_r     <= noise;
    end
  end

  // right less left from its parts, with the low part's sign carried up
  logic signed [CNUM_W-SIG_SPLIT_W-1:0] num_upper;

  assign num_upper = (CNUM_W - SIG_SPLIT_W)'(y_num_high_r)
                   + (CNUM_W - SIG_SPLIT_W)'(y_num_low_r >>> SIG_SPLIT_W);

  always_comb begin
    meas = '0;
    meas.lpix = w_meta_r.lpix;
    meas.window = w_meta_r.window;
    meas.parity = w_pass_r.parity;
    meas.pix_last = w_meta_r.pix_last;
    meas.found = w_zoom_r.windows[w_meta_r.window].valid && !w_meta_r.no_denom && y_found_r
        && (y_den_r >= (CSUM_W'(w_cfg.min_signal) << CBIN_FRAC_W));
    meas.peak_bin = 6'(w_bin_r);
    meas.y_prev = y_prev_r;
    meas.y_peak = y_peak_r;
    meas.y_next = y_next_r;
    meas.cen_num = {num_upper, y_num_low_r[SIG_SPLIT_W-1:0]};
    meas.cen_den = y_den_r;
    meas.width = y_width_r;
    meas.at_edge = (w_bin_r == 0) ||
        (w_bin_r == pick_bins(w_cfg.coarse_bins, w_cfg.fine_bins, w_pass_r.pass) - 1);
    meas.tot_sum = w_tot_sum_r;
    meas.tot_count = w_meta_r.tot_count;
    meas.win_start = w_zoom_r.windows[w_meta_r.window].start;
    meas.fine_width = w_cfg.fine_width;
    meas.denom = w_meta_r.ctx.denom;
    meas.noise = (noise_r[CBIN_W+3-1:CBIN_W] != '0) ? '1 : noise_r[CBIN_W-1:0];
    meas.ambient    = (w_zoom_r.ambient[CBIN_W-1:AMBIENT_W+4] != '0) ? '1
                                                                    : w_zoom_r.ambient[AMBIENT_W+4-1:4];
    meas.flags = w_zoom_r.coarse_flags;
    meas.flags.no_denom = w_zoom_r.coarse_flags.no_denom | w_meta_r.no_denom;
    meas.flags.live_clamp = w_zoom_r.coarse_flags.live_clamp | w_meta_r.clamp;
    meas.flags.saturated = w_zoom_r.coarse_flags.saturated | w_meta_r.ctx.saturated;
    meas.flags.discarded = w_zoom_r.coarse_flags.discarded | w_meta_r.ctx.discarded;
    meas.flags.overrun = w_zoom_r.coarse_flags.overrun | w_meta_r.ctx.overrun;
    meas.flags.link_err = w_zoom_r.coarse_flags.link_err | w_meta_r.ctx.link_err;
    meas.totals.coarse_reject = w_zoom_r.coarse_reject;
    meas.totals.coarse_oow = w_zoom_r.coarse_oow;
    meas.totals.fine_reject = w_meta_r.ctx.reject;
    meas.totals.fine_oow = w_meta_r.ctx.oow;
    meas.retro = w_zoom_r.windows[w_meta_r.window].retro;
    meas.ghosts = w_zoom_r.ghosts;
  end

  mlh_fifo #(
      .WIDTH($bits(echo_meas_t)),
      .DEPTH(MEAS_DEPTH)
  ) u_meas_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (meas_push),
      .i_data (meas),
      .o_full (meas_full),
      .i_pop  (i_meas_ready && !meas_empty),
      .o_data (o_meas),
      .o_empty(meas_empty),
      .o_level(meas_level)
  );

  assign o_meas_valid = !meas_empty;


  logic [2:0] meas_inflight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_inflight_r <= '0;
    end else begin
      case ({
        i_fire, meas_push
      })
        2'b10:   meas_inflight_r <= meas_inflight_r + 1'b1;
        2'b01:   meas_inflight_r <= meas_inflight_r - 1'b1;
        default: meas_inflight_r <= meas_inflight_r;
      endcase
    end
  end

  // room for one more window, counting those still being measured
  assign o_room = (3'(meas_level) + meas_inflight_r) <= 3'(MEAS_DEPTH - 2);

  // fields used only in part
  logic unused_bits;

  assign unused_bits = ^{i_cfg, i_zoom, i_filt_meta, i_filt_bins, i_blocks, i_meta,
                         i_store_word, w_cfg, w_zoom_r, w_meta_r, w_pass_r};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_meas_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    meas_push |-> !meas_full)
    else $error("measurement pushed into a full queue");
  // A reset released at a clock edge leaves the attempt of that edge enabled,
  // so the antecedent takes i_rst_n to keep the state from before reset out.
  a_meas_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_meas_valid && !i_meas_ready |=> o_meas_valid && $stable(o_meas))
    else $error("measurement changed under backpressure");
  // verilog_format: on
`endif

endmodule
