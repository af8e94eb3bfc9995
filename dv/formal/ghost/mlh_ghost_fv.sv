// =============================================================================
// mlh_ghost_fv.sv : ghost stage with its checker, small build
// =============================================================================

module mlh_ghost_fv
  import mlh_pkg::*;
#(
    parameter  int NUM_PIXELS   = 16,
    parameter  int PIX_PER_BANK = NUM_PIXELS / NUM_BANKS,
    parameter  int GROUP_GAP    = 17,
    parameter  int REACH        = 0,
    parameter  int CHECKS       = 7,
    parameter  bit STEADY       = 1'b0,
    localparam int CODE_BIN_W   = 3,
    localparam int CODE_DATA_W  = 4
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  row_cfg_t     [            1:0]                 i_row_cfg,
    input  logic         [  NUM_BANKS-1:0]                 i_cand_valid,
    input  logic         [     LPIX_W-1:0]                 i_lpix,
    input  logic                                           i_parity,
    input  logic         [  NUM_CANDS-1:0]                 i_on,
    input  logic         [  NUM_CANDS-1:0][CODE_BIN_W-1:0] i_bin,
    input  logic         [  NUM_CANDS-1:0][           1:0] i_level,
    input  logic         [  NUM_CANDS-1:0]                 i_cap,
    input  logic         [CODE_DATA_W-1:0]                 i_data,
    input  logic                                           i_stats_clear,
    input  logic         [     LPIX_W-1:0]                 i_track_lpix,
    input  logic         [     BANK_W-1:0]                 i_track_bank,
    input  logic                                           i_track_parity,
    output logic         [  NUM_BANKS-1:0]                 o_cand_ready,
    output logic                                           o_valid,
    output zoom_result_t                                   o_result,
    output logic         [    STATS_W-1:0]                 o_stat_ghosts
);

  // ===========================================================================
  // Result in the slot
  // ===========================================================================
  // Only the lane in the slot can be taken, so one result a cycle is built
  // from a few free bits and shown on that lane, and the other lanes show
  // zero. Estimates come from four probabilities (none, low, high and full
  // scale) and bins from the lowest eight, which keeps the compare network of
  // the unrolled model small while sources, ghosts and the cap still occur.
  localparam logic [3:0][PROB_W-1:0] PROB_OF = {16'hFFFF, 16'hF000, 16'h4000, 16'h0000};

  coarse_result_t                 built;
  coarse_result_t [NUM_BANKS-1:0] cand;

  always_comb begin
    built        = '0;
    built.lpix   = i_lpix;
    built.parity = i_parity;
    for (int index = 0; index < NUM_CANDS; index++) begin
      built.cands[index].valid = i_on[index];
      built.cands[index].bin   = BIN_IDX_W'(i_bin[index]);
      built.cands[index].prob  = PROB_OF[i_level[index]];
      built.cands[index].cap   = i_cap[index];
    end
    built.ambient = CBIN_W'(i_data);
    built.denom   = SHOTS_W'(i_data);
    built.reject  = PIX_TOTAL_W'(i_data);
    built.oow     = PIX_TOTAL_W'(i_data);
    built.flags   = pix_flags_t'(i_data);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cand[bank] = o_cand_ready[bank] ? built : '0;
    end
  end

  // ===========================================================================
  // Stage and checker
  // ===========================================================================
  mlh_ghost #(
      .NUM_PIXELS  (NUM_PIXELS),
      .PIX_PER_BANK(PIX_PER_BANK)
  ) u_ghost (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_row_cfg    (i_row_cfg),
      .i_cand_valid (i_cand_valid),
      .i_cand       (cand),
      .o_cand_ready (o_cand_ready),
      .o_valid      (o_valid),
      .o_result     (o_result),
      .i_stats_clear(i_stats_clear),
      .o_stat_ghosts(o_stat_ghosts)
  );

  mlh_ghost_check #(
      .NUM_PIXELS  (NUM_PIXELS),
      .PIX_PER_BANK(PIX_PER_BANK),
      .GROUP_GAP   (GROUP_GAP),
      .TRACK_ALL   (1'b0),
      .REACH       (REACH),
      .CHECKS      (CHECKS)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_row_cfg     (i_row_cfg),
      .i_cand_valid  (i_cand_valid),
      .i_cand        (cand),
      .i_cand_ready  (o_cand_ready),
      .i_valid       (o_valid),
      .i_result      (o_result),
      .i_stats_clear (i_stats_clear),
      .i_stat_ghosts (o_stat_ghosts),
      .i_track_lpix  (i_track_lpix),
      .i_track_bank  (i_track_bank),
      .i_track_parity(i_track_parity),
      .o_taken       (),
      .o_bypassed    (),
      .o_decided     (),
      .o_lost        ()
  );

  // ===========================================================================
  // Row settings
  // ===========================================================================
`ifdef FORMAL
  // Only the ghost fields are free, the other settings stay zero. With
  // STEADY set, reset is held in the first cycle only and the settings keep
  // their first value, which leaves the solver fewer paths to a given depth.
  row_cfg_t [1:0] cfg_ghost;
  row_cfg_t [1:0] cfg_first_r;
  logic           started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) cfg_first_r <= i_row_cfg;
  end

  always_comb begin
    if (STEADY && started_r) begin
      assume (i_rst_n);
      assume (i_row_cfg == cfg_first_r);
    end
  end

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      cfg_ghost[parity]              = '0;
      cfg_ghost[parity].ghost_en     = i_row_cfg[parity].ghost_en;
      cfg_ghost[parity].ghost_thresh = i_row_cfg[parity].ghost_thresh;
      cfg_ghost[parity].ghost_ratio  = i_row_cfg[parity].ghost_ratio;
      cfg_ghost[parity].ghost_span   = i_row_cfg[parity].ghost_span;
      cfg_ghost[parity].ghost_tol    = i_row_cfg[parity].ghost_tol;
    end
    assume (i_row_cfg == cfg_ghost);
  end
`endif

endmodule
