// =============================================================================
// mlh_coinc_fv.sv : marker bookkeeping proof harness
// =============================================================================

module mlh_coinc_fv
  import mlh_pkg::*;
  import mlh_coinc_pkg::*;
#(
    parameter  int NUM_PORTS    = 2,
    parameter  int PORT         = 0,
    parameter  int PIX_PER_PORT = 4,
    parameter  int DEPTH        = 4,
    localparam int LOCAL_W      = $clog2(PIX_PER_PORT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // settings
    input logic [             1:0]                                i_coinc_en,
    input logic [             1:0][               1:0]            i_coinc_min,
    input logic [             1:0][COINC_WINDOW_W-1:0]            i_coinc_window,
    input logic [             1:0][  PIX_PER_PORT-1:0][CAL_W-1:0] i_cal,
    input logic [COINC_HOLD_W-1:0]                                i_hold,

    // admission, retire and pass start
    input logic                i_valid,
    input cevent_t             i_event,
    input logic                i_usable,
    input logic                i_deliver,
    input logic                i_retire,
    input logic    [TAG_W-1:0] i_retire_tag,
    input logic                i_retire_half,
    input logic                i_pass_start,
    input logic                i_pass_half,

    // port FIFO and adjacent markers
    input logic         i_fifo_full,
    input coinc_probe_t i_probe_lower,
    input coinc_probe_t i_probe_upper,
    input logic         i_hit_lower,
    input logic         i_hit_upper,

    output logic                                                  o_push,
    output bevent_t                                               o_push_event,
    output coinc_probe_t                                          o_probe_lower,
    output coinc_probe_t                                          o_probe_upper,
    output logic                                                  o_hit_lower,
    output logic                                                  o_hit_upper,
    output logic         [1:0][PIX_PER_PORT-1:0][PIX_TOTAL_W-1:0] o_reject,
    output logic         [1:0][REJECT_DEC_W-1:0]                  o_reject_dec,
    output logic                                                  o_overrun,
    output bevent_t                                               o_overrun_event
);

  mlh_coinc #(
      .PORT        (PORT),
      .NUM_PORTS   (NUM_PORTS),
      .PIX_PER_PORT(PIX_PER_PORT),
      .DEPTH       (DEPTH)
  ) u_coinc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_coinc_en     (i_coinc_en),
      .i_coinc_min    (i_coinc_min),
      .i_coinc_window (i_coinc_window),
      .i_cal          (i_cal),
      .i_hold         (i_hold),
      .i_valid        (i_valid),
      .i_event        (i_event),
      .i_usable       (i_usable),
      .i_deliver      (i_deliver),
      .i_retire       (i_retire),
      .i_retire_tag   (i_retire_tag),
      .i_retire_half  (i_retire_half),
      .i_pass_start   (i_pass_start),
      .i_pass_half    (i_pass_half),
      .o_push         (o_push),
      .o_push_event   (o_push_event),
      .i_fifo_full    (i_fifo_full),
      .o_probe_lower  (o_probe_lower),
      .o_probe_upper  (o_probe_upper),
      .i_probe_lower  (i_probe_lower),
      .i_probe_upper  (i_probe_upper),
      .o_hit_lower    (o_hit_lower),
      .o_hit_upper    (o_hit_upper),
      .i_hit_lower    (i_hit_lower),
      .i_hit_upper    (i_hit_upper),
      .o_reject       (o_reject),
      .o_reject_dec   (o_reject_dec),
      .o_overrun      (o_overrun),
      .o_overrun_event(o_overrun_event)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset is held in the first cycle only. The filter enables keep their
  // value from reset on, the strongest form of the rule that an enable never
  // falls under an owed event. Every other input is free.
  logic       past_valid_r = 1'b0;
  logic [1:0] coinc_en_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    coinc_en_r   <= i_coinc_en;
  end

  always_comb begin
    if (!past_valid_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
      assume (i_coinc_en == coinc_en_r);
    end
  end

endmodule
