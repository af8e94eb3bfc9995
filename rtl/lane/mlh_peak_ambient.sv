// =============================================================================
// mlh_peak_ambient.sv : ambient and threshold requests, coarse result
// =============================================================================

module mlh_peak_ambient
  import mlh_pkg::*;
  import mlh_lane_pkg::*;
#(
    parameter int PIX_PER_BANK = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,

    input peak_cfg_t   [1:0]                   i_cfg,
    input logic        [1:0][        W1_W-1:0] i_w1,
    input logic        [1:0][        W2_W-1:0] i_w2,
    input zoom_pixel_t [1:0][PIX_PER_BANK-1:0] i_zoom,

    input logic              i_filt_valid,
    input word_meta_t        i_filt_meta,
    input block_meta_t [1:0] i_blocks,

    input logic                       i_fire,
    input word_meta_t                 i_meta,
    input peak_slot_t [NUM_CANDS-1:0] i_list,

    output logic              o_busy,
    output logic              o_fine_ok,
    output logic [CBIN_W-1:0] o_fine_ambient,
    output logic [FILT_W-1:0] o_fine_response,
    output logic [ THR_W-1:0] o_fine_thr,

    output logic           o_cand_valid,
    output coarse_result_t o_cand,
    input  logic           i_cand_ready
);

  localparam int PIX_W = (PIX_PER_BANK > 1) ? $clog2(PIX_PER_BANK) : 1;  // local pixel bits in use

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

  logic                 fine_ok_r;
  logic [   CBIN_W-1:0] fine_ambient_r;
  logic [   FILT_W-1:0] fine_response_r;
  logic [    THR_W-1:0] fine_thr_r;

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
      .i_w1      (i_w1),
      .i_w2      (i_w2),
      .i_k       ({i_cfg[1].k_thresh, i_cfg[0].k_thresh}),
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

  assign filt_block = i_blocks[i_filt_meta.slot];
  assign filt_zoom = i_zoom[i_filt_meta.pass.parity][filt_block.lpix[PIX_W-1:0]];
  assign fine_start = i_en && i_filt_valid && i_filt_meta.start && i_filt_meta.pixel_first
                      && i_filt_meta.pass.pass == PASS_FINE;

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
      fine_parity_r <= i_filt_meta.pass.parity;
      fine_num_r <= (filt_zoom.coarse_denom == '0) ? '0 : TOTAL_W'(filt_zoom.ambient);
      fine_denom_r <= filt_block.ctx.denom;
      fine_div_r <= (filt_zoom.coarse_denom == '0) ? RECIP_X_W'(1) : RECIP_X_W'(filt_zoom.coarse_denom);
      fine_shift_r <= i_cfg[i_filt_meta.pass.parity].fine_shift;
    end
    if (eng_done && eng_done_kind) begin
      fine_ambient_r  <= eng_ambient;
      fine_response_r <= eng_response;
      fine_thr_r      <= eng_thr;
    end
  end

  assign o_fine_ok       = fine_ok_r;
  assign o_fine_ambient  = fine_ambient_r;
  assign o_fine_response = fine_response_r;
  assign o_fine_thr      = fine_thr_r;

  // ---------------------------------------------------------------------------
  // Coarse finish, ambient outside the exclusion spans
  // ---------------------------------------------------------------------------
  peak_slot_t  [NUM_CANDS-1:0] snap_list_r;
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
      i_cfg[snap_pass_r.parity].coarse_bins, i_cfg[snap_pass_r.parity].fine_bins, snap_pass_r.pass
  );
  assign outside = COARSE_BINS_W'(snap_bins) - union_count_r;
  assign min_outside = i_cfg[snap_pass_r.parity].min_outside;
  assign fallback = outside < min_outside;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coarse_step_r <= '0;
      coarse_pend_r <= 1'b0;
    end else begin
      coarse_step_r <= {coarse_step_r[3:0], i_fire};
      if (coarse_step_r[4]) begin
        coarse_pend_r <= 1'b1;
      end else begin
        coarse_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fire) begin
      snap_list_r <= i_list;
      snap_meta_r <= i_blocks[i_meta.slot];
      snap_pass_r <= i_meta.pass;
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
  logic                           snap_busy_r;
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
      if (i_fire) begin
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

  assign o_busy = snap_busy_r;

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
    result.reject = snap_meta_r.ctx.reject;
    result.oow    = snap_meta_r.ctx.oow;
    for (int slot = 0; slot < NUM_CANDS; slot++) begin
      if (kept_r[slot]) begin
        result.cands[slot] = '{
            valid: 1'b1,
            bin: snap_list_r[slot].bin,
            strength: snap_list_r[slot].y,
            prob: snap_list_r[slot].prob,
            cap: snap_list_r[slot].cap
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

  // fields used only in part
  logic unused_bits;

  assign unused_bits = ^{cand_level, i_cfg, i_zoom, i_meta, i_blocks, i_filt_meta,
                         filt_zoom, filt_block, snap_meta_r, snap_pass_r};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_one_request : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire |-> !snap_busy_r)
    else $error("coarse pixel ended while the previous one is pending");
  a_result_snapshot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_valid_r |-> snap_busy_r && !i_fire && !coarse_step_r[4])
    else $error("coarse snapshot changed before its result was pushed");
  // A reset released at a clock edge leaves the attempt of that edge enabled,
  // so the antecedent takes i_rst_n to keep the state from before reset out.
  a_cand_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_cand_valid && !i_cand_ready |=> o_cand_valid && $stable(o_cand))
    else $error("coarse result changed under backpressure");
  // verilog_format: on
`endif

endmodule
