// =============================================================================
// mlh_ghost_entry.sv : photon estimates and sources of a result
// =============================================================================

module mlh_ghost_entry
  import mlh_pkg::*;
  import mlh_ghost_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_valid,
    input coarse_result_t           i_result,
    input logic [BANK_W-1:0]        i_bank,
    input logic [PHOTON_W-1:0]      i_thresh,
    input logic [GHOST_RATIO_W-1:0] i_ratio,

    output logic         o_valid,
    output ghost_pixel_t o_pixel
);

  localparam int EXP_W = 4;
  localparam int MANT_W = 7;

  function automatic logic [EXP_W-1:0] lead_zeros(input logic [PROB_W-1:0] value);
    logic [EXP_W-1:0] zeros;
    zeros = EXP_W'(PROB_W - 1);
    for (int bit_index = 0; bit_index < PROB_W; bit_index++) begin
      if (value[bit_index]) begin
        zeros = EXP_W'(PROB_W - 1 - bit_index);
      end
    end
    return zeros;
  endfunction

  // ---------------------------------------------------------------------------
  // Taken result
  // ---------------------------------------------------------------------------
  logic                           take_valid_r;
  coarse_result_t                 take_r;
  logic           [   BANK_W-1:0] take_bank_r;
  logic           [ PHOTON_W-1:0] take_thresh_r;
  logic           [GHOST_RATIO_W-1:0] take_ratio_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_valid_r <= 1'b0;
    end else begin
      take_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    take_r        <= i_result;
    take_bank_r   <= i_bank;
    take_thresh_r <= i_thresh;
    take_ratio_r  <= i_ratio;
  end

  // ---------------------------------------------------------------------------
  // Normalize 65,536 - prob
  // ---------------------------------------------------------------------------
  logic                                    norm_valid_r;
  coarse_result_t                          norm_r;
  logic           [        BANK_W-1:0]     norm_bank_r;
  logic           [      PHOTON_W-1:0]     norm_thresh_r;
  logic           [ GHOST_RATIO_W-1:0]     norm_ratio_r;
  logic           [     NUM_CANDS-1:0][EXP_W-1:0]  norm_exp_r;
  logic           [     NUM_CANDS-1:0][MANT_W-1:0] norm_mant_r;
  logic           [     NUM_CANDS-1:0]     norm_zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
    end else begin
      norm_valid_r <= take_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [PROB_W-1:0] rest;
    logic [EXP_W-1:0]  zeros;
    logic [PROB_W-1:0] mantissa;

    norm_r        <= take_r;
    norm_bank_r   <= take_bank_r;
    norm_thresh_r <= take_thresh_r;
    norm_ratio_r  <= take_ratio_r;
    for (int cand = 0; cand < NUM_CANDS; cand++) begin
      rest     = PROB_W'(0) - take_r.cands[cand].prob;
      zeros    = lead_zeros(rest);
      mantissa = rest << zeros;
      norm_exp_r[cand]  <= zeros;
      norm_mant_r[cand] <= MANT_W'(mantissa >> (PROB_W - 1 - MANT_W));
      norm_zero_r[cand] <= (take_r.cands[cand].prob == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Table lookup
  // ---------------------------------------------------------------------------
  logic [NUM_CANDS-1:0][PHOTON_W-1:0] exp_term;
  logic [NUM_CANDS-1:0][PHOTON_W-1:0] mant_term;

  for (genvar cand = 0; cand < NUM_CANDS; cand++) begin : g_log
    mlh_ghost_log u_log (
      .i_exp       (norm_exp_r[cand]),
      .i_mant      (norm_mant_r[cand]),
      .o_exp_term  (exp_term[cand]),
      .o_mant_term (mant_term[cand])
    );
  end

  logic                                     est_valid_r;
  coarse_result_t                           est_r;
  logic           [       BANK_W-1:0]       est_bank_r;
  logic           [     PHOTON_W-1:0]       est_thresh_r;
  logic           [GHOST_RATIO_W-1:0]       est_ratio_r;
  logic           [    NUM_CANDS-1:0][PHOTON_W-1:0] est_lambda_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_valid_r <= 1'b0;
    end else begin
      est_valid_r <= norm_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    est_r        <= norm_r;
    est_bank_r   <= norm_bank_r;
    est_thresh_r <= norm_thresh_r;
    est_ratio_r  <= norm_ratio_r;
    for (int cand = 0; cand < NUM_CANDS; cand++) begin
      est_lambda_r[cand] <= norm_zero_r[cand] ? '0 : exp_term[cand] + mant_term[cand];
    end
  end

  // ---------------------------------------------------------------------------
  // Retroreflectors and sources
  // ---------------------------------------------------------------------------
  logic [NUM_CANDS-1:0] retro;

  always_comb begin
    for (int cand = 0; cand < NUM_CANDS; cand++) begin
      retro[cand] = est_r.cands[cand].valid
                 && ((est_lambda_r[cand] >= est_thresh_r) || (cand == 0 && est_r.cands[cand].cap));
    end
  end

  logic                                         pick_valid_r;
  ghost_pixel_t                                 pick_r;
  logic         [GHOST_RATIO_W-1:0]             pick_ratio_r;
  logic         [GHOST_SOURCES-1:0][PHOTON_W-1:0] pick_lambda_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= est_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ghost_pixel_t                     pixel;
    logic [PHOTON_W-1:0]              lambda [GHOST_SOURCES];
    int                               found;

    pixel              = '0;
    pixel.info.lpix    = est_r.lpix;
    pixel.info.bank    = est_bank_r;
    pixel.info.parity  = est_r.parity;
    pixel.info.ambient = est_r.ambient;
    pixel.info.denom   = est_r.denom;
    pixel.info.reject  = est_r.reject;
    pixel.info.oow     = est_r.oow;
    pixel.info.flags   = est_r.flags;
    for (int cand = 0; cand < NUM_CANDS; cand++) begin
      pixel.cands[cand].valid  = est_r.cands[cand].valid;
      pixel.cands[cand].bin    = est_r.cands[cand].bin;
      pixel.cands[cand].lambda = est_lambda_r[cand];
      pixel.cands[cand].retro  = retro[cand];
      pixel.cands[cand].open   = est_r.cands[cand].valid && !retro[cand] && !est_r.cands[cand].cap;
    end

    // first two retroreflectors in list order
    found = 0;
    for (int source = 0; source < GHOST_SOURCES; source++) begin
      lambda[source] = '0;
    end
    for (int cand = 0; cand < NUM_CANDS; cand++) begin
      if (retro[cand] && found < GHOST_SOURCES) begin
        pixel.sources[found].valid = 1'b1;
        pixel.sources[found].bin   = est_r.cands[cand].bin;
        lambda[found]              = est_lambda_r[cand];
        found++;
      end
    end

    pick_r       <= pixel;
    pick_ratio_r <= est_ratio_r;
    for (int source = 0; source < GHOST_SOURCES; source++) begin
      pick_lambda_r[source] <= lambda[source];
    end
  end

  // ---------------------------------------------------------------------------
  // Scaled source estimates
  // ---------------------------------------------------------------------------
  logic         out_valid_r;
  ghost_pixel_t out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= pick_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= pick_r;
    for (int source = 0; source < GHOST_SOURCES; source++) begin
      out_r.sources[source].scaled <= SCALED_W'(pick_lambda_r[source]) * SCALED_W'(pick_ratio_r);
    end
  end

  assign o_valid = out_valid_r;
  assign o_pixel = out_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_lambda_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid_r |-> pick_lambda_r[0] <= PHOTON_W'(2838) && pick_lambda_r[1] <= PHOTON_W'(2838));
  a_source_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid_r |-> pick_r.sources[0].valid || !pick_r.sources[1].valid);
`endif

endmodule
