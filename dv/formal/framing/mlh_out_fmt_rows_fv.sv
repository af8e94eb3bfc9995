// =============================================================================
// mlh_out_fmt_rows_fv.sv : framing checker with narrow payloads, for the proof
// =============================================================================

module mlh_out_fmt_rows_fv
  import mlh_pkg::*;
#(
  parameter int         NUM_PIXELS  = 2,
  parameter int         NUM_ECHOES  = 2,
  parameter int         NUM_ERR_SRC = 2,
  parameter logic [3:0] CHECKS      = 4'b1111
) (
  input logic i_clk,
  input logic i_rst_n,

  // pass ends, two row bits and two shot bits
  input logic            i_pass_end,
  input logic      [1:0] i_row,
  input pass_ctx_t       i_ctx,
  input logic      [1:0] i_shots,
  input logic      [1:0] i_totals_beat,
  input logic      [1:0] i_ghost_en,

  // range items, two payload bits a field
  input logic                          i_valid,
  input logic [$clog2(NUM_PIXELS)-1:0] i_pixel,
  input logic                          i_pix_last,
  input logic                          i_found,
  input logic [                   1:0] i_echo,
  input logic                          i_ambient,
  input logic [                   1:0] i_flags,
  input logic                          i_totals,
  input logic                          i_retro,
  input logic                          i_ghosts,

  // error events, parity and two payload bits
  input logic [NUM_ERR_SRC-1:0]      i_err_valid,
  input logic [NUM_ERR_SRC-1:0]      i_err_parity,
  input logic [NUM_ERR_SRC-1:0][1:0] i_err_info,
  input logic [            1:0]      i_err_lost,

  input logic i_tready,

  // watch selection
  input logic                           i_watch,
  input logic                           i_err_watch,
  input logic [$clog2(NUM_ERR_SRC)-1:0] i_err_watch_src
);

  // ===========================================================================
  // Narrow inputs
  // ===========================================================================
  // Payload bits that the formatter only copies are held at zero, which keeps
  // the proof small. Every control field stays free. The ghost settings are
  // all ones, so a header without ghost rejection shows that they are masked,
  // and the ghost count takes 0 or 8.
  row_cfg_t   [            1:0]                 row_cfg;
  pass_info_t                                   pass_end_info;
  range_out_t                                   item;
  err_event_t [NUM_ERR_SRC-1:0]                 err;
  logic       [            1:0][ERR_LOST_W-1:0] err_lost;

  always_comb begin
    row_cfg           = '0;
    row_cfg[0].totals_beat = i_totals_beat[0];
    row_cfg[1].totals_beat = i_totals_beat[1];
    for (int parity = 0; parity < 2; parity++) begin
      row_cfg[parity].ghost_en     = i_ghost_en[parity];
      row_cfg[parity].ghost_span   = '1;
      row_cfg[parity].ghost_tol    = '1;
      row_cfg[parity].ghost_ratio  = '1;
      row_cfg[parity].ghost_thresh = '1;
    end
    pass_end_info     = '0;
    pass_end_info.row         = 16'(i_row);
    pass_end_info.ctx         = i_ctx;
    pass_end_info.valid_shots = SHOTS_W'(i_shots);
    item              = '0;
    item.pixel        = PIXEL_W'(i_pixel);
    item.pix_last     = i_pix_last;
    item.found        = i_found;
    item.echo         = ECHO_REC_W'(i_echo);
    item.ambient      = AMBIENT_W'(i_ambient);
    item.flags        = pix_flags_t'(i_flags);
    item.totals       = pix_totals_t'(i_totals);
    item.retro        = i_retro;
    item.ghosts       = {i_ghosts, 3'b000};
    for (int parity = 0; parity < 2; parity++) begin
      err_lost[parity] = ERR_LOST_W'(i_err_lost[parity]);
    end
    for (int src = 0; src < NUM_ERR_SRC; src++) begin
      err[src]        = '0;
      err[src].source = ERR_SRC_ROUTER;
      err[src].code   = 8'(src);
      err[src].parity = i_err_parity[src];
      err[src].info   = 32'(i_err_info[src]);
    end
  end

  // ===========================================================================
  // Checker
  // ===========================================================================
  logic              ready;
  logic              tvalid;
  logic [AXIS_W-1:0] tdata;
  logic              tlast;
  logic              row_closed;
  logic              row_closed_parity;
  logic [      15:0] packets;
  logic [      15:0] records_checked;
  logic [      15:0] errors_checked;

  mlh_out_fmt_fv #(
    .NUM_PIXELS (NUM_PIXELS),
    .NUM_ECHOES (NUM_ECHOES),
    .NUM_ERR_SRC(NUM_ERR_SRC),
    .CHECKS     (CHECKS)
  ) u_checker (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_stats_clear      (1'b0),
    .i_row_cfg          (row_cfg),
    .i_pass_end         (i_pass_end),
    .i_pass_end_info    (pass_end_info),
    .i_valid            (i_valid),
    .i_echo             (item),
    .i_err_valid        (i_err_valid),
    .i_err              (err),
    .i_err_lost         (err_lost),
    .i_tready           (i_tready),
    .i_watch            (i_watch),
    .i_err_watch        (i_err_watch),
    .i_err_watch_src    (i_err_watch_src),
    .o_ready            (ready),
    .o_tvalid           (tvalid),
    .o_tdata            (tdata),
    .o_tlast            (tlast),
    .o_row_closed       (row_closed),
    .o_row_closed_parity(row_closed_parity),
    .o_packets          (packets),
    .o_records_checked  (records_checked),
    .o_errors_checked   (errors_checked)
  );

endmodule
