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
    input logic        [PIX_PER_BANK-1:0][ MAX_WINDOWS-1:0][TOTSUM_W-1:0] i_tot_sum,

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
  localparam int PIX_W = (PIX_PER_BANK > 1) ? $clog2(PIX_PER_BANK) : 1;  // local pixel bits in use
  localparam int STORE_W = WINDOW_WORDS;
  localparam int MEAS_DEPTH = 4;
  localparam int HALF_TAPS = NUM_SLOTS / 2;

  typedef struct packed {
    logic                 valid;
    logic [BIN_IDX_W-1:0] bin;
    logic [FILT_W-1:0]    y;
    logic [BOX_W-1:0]     box;
    logic [CNT_W-1:0]     count;
  } slot_t;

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
  // Decision, local maxima and window maximum
  // ---------------------------------------------------------------------------
  // Output word m holds bins 2m and 2m+1. Its arrival decides the bins of
  // word m-1, whose right neighbours it holds.
  index_t                                       filt_bins;
  index_t                                       bin_even;
  index_t                                       bin_odd;
  logic                                         even_ok;
  logic                                         odd_ok;
  logic                                         even_max;
  logic                                         odd_max;

  bin_t       [     NB-1:0]                     prev_r;
  logic       [ FILT_W-1:0]                     before_r;  // y of bin 2m-3
  logic                                         d_valid_r;
  word_meta_t                                   d_meta_r;
  slot_t                                        d_new_r;

  // window maximum
  index_t                                       best_bin_r;
  logic       [ FILT_W-1:0]                     best_prev_r;
  logic       [ FILT_W-1:0]                     best_peak_r;
  logic       [ FILT_W-1:0]                     best_next_r;
  logic       [ CBIN_W-1:0]                     best_c_r;

  logic       [STORE_W-1:0][NB-1:0][CBIN_W-1:0] store_r;

  index_t                                       store_word;

  assign store_word = filt_meta.index - index_t'(2);
  assign filt_bins = pick_bins(
      cfg_r[filt_meta.pass.parity].coarse_bins,
      cfg_r[filt_meta.pass.parity].fine_bins,
      filt_meta.pass.pass
  );
  assign bin_even = index_t'((filt_meta.index - index_t'(3)) <<< 1);
  assign bin_odd = bin_even + index_t'(1);
  assign even_ok = (bin_even >= 0) && (bin_even < filt_bins);
  assign odd_ok = (bin_odd >= 0) && (bin_odd < filt_bins);
  assign even_max = even_ok && (bin_even == 0 || prev_r[0].y > before_r)
                            && (bin_even == filt_bins - 1 || prev_r[0].y >= prev_r[1].y);
  assign odd_max  = odd_ok && (bin_odd == 0 || prev_r[1].y > prev_r[0].y)
                           && (bin_odd == filt_bins - 1 || prev_r[1].y >= filt_bin[0].y);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else if (enable) begin
      d_valid_r <= filt_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable && filt_valid) begin
      d_meta_r <= filt_meta;
      before_r <= prev_r[1].y;
      prev_r   <= filt_bin;

      d_new_r  <= '0;
      if (even_max) begin
        d_new_r <= '{
            valid: 1'b1,
            bin: BIN_IDX_W'(bin_even),
            y: prev_r[0].y,
            box: prev_r[0].box,
            count: prev_r[0].count
        };
      end else if (odd_max) begin
        d_new_r <= '{
            valid: 1'b1,
            bin: BIN_IDX_W'(bin_odd),
            y: prev_r[1].y,
            box: prev_r[1].box,
            count: prev_r[1].count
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
          best_next_r <= filt_bin[0].y;
          best_c_r    <= prev_r[1].c;
        end
      end else if (odd_ok && (bin_odd == 0 || prev_r[1].y > best_peak_r)) begin
        best_bin_r  <= bin_odd;
        best_prev_r <= prev_r[0].y;
        best_peak_r <= prev_r[1].y;
        best_next_r <= filt_bin[0].y;
        best_c_r    <= prev_r[1].c;
      end

      if (filt_meta.pass.pass == PASS_FINE && filt_meta.index >= index_t'(2)
          && filt_meta.index < index_t'(STORE_W + 2)) begin
        store_r[store_word[4:0]] <= {filt_bin[1].c, filt_bin[0].c};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Collector, eight candidates sorted by strength
  // ---------------------------------------------------------------------------
  slot_t [NUM_CANDS-1:0] list_r;
  logic                  last_valid_r;
  logic  [BIN_IDX_W-1:0] last_bin_r;
  logic  [          2:0] last_slot_r;
  logic  [   FILT_W-1:0] last_y_r;

  logic  [          3:0] d_taps;
  logic                  within_span;
  logic                  insert;
  slot_t [NUM_CANDS-1:0] compact;
  slot_t [NUM_CANDS-1:0] merged;
  int                    remove_at;
  int                    position;

  assign d_taps      = cfg_r[d_meta_r.pass.parity].taps;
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

  logic                    fine_ok_r;
  logic       [CBIN_W-1:0] fine_ambient_r;
  logic       [FILT_W-1:0] fine_response_r;
  logic       [ THR_W-1:0] fine_thr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r    <= 1'b0;
      last_valid_r <= 1'b0;
      for (int slot = 0; slot < NUM_CANDS; slot++) begin
        list_r[slot].valid <= 1'b0;
      end
    end else if (enable) begin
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
    if (enable && d_valid_r) begin
      c_meta_r     <= d_meta_r;
      win_bin_r    <= best_bin_r;
      win_prev_r   <= best_prev_r;
      win_peak_r   <= best_peak_r;
      win_next_r   <= best_next_r;
      half_r       <= (CBIN_W + 1)'(best_c_r) + (CBIN_W + 1)'(fine_ambient_r);
      peak_above_r <= best_c_r > fine_ambient_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stall
  // ---------------------------------------------------------------------------
  logic       d_stop;
  logic       snap_busy_r;
  logic [2:0] meas_level;
  logic [2:0] meas_inflight_r;
  logic       meas_room;

  assign d_stop    = d_valid_r && d_meta_r.stop;
  assign meas_room = (3'(meas_level) + meas_inflight_r) <= 3'(MEAS_DEPTH - 2);

  always_comb begin
    enable = 1'b1;
    if (d_stop && d_meta_r.pass.pass == PASS_COARSE && snap_busy_r) begin
      enable = 1'b0;
    end
    if (d_stop && d_meta_r.pass.pass == PASS_FINE && (!fine_ok_r || !meas_room)) begin
      enable = 1'b0;
    end
  end

  logic c_fire;
  logic c_fire_coarse;
  logic c_fire_fine;

  assign c_fire        = enable && c_valid_r && c_meta_r.stop;
  assign c_fire_coarse = c_fire && c_meta_r.pass.pass == PASS_COARSE;
  assign c_fire_fine   = c_fire && c_meta_r.pass.pass == PASS_FINE;

  // ---------------------------------------------------------------------------
  // Threshold requests
  // ---------------------------------------------------------------------------
  logic                 coarse_pend_r;
  logic [  TOTAL_W-1:0] coarse_num_r;
  logic [RECIP_X_W-1:0] coarse_div_r;
  logic                 fine_pend_r;
  logic [  TOTAL_W-1:0] fine_num_r;
  logic [  SHOTS_W-1:0] fine_denom_r;
  logic [RECIP_X_W-1:0] fine_div_r;
  logic [          2:0] fine_shift_r;
  logic                 req_parity_r;
  logic                 fine_parity_r;

  logic                 eng_req;
  logic                 eng_kind;
  logic                 eng_parity;
  logic                 eng_done;
  logic                 eng_done_kind;
  logic [   CBIN_W-1:0] eng_ambient;
  logic [   FILT_W-1:0] eng_response;
  logic [    THR_W-1:0] eng_thr;

  assign eng_req    = coarse_pend_r || fine_pend_r;
  assign eng_kind   = !coarse_pend_r;
  assign eng_parity = coarse_pend_r ? req_parity_r : fine_parity_r;

  mlh_peak_thr u_thr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_w1      (sum_w1_r),
      .i_w2      (sum_w2_r),
      .i_k       ({cfg_r[1].k_thresh, cfg_r[0].k_thresh}),
      .i_req     (eng_req),
      .i_kind    (eng_kind),
      .i_parity  (eng_parity),
      .i_num_a   (coarse_pend_r ? coarse_num_r : fine_num_r),
      .i_num_b   (coarse_pend_r ? SHOTS_W'(1) : fine_denom_r),
      .i_x       (coarse_pend_r ? coarse_div_r : fine_div_r),
      .i_shift   (coarse_pend_r ? 3'd0 : fine_shift_r),
      .o_done    (eng_done),
      .o_kind    (eng_done_kind),
      .o_ambient (eng_ambient),
      .o_response(eng_response),
      .o_thr     (eng_thr)
  );

  // fine request at the first word of a pixel
  block_meta_t filt_block;
  zoom_pixel_t filt_zoom;
  logic        fine_start;

  assign filt_block = blocks[filt_meta.slot];
  assign filt_zoom = i_zoom[filt_meta.pass.parity][filt_block.lpix[PIX_W-1:0]];
  assign fine_start = enable && filt_valid && filt_meta.start && filt_meta.pixel_first
                      && filt_meta.pass.pass == PASS_FINE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_pend_r <= 1'b0;
      fine_ok_r   <= 1'b0;
    end else begin
      if (fine_start) begin
        fine_pend_r <= 1'b1;
      end else if (!coarse_pend_r) begin
        fine_pend_r <= 1'b0;
      end
      if (fine_start) begin
        fine_ok_r <= 1'b0;
      end else if (eng_done && eng_done_kind) begin
        fine_ok_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fine_start) begin
      fine_parity_r <= filt_meta.pass.parity;
      fine_num_r <= (filt_zoom.coarse_denom == '0) ? '0 : TOTAL_W'(filt_zoom.ambient);
      fine_denom_r <= filt_block.ctx.denom;
      fine_div_r <= (filt_zoom.coarse_denom == '0) ? RECIP_X_W'(1) : RECIP_X_W'(filt_zoom.coarse_denom);
      fine_shift_r <= cfg_r[filt_meta.pass.parity].fine_shift;
    end
    if (eng_done && eng_done_kind) begin
      fine_ambient_r  <= eng_ambient;
      fine_response_r <= eng_response;
      fine_thr_r      <= eng_thr;
    end
  end

  // ---------------------------------------------------------------------------
  // Coarse finish, ambient outside the exclusion spans
  // ---------------------------------------------------------------------------
  slot_t       [NUM_CANDS-1:0] snap_list_r;
  block_meta_t                 snap_meta_r;
  pass_ctx_t                   snap_pass_r;
  localparam int UNION_SPLIT_W = 16;  // the union sum is kept in two parts up to here
  localparam int UNION_PART_W = UNION_SPLIT_W + 3;

  logic [4:0] coarse_step_r;  // one-hot, sums then request
  logic [3:0][1:0][UNION_PART_W-1:0] union_pair_r;
  logic [3:0][CNT_W+1-1:0] count_pair_r;
  logic [1:0][1:0][UNION_PART_W-1:0] union_half_r;
  logic [1:0][UNION_PART_W-1:0] union_part_r;
  logic [1:0][CNT_W+2-1:0] count_half_r;
  logic [TOTAL_W-1:0] union_sum_r;
  logic [COARSE_BINS_W-1:0] union_count_r;
  logic fallback_r;

  index_t snap_bins;
  logic [COARSE_BINS_W-1:0] outside;
  logic [COARSE_BINS_W-1:0] min_outside;
  logic fallback;

  assign snap_bins = pick_bins(
      cfg_r[snap_pass_r.parity].coarse_bins, cfg_r[snap_pass_r.parity].fine_bins, snap_pass_r.pass
  );
  assign outside = COARSE_BINS_W'(snap_bins) - union_count_r;
  assign min_outside = cfg_r[snap_pass_r.parity].min_outside;
  assign fallback = outside < min_outside;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coarse_step_r <= '0;
      coarse_pend_r <= 1'b0;
    end else begin
      coarse_step_r <= {coarse_step_r[3:0], c_fire_coarse};
      if (coarse_step_r[4]) begin
        coarse_pend_r <= 1'b1;
      end else begin
        coarse_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_fire_coarse) begin
      snap_list_r <= list_r;
      snap_meta_r <= blocks[c_meta_r.slot];
      snap_pass_r <= c_meta_r.pass;
    end
    for (int pair = 0; pair < 4; pair++) begin
      logic [1:0][BOX_W-1:0] box;
      for (int k = 0; k < 2; k++) begin
        box[k] = snap_list_r[2*pair+k].valid ? snap_list_r[2*pair+k].box : '0;
      end
      union_pair_r[pair][0] <= UNION_PART_W'(box[0][UNION_SPLIT_W-1:0])
                             + UNION_PART_W'(box[1][UNION_SPLIT_W-1:0]);
      union_pair_r[pair][1] <= UNION_PART_W'(box[0][BOX_W-1:UNION_SPLIT_W])
                             + UNION_PART_W'(box[1][BOX_W-1:UNION_SPLIT_W]);
      count_pair_r[pair] <= (snap_list_r[2*pair].valid ? (CNT_W + 1)'(snap_list_r[2*pair].count)
                                                       : '0)
                          + (snap_list_r[2*pair+1].valid
                             ? (CNT_W + 1)'(snap_list_r[2*pair+1].count) : '0);
    end
    for (int half = 0; half < 2; half++) begin
      for (int part = 0; part < 2; part++) begin
        union_half_r[half][part] <= union_pair_r[2*half][part] + union_pair_r[2*half+1][part];
      end
      count_half_r[half] <= (CNT_W + 2)'(count_pair_r[2*half])
                          + (CNT_W + 2)'(count_pair_r[2*half+1]);
    end
    for (int part = 0; part < 2; part++) begin
      union_part_r[part] <= union_half_r[0][part] + union_half_r[1][part];
    end
    union_sum_r <= {
      (TOTAL_W - UNION_SPLIT_W)'(union_part_r[1])
          + (TOTAL_W - UNION_SPLIT_W)'(union_part_r[0][UNION_PART_W-1:UNION_SPLIT_W]),
      union_part_r[0][UNION_SPLIT_W-1:0]
    };
    union_count_r <= COARSE_BINS_W'(count_half_r[0]) + COARSE_BINS_W'(count_half_r[1]);
    if (coarse_step_r[4]) begin
      req_parity_r <= snap_pass_r.parity;
      fallback_r   <= fallback;
      if (fallback) begin
        coarse_num_r <= snap_meta_r.total;
        coarse_div_r <= RECIP_X_W'(snap_bins);
      end else begin
        coarse_num_r <= (snap_meta_r.total > union_sum_r) ? snap_meta_r.total - union_sum_r : '0;
        coarse_div_r <= RECIP_X_W'(outside);
      end
    end
  end

  // Coarse result, kept candidates are a prefix of the sorted list. The
  // result is assembled from the snapshot at the push, which holds still
  // until then because the next coarse pixel waits for the push.
  logic                           result_valid_r;
  logic           [NUM_CANDS-1:0] kept_r;
  logic           [   CBIN_W-1:0] ambient_r;
  coarse_result_t                 result;
  logic                           cand_full;
  logic                           cand_empty;
  logic                           cand_push;
  logic           [          1:0] cand_level;

  assign cand_push = result_valid_r && !cand_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      snap_busy_r    <= 1'b0;
    end else begin
      if (c_fire_coarse) begin
        snap_busy_r <= 1'b1;
      end else if (cand_push) begin
        snap_busy_r <= 1'b0;
      end
      if (eng_done && !eng_done_kind) begin
        result_valid_r <= 1'b1;
      end else if (cand_push) begin
        result_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (eng_done && !eng_done_kind) begin
      for (int slot = 0; slot < NUM_CANDS; slot++) begin
        kept_r[slot] <= snap_list_r[slot].valid && !snap_meta_r.no_denom
                        && THR_W'(snap_list_r[slot].y) >= eng_thr;
      end
      ambient_r <= snap_meta_r.no_denom ? '0 : eng_ambient;
    end
  end

  always_comb begin
    result        = '0;
    result.lpix   = snap_meta_r.lpix;
    result.parity = snap_pass_r.parity;
    result.denom  = snap_meta_r.ctx.denom;
    for (int slot = 0; slot < NUM_CANDS; slot++) begin
      if (kept_r[slot]) begin
        result.cands[slot] = '{
            valid: 1'b1,
            bin: snap_list_r[slot].bin,
            strength: snap_list_r[slot].y
        };
      end
    end
    result.ambient                = ambient_r;
    result.flags.no_denom         = snap_meta_r.no_denom;
    result.flags.live_clamp       = snap_meta_r.clamp;
    result.flags.ambient_fallback = fallback_r && !snap_meta_r.no_denom;
    result.flags.saturated        = snap_meta_r.ctx.saturated;
    result.flags.discarded        = snap_meta_r.ctx.discarded;
    result.flags.overrun          = snap_meta_r.ctx.overrun;
    result.flags.link_err         = snap_meta_r.ctx.link_err;
  end

  mlh_fifo #(
      .WIDTH($bits(coarse_result_t)),
      .DEPTH(2)
  ) u_cand_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (cand_push),
      .i_data (result),
      .o_full (cand_full),
      .i_pop  (i_cand_ready && !cand_empty),
      .o_data (o_cand),
      .o_empty(cand_empty),
      .o_level(cand_level)
  );

  assign o_cand_valid = !cand_empty;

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
      cfg_r[c_meta_r.pass.parity].coarse_bins,
      cfg_r[c_meta_r.pass.parity].fine_bins,
      c_meta_r.pass.pass
  );
  assign c_half_taps = cfg_r[c_meta_r.pass.parity].half_taps;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_step_r <= '0;
    end else begin
      fine_step_r <= {fine_step_r[4:0], c_fire_fine};
    end
  end

  // step 0, span bins and half-maximum compare, while the store still holds
  // the window
  always_ff @(posedge i_clk) begin
    if (c_fire_fine) begin
      w_meta_r     <= blocks[c_meta_r.slot];
      w_pass_r     <= c_meta_r.pass;
      w_bin_r      <= win_bin_r;
      w_peak_r     <= win_peak_r;
      w_low_r[0]   <= {1'b0, win_prev_r[LOW_W-1:0]} - {1'b0, fine_response_r[LOW_W-1:0]};
      w_low_r[1]   <= {1'b0, win_peak_r[LOW_W-1:0]} - {1'b0, fine_response_r[LOW_W-1:0]};
      w_low_r[2]   <= {1'b0, win_next_r[LOW_W-1:0]} - {1'b0, fine_response_r[LOW_W-1:0]};
      w_high_r[0]  <= win_prev_r[FILT_W-1:LOW_W];
      w_high_r[1]  <= win_peak_r[FILT_W-1:LOW_W];
      w_high_r[2]  <= win_next_r[FILT_W-1:LOW_W];
      w_above_en_r <= peak_above_r;
      w_ambient_r  <= fine_ambient_r;
      w_response_r <= fine_response_r[FILT_W-1:LOW_W];
      w_thr_r      <= fine_thr_r;
      for (int offset = 0; offset < SPAN_BINS; offset++) begin
        index_t bin;
        bin = win_bin_r + index_t'(offset - HALF_TAPS);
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
                          && ({1'b0, store_r[bin/2][bin%2], 1'b0} >= {1'b0, half_r});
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
  logic        [         2:0] tap_count;
  logic        [CBIN_W+3-1:0] noise;
  logic        [CBIN_W+3-1:0] noise_r;

  assign w_cfg     = cfg_r[w_pass_r.parity];
  assign meas_push = fine_step_r[5];
  assign tap_count = 3'(w_cfg.taps - 4'd1);
  assign noise     = (CBIN_W + 3)'(w_ambient_r) * (CBIN_W + 3)'({1'b0, tap_count} + 4'd1);

  always_ff @(posedge i_clk) begin
    if (fine_step_r[0]) begin
      w_zoom_r    <= i_zoom[w_pass_r.parity][w_meta_r.lpix[PIX_W-1:0]];
      w_tot_sum_r <= i_tot_sum[w_meta_r.lpix[PIX_W-1:0]][w_meta_r.window];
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_inflight_r <= '0;
    end else begin
      case ({
        c_fire_fine, meas_push
      })
        2'b10:   meas_inflight_r <= meas_inflight_r + 1'b1;
        2'b01:   meas_inflight_r <= meas_inflight_r - 1'b1;
        default: meas_inflight_r <= meas_inflight_r;
      endcase
    end
  end

  // fields used only in part
  logic unused_bits;

  assign unused_bits = ^{cand_level, row_r, w_cfg,
                         filt_zoom, store_word, w_zoom_r, d_taps,
                         snap_meta_r, w_meta_r, c_meta_r, filt_block, snap_pass_r, w_pass_r};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_meas_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    meas_push |-> !meas_full)
    else $error("measurement pushed into a full queue");
  a_one_request : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_fire_coarse |-> !snap_busy_r)
    else $error("coarse pixel ended while the previous one is pending");
  a_result_snapshot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_valid_r |-> snap_busy_r && !c_fire_coarse && !coarse_step_r[4])
    else $error("coarse snapshot changed before its result was pushed");
  a_fine_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c_fire_fine |-> $past(fine_ok_r))
    else $error("window finished before the threshold of its pixel");
  a_cand_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cand_valid && !i_cand_ready |=> o_cand_valid && $stable(o_cand))
    else $error("coarse result changed under backpressure");
  a_meas_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_meas_valid && !i_meas_ready |=> o_meas_valid && $stable(o_meas))
    else $error("measurement changed under backpressure");
  a_sorted : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    list_r[1].valid |-> list_r[0].valid && list_r[0].y >= list_r[1].y)
    else $error("collector out of order");
  // verilog_format: on
`endif

endmodule
