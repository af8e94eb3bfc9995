// =============================================================================
// mlh_ghost_decide.sv : ghost compare network for one pixel a cycle
// =============================================================================

module mlh_ghost_decide
  import mlh_pkg::*;
  import mlh_ghost_pkg::*;
#(
    parameter int SLOT_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                             i_valid,
    input logic                                             i_next,     // sources of the next group
    input logic                                             i_final,    // last compares of the pixel
    input logic          [SLOT_W-1:0]                       i_slot,
    input ghost_info_t                                      i_info,
    input ghost_cand_t   [NUM_CANDS-1:0]                    i_cands,
    input logic          [NUM_CANDS-1:0]                    i_ghosts,   // found by earlier compares
    input ghost_source_t [2*NUM_BANKS-1:0][GHOST_SOURCES-1:0] i_sources,
    input logic          [GHOST_SPAN_W-1:0]                 i_span,
    input logic          [GHOST_TOL_W-1:0]                  i_tol,

    output logic                 o_mark_valid,
    output logic [   SLOT_W-1:0] o_mark_slot,
    output logic [   BANK_W-1:0] o_mark_bank,
    output logic [NUM_CANDS-1:0] o_mark,

    output logic         o_valid,
    output zoom_result_t o_result
);

  localparam int POSITIONS = 2 * NUM_BANKS;
  localparam int DIST_W = 5;
  localparam int DIFF_W = BIN_IDX_W + 1;

  // ---------------------------------------------------------------------------
  // Issue register
  // ---------------------------------------------------------------------------
  logic                                                 in_valid_r;
  logic                                                 in_next_r;
  logic                                                 in_final_r;
  logic          [SLOT_W-1:0]                           in_slot_r;
  ghost_info_t                                          in_info_r;
  ghost_cand_t   [NUM_CANDS-1:0]                        in_cands_r;
  logic          [NUM_CANDS-1:0]                        in_ghosts_r;
  ghost_source_t [POSITIONS-1:0][GHOST_SOURCES-1:0]     in_sources_r;
  logic          [GHOST_SPAN_W-1:0]                     in_span_r;
  logic          [GHOST_TOL_W-1:0]                      in_tol_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_next_r    <= i_next;
    in_final_r   <= i_final;
    in_slot_r    <= i_slot;
    in_info_r    <= i_info;
    in_cands_r   <= i_cands;
    in_ghosts_r  <= i_ghosts;
    in_sources_r <= i_sources;
    in_span_r    <= i_span;
    in_tol_r     <= i_tol;
  end

  // ---------------------------------------------------------------------------
  // Pixel distance of each source position
  // ---------------------------------------------------------------------------
  // Positions 0 to 7 hold the previous group (or the next one), positions 8
  // to 15 the pixel's own group.
  logic [POSITIONS-1:0] near;

  always_comb begin
    logic [DIST_W-1:0] distance;
    for (int pos = 0; pos < POSITIONS; pos++) begin
      if (pos < NUM_BANKS) begin
        if (in_next_r) begin
          distance = DIST_W'(NUM_BANKS + pos) - DIST_W'(in_info_r.bank);
        end else begin
          distance = DIST_W'(NUM_BANKS) + DIST_W'(in_info_r.bank) - DIST_W'(pos);
        end
      end else if (DIST_W'(pos - NUM_BANKS) > DIST_W'(in_info_r.bank)) begin
        distance = DIST_W'(pos - NUM_BANKS) - DIST_W'(in_info_r.bank);
      end else begin
        distance = DIST_W'(in_info_r.bank) - DIST_W'(pos - NUM_BANKS);
      end
      near[pos] = (distance != '0) && (distance <= DIST_W'(in_span_r));
    end
  end

  // ---------------------------------------------------------------------------
  // Compares
  // ---------------------------------------------------------------------------
  logic [NUM_CANDS-1:0] hit;

  always_comb begin
    logic signed [DIFF_W-1:0]   diff;
    logic        [SCALED_W-1:0] scaled_cand;
    for (int cand = 0; cand < NUM_CANDS; cand++) begin
      hit[cand]   = 1'b0;
      scaled_cand = {in_cands_r[cand].lambda, GHOST_RATIO_W'(0)};
      for (int pos = 0; pos < POSITIONS; pos++) begin
        for (int source = 0; source < GHOST_SOURCES; source++) begin
          diff = $signed({1'b0, in_cands_r[cand].bin})
               - $signed({1'b0, in_sources_r[pos][source].bin});
          if (in_cands_r[cand].open && in_sources_r[pos][source].valid && near[pos]
              && diff <= $signed(DIFF_W'(in_tol_r)) && diff >= -$signed(DIFF_W'(in_tol_r))
              && scaled_cand <= in_sources_r[pos][source].scaled) begin
            hit[cand] = 1'b1;
          end
        end
      end
    end
  end

  logic                         cmp_valid_r;
  logic                         cmp_final_r;
  logic         [SLOT_W-1:0]    cmp_slot_r;
  ghost_info_t                  cmp_info_r;
  ghost_cand_t  [NUM_CANDS-1:0] cmp_cands_r;
  logic         [NUM_CANDS-1:0] cmp_ghosts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cmp_final_r  <= in_final_r;
    cmp_slot_r   <= in_slot_r;
    cmp_info_r   <= in_info_r;
    cmp_cands_r  <= in_cands_r;
    cmp_ghosts_r <= hit | (in_next_r ? in_ghosts_r : '0);
  end

  // ---------------------------------------------------------------------------
  // Non-ghost list and ghost count
  // ---------------------------------------------------------------------------
  zoom_result_t result;

  always_comb begin
    logic [GHOST_CNT_W-1:0] kept;
    result         = '0;
    result.lpix    = cmp_info_r.lpix;
    result.bank    = cmp_info_r.bank;
    result.parity  = cmp_info_r.parity;
    result.ambient = cmp_info_r.ambient;
    result.denom   = cmp_info_r.denom;
    result.reject  = cmp_info_r.reject;
    result.oow     = cmp_info_r.oow;
    result.flags   = cmp_info_r.flags;
    result.ghosts  = GHOST_CNT_W'($countones(cmp_ghosts_r));
    kept           = '0;
    for (int cand = 0; cand < NUM_CANDS; cand++) begin
      for (int win = 0; win < MAX_WINDOWS; win++) begin
        if (!cmp_ghosts_r[cand] && kept == GHOST_CNT_W'(win)) begin
          result.cands[win].valid = cmp_cands_r[cand].valid;
          result.cands[win].bin   = cmp_cands_r[cand].bin;
          result.cands[win].retro = cmp_cands_r[cand].retro;
        end
      end
      kept = kept + GHOST_CNT_W'(!cmp_ghosts_r[cand]);
    end
  end

  logic         out_valid_r;
  zoom_result_t out_r;
  logic         mark_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      mark_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= cmp_valid_r && cmp_final_r;
      mark_valid_r <= cmp_valid_r && !cmp_final_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r       <= result;
    o_mark_slot <= cmp_slot_r;
    o_mark_bank <= cmp_info_r.bank;
    o_mark      <= cmp_ghosts_r;
  end

  assign o_valid      = out_valid_r;
  assign o_result     = out_r;
  assign o_mark_valid = mark_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // a ghost is a valid candidate that is neither a retroreflector nor capped
  logic [NUM_CANDS-1:0] cmp_open;

  always_comb begin
    for (int cand = 0; cand < NUM_CANDS; cand++) begin
      cmp_open[cand] = cmp_cands_r[cand].open;
    end
  end

  a_ghost_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmp_valid_r |-> (cmp_ghosts_r & ~cmp_open) == '0);
  a_span_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r |-> 32'(in_span_r) <= GHOST_SPAN_MAX);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid_r |-> 32'(out_r.ghosts) <= NUM_CANDS);
`endif

endmodule
