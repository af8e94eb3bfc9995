// =============================================================================
// mlh_time_corr.sv : port-side shot lookup and time correction
// =============================================================================

module mlh_time_corr
  import mlh_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // received event
  input logic                       i_valid,
  input event_t                     i_event,
  input shot_entry_t [NUM_TAGS-1:0] i_shot_table,

  // corrected event
  output logic    o_valid,
  output cevent_t o_event,
  output logic    o_inflight_inc,
  output logic    o_inflight_half,

  // refused events
  output logic             o_early,
  output logic [TAG_W-1:0] o_early_tag,
  output logic             o_late,
  output logic             o_invalid
);

  localparam int SUM_W = STAMP_W + 1;

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  shot_entry_t entry;
  logic        forward;
  logic        late;
  logic        refused;
  logic        early;

  assign entry       = i_shot_table[i_event.tag];
  assign late        = i_valid && !entry.live;
  assign refused     = i_valid && entry.live && entry.invalid;
  assign early       = i_valid && entry.live && !entry.invalid && !entry.ref_seen;
  assign forward     = i_valid && entry.live && !entry.invalid && entry.ref_seen;

  assign o_early     = early;
  assign o_early_tag = i_event.tag;

  // ---------------------------------------------------------------------------
  // Stage 1, offset sum
  // ---------------------------------------------------------------------------
  logic                  fwd_r;
  logic                  late_r;
  logic                  invalid_r;
  event_t                event_r;
  pass_ctx_t             ctx_r;
  logic      [SUM_W-1:0] offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_r     <= 1'b0;
      late_r    <= 1'b0;
      invalid_r <= 1'b0;
    end else begin
      fwd_r     <= forward;
      late_r    <= late;
      invalid_r <= refused || early;
    end
  end

  always_ff @(posedge i_clk) begin
    if (forward) begin
      event_r  <= i_event;
      ctx_r    <= entry.ctx;
      offset_r <= SUM_W'(entry.dither) + SUM_W'(entry.ref_time);
    end
  end

  assign o_late    = late_r;
  assign o_invalid = invalid_r;

  // ---------------------------------------------------------------------------
  // Stage 2, corrected time
  // ---------------------------------------------------------------------------
  logic    valid_r;
  cevent_t cevent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= fwd_r;
  end

  always_ff @(posedge i_clk) begin
    if (fwd_r) begin
      cevent_r.pixel <= event_r.pixel;
      cevent_r.ctime <= $signed({2'b00, event_r.stamp}) - $signed({1'b0, offset_r});
      cevent_r.tot   <= event_r.tot;
      cevent_r.tag   <= event_r.tag;
      cevent_r.first <= event_r.first;
      cevent_r.ctx   <= ctx_r;
    end
  end

  assign o_valid         = valid_r;
  assign o_event         = cevent_r;
  assign o_inflight_inc  = valid_r;
  assign o_inflight_half = cevent_r.ctx.half;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot(
      {late, refused, early, forward}
  ));
`endif

endmodule
