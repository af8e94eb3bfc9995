// =============================================================================
// mlh_admit.sv : per-port pixel-shot admission and discard state
// =============================================================================

module mlh_admit
  import mlh_pkg::*;
#(
    parameter  int PORT         = 0,
    parameter  int PIX_PER_PORT = 16,
    parameter  int LEVEL_W      = 7,
    localparam int LOCAL_W      = $clog2(PIX_PER_PORT),
    localparam int COUNT_W      = $clog2(PIX_PER_PORT + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // configuration and shot state
    input logic [         1:0][5:0] i_threshold,
    input logic [NUM_TAGS-1:0]      i_tag_live,
    input logic [NUM_TAGS-1:0]      i_tag_half,
    input logic [NUM_TAGS-1:0]      i_tag_parity,
    input logic [         1:0]      i_link_halves,
    input logic [         1:0]      i_coinc_en,
    input logic [         1:0]      i_half_filtered,

    // corrected events
    input logic                                 i_valid,
    input cevent_t                              i_event,
    input logic    [NUM_BANKS-1:0][LEVEL_W-1:0] i_queue_level,

    // link state
    input logic               i_port_down,
    input logic               i_link_err,
    input logic [PIXEL_W-1:0] i_link_err_pixel,

    // link state of the adjacent ports
    input logic               i_port_down_lower,
    input logic               i_port_down_upper,
    input logic               i_link_err_lower,
    input logic [PIXEL_W-1:0] i_link_err_lower_pixel,
    input logic               i_link_err_upper,
    input logic [PIXEL_W-1:0] i_link_err_upper_pixel,

    // shot retire and pass start
    input logic             i_retire,
    input logic [TAG_W-1:0] i_retire_tag,
    input logic             i_retire_valid_shot,
    input logic             i_retire_half,
    input logic             i_pass_start,
    input logic             i_pass_half,

    // outcome to the coincidence marker, and its lost events
    output logic    o_usable,
    output logic    o_deliver,
    input  logic    i_fifo_full,
    input  logic    i_coinc_overrun,
    input  bevent_t i_coinc_overrun_event,

    // per-half pixel state
    output logic [1:0][PIX_PER_PORT-1:0][DISCARD_W-1:0] o_discards,
    output logic [1:0][PIX_PER_PORT-1:0]                o_pix_overrun,
    output logic [1:0][PIX_PER_PORT-1:0]                o_pix_link,

    // in-flight decrements, statistics and errors
    output logic                     o_dec_discard,
    output logic                     o_dec_discard_half,
    output logic                     o_dec_overrun,
    output logic                     o_dec_overrun_half,
    output logic                     o_orphan,
    output logic                     o_overrun,
    output logic                     o_down_shot,
    output logic       [COUNT_W-1:0] o_discard_count,
    output logic       [        1:0] o_err_pending,
    output err_event_t [        1:0] o_err,
    input  logic       [        1:0] i_err_taken
);

  // ---------------------------------------------------------------------------
  // Pixel-shot states
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PS_IDLE   = 2'b00,
    PS_OPEN   = 2'b01,
    PS_REJECT = 2'b10,
    PS_LOST   = 2'b11
  } ps_state_e;

  localparam logic [7:0] ERR_CODE_OVERRUN = 8'h01;
  localparam logic [DISCARD_W-1:0] DISCARD_MAX = '1;
  localparam int LAST_LOCAL = PIX_PER_PORT - 1;
  localparam int BASE = PORT * PIX_PER_PORT;

  ps_state_e [PIX_PER_PORT-1:0][NUM_TAGS-1:0] state_r;
  ps_state_e [PIX_PER_PORT-1:0][NUM_TAGS-1:0] state_nxt;
  logic      [    NUM_TAGS-1:0]               down_seen_r;

  // ---------------------------------------------------------------------------
  // Tag usability and port-down marking
  // ---------------------------------------------------------------------------
  // A retiring tag is not usable in its retire cycle, so its state is final
  // when the retire reads it.
  logic      [    NUM_TAGS-1:0]               tag_usable;
  logic      [    NUM_TAGS-1:0]               tag_down;
  logic      [             1:0]               down_half;

  always_comb begin
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      tag_usable[tag] = i_tag_live[tag] && !(i_retire && (i_retire_tag == TAG_W'(tag)));
      tag_down[tag]   = i_port_down && tag_usable[tag];
    end
    for (int half = 0; half < 2; half++) begin
      down_half[half] = |(tag_down & ~(i_tag_half ^{NUM_TAGS{half[0]}}));
    end
  end

  // ---------------------------------------------------------------------------
  // Adjacent port down in a filtered row
  // ---------------------------------------------------------------------------
  // The boundary pixel loses its partners on that side, so its pixel-shot is
  // marked as if its own port were down.
  logic [    NUM_TAGS-1:0]               tag_filtered;
  logic [    NUM_TAGS-1:0]               lower_down;
  logic [    NUM_TAGS-1:0]               upper_down;
  logic [             1:0]               lower_down_half;
  logic [             1:0]               upper_down_half;
  logic [PIX_PER_PORT-1:0][NUM_TAGS-1:0] pix_down;

  always_comb begin
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      tag_filtered[tag] = i_coinc_en[i_tag_parity[tag]];
      lower_down[tag]   = i_port_down_lower && tag_usable[tag] && tag_filtered[tag];
      upper_down[tag]   = i_port_down_upper && tag_usable[tag] && tag_filtered[tag];
    end
    for (int half = 0; half < 2; half++) begin
      lower_down_half[half] = |(lower_down & ~(i_tag_half ^{NUM_TAGS{half[0]}}));
      upper_down_half[half] = |(upper_down & ~(i_tag_half ^{NUM_TAGS{half[0]}}));
    end
    for (int pix = 0; pix < PIX_PER_PORT; pix++) begin
      pix_down[pix] = tag_down;
      if (pix == 0) begin
        pix_down[pix] = pix_down[pix] | lower_down;
      end
      if (pix == LAST_LOCAL) begin
        pix_down[pix] = pix_down[pix] | upper_down;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event classification
  // ---------------------------------------------------------------------------
  logic      [LOCAL_W-1:0] ev_local;
  logic      [ BANK_W-1:0] ev_bank;
  logic                    ev_in_port;
  logic                    ev_usable;
  ps_state_e               ev_state;
  logic                    ev_below;
  logic                    ev_deliver;
  logic                    ev_orphan;
  ps_state_e               ev_state_nxt;
  logic                    overrun;

  assign ev_local   = i_event.pixel[LOCAL_W-1:0];
  assign ev_bank    = i_event.pixel[BANK_W-1:0];
  assign ev_in_port = (32'(i_event.pixel) >> LOCAL_W) == 32'(PORT);
  assign ev_usable  = ev_in_port && tag_usable[i_event.tag];
  assign ev_below   = 32'(i_queue_level[ev_bank]) < 32'(i_threshold[i_event.ctx.parity]);

  always_comb begin
    ev_state = state_r[ev_local][i_event.tag];
    if (pix_down[ev_local][i_event.tag] && !ev_state[1]) begin
      ev_state = PS_LOST;
    end

    ev_deliver   = 1'b0;
    ev_orphan    = 1'b0;
    ev_state_nxt = ev_state;
    if (!ev_usable) begin
      ev_orphan = 1'b1;
    end else begin
      case (ev_state)
        PS_OPEN:   ev_deliver = 1'b1;
        PS_IDLE: begin
          if (!i_event.first) begin
            ev_orphan    = 1'b1;
            ev_state_nxt = PS_LOST;
          end else if (ev_below) begin
            ev_deliver   = 1'b1;
            ev_state_nxt = PS_OPEN;
          end else begin
            ev_state_nxt = PS_REJECT;
          end
        end
        PS_REJECT: ev_deliver = 1'b0;
        default:   ev_orphan = 1'b1;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Port overrun, own events and events lost in the marker
  // ---------------------------------------------------------------------------
  // Filtered events wait in the marker and never meet a full port FIFO here.
  // A marker loss that meets an overrun of this cycle's event is held one
  // cycle, which is enough because a port presents one event every two.
  logic    ev_filtered;
  logic    event_overrun;
  logic    held_r;
  bevent_t held_event_r;
  logic    held_take;
  logic    marker_take;
  bevent_t lost_event;

  assign ev_filtered   = i_coinc_en[i_event.ctx.parity];
  assign event_overrun = i_valid && ev_deliver && !ev_filtered && i_fifo_full;
  assign held_take     = held_r && !event_overrun;
  assign marker_take   = i_coinc_overrun && !event_overrun && !held_r;
  assign overrun       = event_overrun || held_take || marker_take;

  always_comb begin
    if (event_overrun) begin
      lost_event.pixel = i_event.pixel;
      lost_event.ctime = i_event.ctime;
      lost_event.tot   = i_event.tot;
      lost_event.ctx   = i_event.ctx;
    end else if (held_r) begin
      lost_event = held_event_r;
    end else begin
      lost_event = i_coinc_overrun_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= (held_r && event_overrun) || (i_coinc_overrun && !marker_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_coinc_overrun && !marker_take && !(held_r && event_overrun)) begin
      held_event_r <= i_coinc_overrun_event;
    end
  end

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int pix = 0; pix < PIX_PER_PORT; pix++) begin
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        state_nxt[pix][tag] = state_r[pix][tag];
        if (pix_down[pix][tag] && !state_r[pix][tag][1]) begin
          state_nxt[pix][tag] = PS_LOST;
        end
        if (i_valid && ev_usable && (ev_local == LOCAL_W'(pix))
            && (i_event.tag == TAG_W'(tag))) begin
          state_nxt[pix][tag] = ev_state_nxt;
        end
        if (i_retire && (i_retire_tag == TAG_W'(tag))) begin
          state_nxt[pix][tag] = PS_IDLE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int pix = 0; pix < PIX_PER_PORT; pix++) begin
        for (int tag = 0; tag < NUM_TAGS; tag++) begin
          state_r[pix][tag] <= PS_IDLE;
        end
      end
      down_seen_r <= '0;
    end else begin
      state_r <= state_nxt;
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (i_retire && (i_retire_tag == TAG_W'(tag))) begin
          down_seen_r[tag] <= 1'b0;
        end else if (tag_down[tag]) begin
          down_seen_r[tag] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Discard counts at retire
  // ---------------------------------------------------------------------------
  logic [PIX_PER_PORT-1:0]                                  retire_inc;
  logic [             1:0]                                  half_clear;
  logic [             1:0][PIX_PER_PORT-1:0][DISCARD_W-1:0] discards_r;
  logic [     COUNT_W-1:0]                                  discard_sum;

  always_comb begin
    discard_sum = '0;
    for (int pix = 0; pix < PIX_PER_PORT; pix++) begin
      retire_inc[pix] = i_retire && i_retire_valid_shot && state_r[pix][i_retire_tag][1];
      discard_sum     = discard_sum + COUNT_W'(retire_inc[pix]);
    end
    for (int half = 0; half < 2; half++) begin
      half_clear[half] = i_pass_start && (i_pass_half == half[0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discards_r <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        for (int pix = 0; pix < PIX_PER_PORT; pix++) begin
          if (retire_inc[pix] && (i_retire_half == half[0])) begin
            if (half_clear[half]) begin
              discards_r[half][pix] <= DISCARD_W'(1);
            end else if (discards_r[half][pix] != DISCARD_MAX) begin
              discards_r[half][pix] <= discards_r[half][pix] + 1'b1;
            end
          end else if (half_clear[half]) begin
            discards_r[half][pix] <= '0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Overrun and link flags
  // ---------------------------------------------------------------------------
  logic [             1:0][PIX_PER_PORT-1:0] overrun_r;
  logic [             1:0][PIX_PER_PORT-1:0] link_r;
  logic                                      link_in_port;
  logic [PIX_PER_PORT-1:0]                   link_pix;
  logic [PIX_PER_PORT-1:0]                   link_beside;

  assign link_in_port = (32'(i_link_err_pixel) >> LOCAL_W) == 32'(PORT);

  // A link error also flags the neighbors of its pixel in halves of a
  // filtered row, across the port boundary too.
  always_comb begin
    for (int pix = 0; pix < PIX_PER_PORT; pix++) begin
      link_pix[pix] = i_link_err && link_in_port
                      && (i_link_err_pixel[LOCAL_W-1:0] == LOCAL_W'(pix));
    end
    link_beside = (link_pix << 1) | (link_pix >> 1);
    if (i_link_err_lower && (32'(i_link_err_lower_pixel) == 32'(BASE - 1))) begin
      link_beside[0] = 1'b1;
    end
    if (i_link_err_upper && (32'(i_link_err_upper_pixel) == 32'(BASE + PIX_PER_PORT))) begin
      link_beside[LAST_LOCAL] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_r <= '0;
      link_r    <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        for (int pix = 0; pix < PIX_PER_PORT; pix++) begin
          overrun_r[half][pix] <= (overrun_r[half][pix] && !half_clear[half])
                                  || (overrun && (lost_event.pixel[LOCAL_W-1:0] == LOCAL_W'(pix))
                                      && (lost_event.ctx.half == half[0]));
          link_r[half][pix] <= (link_r[half][pix] && !half_clear[half])
                               || down_half[half]
                               || ((pix == 0) && lower_down_half[half])
                               || ((pix == LAST_LOCAL) && upper_down_half[half])
                               || (link_pix[pix] && i_link_halves[half])
                               || (link_beside[pix] && i_link_halves[half]
                                   && i_half_filtered[half]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outcome to the coincidence marker
  // ---------------------------------------------------------------------------
  assign o_usable  = ev_usable;
  assign o_deliver = i_valid && ev_deliver;

  // ---------------------------------------------------------------------------
  // Decrements and statistics pulses
  // ---------------------------------------------------------------------------
  logic dec_discard_r;
  logic dec_overrun_r;
  logic dec_half_r;
  logic dec_lost_half_r;
  logic orphan_r;
  logic down_shot_r;
  logic [COUNT_W-1:0] discard_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_discard_r   <= 1'b0;
      dec_overrun_r   <= 1'b0;
      dec_half_r      <= 1'b0;
      dec_lost_half_r <= 1'b0;
      orphan_r        <= 1'b0;
      down_shot_r     <= 1'b0;
      discard_count_r <= '0;
    end else begin
      dec_discard_r   <= i_valid && !ev_deliver;
      dec_overrun_r   <= overrun;
      dec_half_r      <= i_event.ctx.half;
      dec_lost_half_r <= lost_event.ctx.half;
      orphan_r        <= i_valid && ev_orphan;
      down_shot_r     <= i_retire && i_retire_valid_shot && down_seen_r[i_retire_tag];
      discard_count_r <= discard_sum;
    end
  end

  assign o_dec_discard      = dec_discard_r;
  assign o_dec_discard_half = dec_half_r;
  assign o_dec_overrun      = dec_overrun_r;
  assign o_dec_overrun_half = dec_lost_half_r;
  assign o_orphan           = orphan_r;
  assign o_overrun          = dec_overrun_r;
  assign o_down_shot        = down_shot_r;
  assign o_discard_count    = discard_count_r;
  assign o_discards         = discards_r;
  assign o_pix_overrun      = overrun_r;
  assign o_pix_link         = link_r;

  // ---------------------------------------------------------------------------
  // First overrun of each half, error events
  // ---------------------------------------------------------------------------
  logic       [1:0] overrun_seen_r;
  logic       [1:0] err_pending_r;
  err_event_t [1:0] err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_seen_r <= '0;
      err_pending_r  <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (overrun && (lost_event.ctx.half == half[0])) begin
          overrun_seen_r[half] <= 1'b1;
          if (!overrun_seen_r[half] || half_clear[half]) begin
            err_pending_r[half] <= 1'b1;
          end else if (i_err_taken[half]) begin
            err_pending_r[half] <= 1'b0;
          end
        end else begin
          if (half_clear[half]) begin
            overrun_seen_r[half] <= 1'b0;
          end
          if (i_err_taken[half]) begin
            err_pending_r[half] <= 1'b0;
          end
        end
      end
    end
  end

  // error event payload, not reset
  always_ff @(posedge i_clk) begin
    for (int half = 0; half < 2; half++) begin
      if (overrun && (lost_event.ctx.half == half[0])
          && (!overrun_seen_r[half] || half_clear[half])) begin
        err_r[half].source   <= ERR_SRC_ROUTER;
        err_r[half].code     <= ERR_CODE_OVERRUN;
        err_r[half].parity   <= lost_event.ctx.parity;
        err_r[half].pixel_ok <= 1'b1;
        err_r[half].pixel    <= lost_event.pixel;
        err_r[half].unit     <= 8'(PORT);
        err_r[half].info     <= {30'd0, lost_event.ctx.pass, lost_event.ctx.half};
      end
    end
  end

  assign o_err_pending = err_pending_r;
  assign o_err         = err_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_lost_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(held_r && event_overrun && i_coinc_overrun))
  else $error("marker loss dropped from the overrun accounting");
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(ev_deliver && ev_orphan))
  else $error("event both delivered and orphaned");
  a_retire_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |=> state_r[0][$past(
      i_retire_tag
  )] == PS_IDLE)
  else $error("retired tag left a pixel-shot state");
  // A reset released at a clock edge leaves the attempt of that edge enabled,
  // so the antecedent takes i_rst_n to keep the state from before reset out.
  a_open_not_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && (i_port_down && i_tag_live[0] && !(i_retire && i_retire_tag == '0))
    |=> state_r[0][0][1])
  else $error("port down left a pixel-shot undiscarded");
`endif

`ifndef SYNTHESIS
  `define MLH_ADMIT_INVARIANTS
`endif
`ifdef FORMAL
  `define MLH_ADMIT_INVARIANTS
`endif

`ifdef MLH_ADMIT_INVARIANTS
  // ===========================================================================
  // Invariants, also taken as induction hypotheses by the prover
  // ===========================================================================
  // A held marker loss is still in flight, so the filter enable of its parity
  // cannot have fallen.
  logic inv_held;

  assign inv_held = !held_r || i_coinc_en[held_event_r.ctx.parity];

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_inv_held : assert (inv_held);
    end
  end
`else
  a_inv_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_held)
  else $error("held marker loss of a parity whose filter is off");
`endif
  `undef MLH_ADMIT_INVARIANTS
`endif

endmodule
