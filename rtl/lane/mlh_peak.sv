// =============================================================================
// mlh_peak.sv : matched filter, candidates, threshold and echo measurement
// =============================================================================

module mlh_peak
  import mlh_pkg::*;
  import mlh_lane_pkg::*;
#(
    parameter int PIX_PER_BANK = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input row_cfg_t    [             1:0]                                 i_row_cfg,
    input zoom_pixel_t [             1:0][PIX_PER_BANK-1:0]               i_zoom,
    input logic        [1:0][PIX_PER_BANK-1:0][MAX_WINDOWS-1:0][TOTSUM_W-1:0] i_tot_sum,

    input  logic       i_valid,
    input  cbin_item_t i_item,
    input  pix_ctx_t   i_ctx,
    output logic       o_ready,

    output logic           o_cand_valid,
    output coarse_result_t o_cand,
    input  logic           i_cand_ready,

    output logic       o_meas_valid,
    output echo_meas_t o_meas,
    input  logic       i_meas_ready
);

  localparam int NB = BINS_PER_WORD;

  // ---------------------------------------------------------------------------
  // Row settings
  // ---------------------------------------------------------------------------
  // The settings of both sets are registered on their way in, and the template
  // sums are formed over two more stages. A set is loaded at the start of its
  // row, long before the first bin of that row is read out, so the delay is
  // never seen by a pixel.
  row_cfg_t  [1:0]                            row_r;
  peak_cfg_t [1:0]                            cfg_r;
  logic      [1:0][NUM_TAPS-1:0][2*TAP_W-1:0] square_r;
  logic      [1:0][NUM_TAPS-1:0][  TAP_W-1:0] tap_r;
  logic      [1:0][    W1_W-1:0]              sum_w1_r;
  logic      [1:0][    W2_W-1:0]              sum_w2_r;

  always_ff @(posedge i_clk) begin
    row_r <= i_row_cfg;
    for (int parity = 0; parity < 2; parity++) begin
      logic [     3:0] used;
      logic [W1_W-1:0] w1;
      logic [W2_W-1:0] w2;
      used = taps_used(row_r[parity].num_taps);
      cfg_r[parity].slot_taps <= slot_taps(row_r[parity].taps, row_r[parity].num_taps);
      cfg_r[parity].slot_used <= slot_used(row_r[parity].num_taps);
      cfg_r[parity].coarse_bins <= block_bins(
          row_r[parity].coarse_bins, row_r[parity].fine_bins, PASS_COARSE
      );
      cfg_r[parity].fine_bins <= block_bins(
          row_r[parity].coarse_bins, row_r[parity].fine_bins, PASS_FINE
      );
      cfg_r[parity].taps <= used;
      cfg_r[parity].half_taps <= 3'(used >> 1);
      if (row_r[parity].ambient_min_bins == '0) begin
        cfg_r[parity].min_outside <= COARSE_BINS_W'(1);
      end else begin
        cfg_r[parity].min_outside <= row_r[parity].ambient_min_bins;
      end
      cfg_r[parity].min_signal <= row_r[parity].min_signal;
      cfg_r[parity].k_thresh <= row_r[parity].k_thresh;
      cfg_r[parity].fine_shift <= 3'(3'd4 + 3'(row_r[parity].coarse_width)
                                     - 3'(row_r[parity].fine_width));
      cfg_r[parity].fine_width <= row_r[parity].fine_width;

      w1 = '0;
      w2 = '0;
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        if (tap < int'(used)) begin
          tap_r[parity][tap]    <= row_r[parity].taps[tap];
          square_r[parity][tap] <= row_r[parity].taps[tap] * row_r[parity].taps[tap];
        end else begin
          tap_r[parity][tap]    <= '0;
          square_r[parity][tap] <= '0;
        end
        w1 = w1 + W1_W'(tap_r[parity][tap]);
        w2 = w2 + W2_W'(square_r[parity][tap]);
      end
      sum_w1_r[parity] <= w1;
      sum_w2_r[parity] <= w2;
    end
  end

  // ---------------------------------------------------------------------------
  // Filter
  // ---------------------------------------------------------------------------
  logic                 enable;
  logic                 filt_valid;
  word_meta_t           filt_meta;
  bin_t        [NB-1:0] filt_bin;
  block_meta_t [   1:0] blocks;

  mlh_peak_filter u_filter (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_en    (enable),
      .i_cfg   (cfg_r),
      .i_valid (i_valid),
      .i_item  (i_item),
      .i_ctx   (i_ctx),
      .o_ready (o_ready),
      .o_valid (filt_valid),
      .o_meta  (filt_meta),
      .o_bins  (filt_bin),
      .o_blocks(blocks)
  );

  // ---------------------------------------------------------------------------
  // Local maxima, window maximum and collector
  // ---------------------------------------------------------------------------
  logic                       d_valid;
  word_meta_t                 d_meta;
  logic                       c_valid;
  word_meta_t                 c_meta;
  peak_slot_t [NUM_CANDS-1:0] list;
  index_t                     win_bin;
  logic       [   FILT_W-1:0] win_prev;
  logic       [   FILT_W-1:0] win_peak;
  logic       [   FILT_W-1:0] win_next;
  logic       [     CBIN_W:0] half;
  logic                       peak_above;

  logic                       snap_busy;
  logic                       fine_ok;
  logic       [   CBIN_W-1:0] fine_ambient;
  logic       [   FILT_W-1:0] fine_response;
  logic       [    THR_W-1:0] fine_thr;
  logic                       meas_room;

  mlh_peak_collect u_collect (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_en          (enable),
      .i_cfg         (cfg_r),
      .i_fine_ambient(fine_ambient),
      .i_valid       (filt_valid),
      .i_meta        (filt_meta),
      .i_bins        (filt_bin),
      .o_decide_valid(d_valid),
      .o_decide_meta (d_meta),
      .o_valid       (c_valid),
      .o_meta        (c_meta),
      .o_list        (list),
      .o_win_bin     (win_bin),
      .o_win_prev    (win_prev),
      .o_win_peak    (win_peak),
      .o_win_next    (win_next),
      .o_half        (half),
      .o_peak_above  (peak_above)
  );

  // ---------------------------------------------------------------------------
  // Stall
  // ---------------------------------------------------------------------------
  logic d_stop;

  assign d_stop = d_valid && d_meta.stop;

  always_comb begin
    enable = 1'b1;
    if (d_stop && d_meta.pass.pass == PASS_COARSE && snap_busy) begin
      enable = 1'b0;
    end
    if (d_stop && d_meta.pass.pass == PASS_FINE && (!fine_ok || !meas_room)) begin
      enable = 1'b0;
    end
  end

  logic c_fire;
  logic c_fire_coarse;
  logic c_fire_fine;

  assign c_fire        = enable && c_valid && c_meta.stop;
  assign c_fire_coarse = c_fire && c_meta.pass.pass == PASS_COARSE;
  assign c_fire_fine   = c_fire && c_meta.pass.pass == PASS_FINE;

  // ---------------------------------------------------------------------------
  // Ambient, threshold and coarse result
  // ---------------------------------------------------------------------------
  mlh_peak_ambient #(
      .PIX_PER_BANK(PIX_PER_BANK)
  ) u_ambient (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_en           (enable),
      .i_cfg          (cfg_r),
      .i_w1           (sum_w1_r),
      .i_w2           (sum_w2_r),
      .i_zoom         (i_zoom),
      .i_filt_valid   (filt_valid),
      .i_filt_meta    (filt_meta),
      .i_blocks       (blocks),
      .i_fire         (c_fire_coarse),
      .i_meta         (c_meta),
      .i_list         (list),
      .o_busy         (snap_busy),
      .o_fine_ok      (fine_ok),
      .o_fine_ambient (fine_ambient),
      .o_fine_response(fine_response),
      .o_fine_thr     (fine_thr),
      .o_cand_valid   (o_cand_valid),
      .o_cand         (o_cand),
      .i_cand_ready   (i_cand_ready)
  );

  // ---------------------------------------------------------------------------
  // Window store and echo measurement
  // ---------------------------------------------------------------------------
  index_t store_word;

  assign store_word = filt_meta.index - index_t'(2);

  mlh_peak_measure #(
      .PIX_PER_BANK(PIX_PER_BANK)
  ) u_measure (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_en           (enable),
      .i_cfg          (cfg_r),
      .i_zoom         (i_zoom),
      .i_tot_sum      (i_tot_sum),
      .i_filt_valid   (filt_valid),
      .i_filt_meta    (filt_meta),
      .i_filt_bins    (filt_bin),
      .i_store_word   (store_word),
      .i_blocks       (blocks),
      .i_fire         (c_fire_fine),
      .i_meta         (c_meta),
      .i_win_bin      (win_bin),
      .i_win_prev     (win_prev),
      .i_win_peak     (win_peak),
      .i_win_next     (win_next),
      .i_half         (half),
      .i_peak_above   (peak_above),
      .i_fine_ambient (fine_ambient),
      .i_fine_response(fine_response),
      .i_fine_thr     (fine_thr),
      .o_room         (meas_room),
      .o_meas_valid   (o_meas_valid),
      .o_meas         (o_meas),
      .i_meas_ready   (i_meas_ready)
  );

  // fields used only in part
  logic unused_bits;

  assign unused_bits = ^{row_r, d_meta, c_meta};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_fine_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_fire_fine |-> $past(fine_ok))
    else $error("window finished before the threshold of its pixel");
  // verilog_format: on
`endif

endmodule
