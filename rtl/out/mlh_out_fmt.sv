// =============================================================================
// mlh_out_fmt.sv : row packet formatter on the AXI4-Stream
// =============================================================================

module mlh_out_fmt
  import mlh_pkg::*;
#(
  parameter int NUM_PIXELS  = 128,
  parameter int NUM_ECHOES  = 4,
  parameter int NUM_ERR_SRC = 12,
  parameter int ERR_DEPTH   = 16   // events a queue holds, a power of two
) (
  input logic           i_clk,
  input logic           i_rst_n,
  input row_cfg_t [1:0] i_row_cfg,
  input logic           i_stats_clear,

  // pass control
  input logic       i_pass_end,
  input pass_info_t i_pass_end_info,

  // range estimator items
  input  logic       i_valid,
  input  range_out_t i_echo,
  output logic       o_ready,

  // error events
  input logic       [NUM_ERR_SRC-1:0]                 i_err_valid,
  input err_event_t [NUM_ERR_SRC-1:0]                 i_err,
  input logic       [            1:0][ERR_LOST_W-1:0] i_err_lost,

  // AXI4-Stream
  output logic              o_tvalid,
  input  logic              i_tready,
  output logic [AXIS_W-1:0] o_tdata,
  output logic              o_tlast,

  output logic        o_row_closed,
  output logic        o_row_closed_parity,
  output logic [31:0] o_stat_err_dropped,
  output logic [31:0] o_stat_rows,
  output logic        o_irq_err_overflow
);

  localparam int ERR_LEVEL_W = $clog2(ERR_DEPTH + 1);
  localparam int ERR_NOW_W = $clog2(NUM_ERR_SRC + (1 << ERR_LOST_W));
  localparam int LOST_W = 16;
  localparam int COUNT_W = 3;
  localparam int SLOT_W = $clog2(NUM_BANKS);
  localparam int ROW_W = 16;
  localparam int PIX_BEATS_TWO = 2 * NUM_PIXELS;
  localparam int PIX_BEATS_THREE = 3 * NUM_PIXELS;

  localparam logic [MAX_WINDOWS-1:0] ECHO_SLOTS = MAX_WINDOWS'((1 << NUM_ECHOES) - 1);

  localparam logic [3:0] BEAT_HEADER = 4'hA;
  localparam logic [3:0] BEAT_ERROR = 4'hE;
  localparam logic [3:0] BEAT_TRAILER = 4'hF;

  typedef struct packed {
    logic [ROW_W-1:0]   row;
    logic               parity;
    logic [SHOTS_W-1:0] coarse_shots;
    logic [SHOTS_W-1:0] fine_shots;
  } row_info_t;

  typedef enum logic [2:0] {
    ST_HEADER,
    ST_PIX0,
    ST_PIX1,
    ST_PIX2,
    ST_LAST,
    ST_ERROR,
    ST_CLOSE
  } state_e;

  typedef enum logic [1:0] {
    SLOT_EMPTY,
    SLOT_OPEN,
    SLOT_DONE
  } slot_e;

  // ===========================================================================
  // Row queue
  // ===========================================================================
  logic      [1:0][SHOTS_W-1:0] coarse_shots_r;
  row_info_t                    row_push;
  row_info_t                    row_head;
  logic                         row_push_valid;
  logic                         row_pop;
  logic                         row_empty;
  logic                         row_full;
  logic      [1:0]              row_level_unused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coarse_shots_r <= '0;
    end else if (i_pass_end && (i_pass_end_info.ctx.pass == PASS_COARSE)) begin
      coarse_shots_r[i_pass_end_info.ctx.parity] <= i_pass_end_info.valid_shots;
    end
  end

  assign row_push_valid        = i_pass_end && (i_pass_end_info.ctx.pass == PASS_FINE);
  assign row_push.row          = i_pass_end_info.row;
  assign row_push.parity       = i_pass_end_info.ctx.parity;
  assign row_push.coarse_shots = coarse_shots_r[i_pass_end_info.ctx.parity];
  assign row_push.fine_shots   = i_pass_end_info.valid_shots;

  mlh_fifo #(
    .WIDTH($bits(row_info_t)),
    .DEPTH(2)
  ) u_row_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (row_push_valid),
    .i_data (row_push),
    .o_full (row_full),
    .i_pop  (row_pop),
    .o_data (row_head),
    .o_empty(row_empty),
    .o_level(row_level_unused)
  );

  // ===========================================================================
  // Input buffer
  // ===========================================================================
  range_out_t       in_head;
  logic             in_full;
  logic             in_empty;
  logic             in_pop;
  logic       [1:0] in_level_unused;
  logic       [2:0] in_fields_unused;

  assign o_ready          = !in_full;
  assign in_fields_unused = {in_head.window, in_head.parity};

  mlh_fifo #(
    .WIDTH($bits(range_out_t)),
    .DEPTH(2)
  ) u_in_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_valid && !in_full),
    .i_data (i_echo),
    .o_full (in_full),
    .i_pop  (in_pop),
    .o_data (in_head),
    .o_empty(in_empty),
    .o_level(in_level_unused)
  );

  // ===========================================================================
  // Reorder slots, one per bank
  // ===========================================================================
  slot_e      [NUM_BANKS-1:0]                  slot_state_r;
  logic       [NUM_BANKS-1:0][    PIXEL_W-1:0] slot_pixel_r;
  logic       [NUM_BANKS-1:0][    COUNT_W-1:0] slot_count_r;
  echo_rec_t  [NUM_BANKS-1:0][MAX_WINDOWS-1:0] slot_echo_r;
  logic       [NUM_BANKS-1:0][  AMBIENT_W-1:0] slot_ambient_r;
  pix_flags_t [NUM_BANKS-1:0]                  slot_flags_r;
  pix_totals_t [NUM_BANKS-1:0]                 slot_totals_r;
  logic       [NUM_BANKS-1:0][ NUM_ECHOES-1:0] slot_retro_r;
  logic       [NUM_BANKS-1:0][GHOST_CNT_W-1:0] slot_ghosts_r;

  logic       [   SLOT_W-1:0]                  in_slot;
  logic                                        slot_open_match;
  logic                                        take;
  logic                                        take_new;
  logic                                        slot_free;
  logic       [   SLOT_W-1:0]                  free_slot;

  assign in_slot = in_head.pixel[SLOT_W-1:0];
  assign slot_open_match = (slot_state_r[in_slot] == SLOT_OPEN) &&
                           (slot_pixel_r[in_slot] == in_head.pixel);
  assign take_new = !in_empty && (slot_state_r[in_slot] == SLOT_EMPTY);
  assign take = take_new || (!in_empty && slot_open_match);
  assign in_pop = take;

  // slot state and record fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_state_r <= {NUM_BANKS{SLOT_EMPTY}};
    end else begin
      if (take) begin
        slot_state_r[in_slot] <= in_head.pix_last ? SLOT_DONE : SLOT_OPEN;
      end
      if (slot_free) begin
        slot_state_r[free_slot] <= SLOT_EMPTY;
      end
    end
  end

  // record update of the item taken
  logic       [    COUNT_W-1:0] old_count;
  logic       [    COUNT_W-1:0] new_count;
  pix_flags_t                   new_flags;
  logic       [MAX_WINDOWS-1:0] echo_we;
  logic                         echo_full;

  assign old_count = take_new ? '0 : slot_count_r[in_slot];
  assign echo_full = (old_count == COUNT_W'(NUM_ECHOES));
  assign new_count = old_count + COUNT_W'(in_head.found && !echo_full);

  always_comb begin
    new_flags = (take_new ? '0 : slot_flags_r[in_slot]) | in_head.flags;
    if (in_head.found && echo_full) begin
      new_flags.truncated = 1'b1;
    end
    for (int slot = 0; slot < MAX_WINDOWS; slot++) begin
      echo_we[slot] = in_head.found && (old_count == COUNT_W'(slot)) && (slot < NUM_ECHOES);
    end
  end

  // record data is not reset, each field is written before it is used
  always_ff @(posedge i_clk) begin
    if (take) begin
      for (int slot = 0; slot < MAX_WINDOWS; slot++) begin
        if (echo_we[slot]) begin
          slot_echo_r[in_slot][slot] <= in_head.echo;
        end else if (take_new) begin
          slot_echo_r[in_slot][slot] <= '0;
        end
      end
      for (int slot = 0; slot < NUM_ECHOES; slot++) begin
        if (echo_we[slot]) begin
          slot_retro_r[in_slot][slot] <= in_head.retro;
        end else if (take_new) begin
          slot_retro_r[in_slot][slot] <= 1'b0;
        end
      end
      slot_pixel_r[in_slot]   <= in_head.pixel;
      slot_count_r[in_slot]   <= new_count;
      slot_flags_r[in_slot]   <= new_flags;
      slot_ambient_r[in_slot] <= in_head.ambient;
      slot_totals_r[in_slot]  <= in_head.totals;
      slot_ghosts_r[in_slot]  <= in_head.ghosts;
    end
  end

  // ===========================================================================
  // Error queues, one per row parity
  // ===========================================================================
  err_event_t [1:0]                  err_head;
  logic       [1:0][ERR_LEVEL_W-1:0] err_level;
  logic       [1:0][     LOST_W-1:0] err_lost;
  logic       [1:0][  ERR_NOW_W-1:0] err_lost_now;
  logic       [1:0]                  err_pop;
  logic       [1:0]                  err_snapshot;

  for (genvar parity = 0; parity < 2; parity++) begin : g_err_queue
    mlh_err_queue #(
      .NUM_SRC(NUM_ERR_SRC),
      .DEPTH  (ERR_DEPTH),
      .PARITY (1'(parity))
    ) u_err_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_err_valid(i_err_valid),
      .i_err      (i_err),
      .i_lost     (i_err_lost[parity]),
      .i_pop      (err_pop[parity]),
      .o_head     (err_head[parity]),
      .o_level    (err_level[parity]),
      .i_snapshot (err_snapshot[parity]),
      .o_lost     (err_lost[parity]),
      .o_lost_now (err_lost_now[parity])
    );
  end

  // ===========================================================================
  // Beat sequence
  // ===========================================================================
  state_e                     state_r;
  state_e                     state_nxt;
  logic     [      ROW_W-1:0] cur_row_r;
  logic                       cur_parity_r;
  logic                       cur_three_r;
  logic                       cur_ghost_r;
  logic     [    PIXEL_W-1:0] emit_pix_r;
  logic     [    PIXEL_W-1:0] emit_pix_nxt;
  logic     [ERR_LEVEL_W-1:0] err_left_r;
  logic     [ERR_LEVEL_W-1:0] err_left_nxt;
  logic     [ERR_LEVEL_W-1:0] err_sent_r;
  logic     [ERR_LEVEL_W-1:0] err_sent_nxt;
  logic     [     LOST_W-1:0] err_lost_r;
  logic     [     LOST_W-1:0] err_lost_nxt;

  logic                       tvalid_r;
  logic     [     AXIS_W-1:0] tdata_r;
  logic                       tlast_r;
  logic                       accept;
  logic                       can_load;
  logic                       load;
  logic     [     AXIS_W-1:0] load_data;
  logic                       load_last;
  logic                       closing;

  logic     [     SLOT_W-1:0] emit_slot;
  logic                       emit_ready;
  logic                       cur_parity;
  row_cfg_t                   head_cfg;
  row_cfg_t                   head_cfg_unused;
  logic     [           1:0]  head_coinc_min;
  logic     [COINC_WINDOW_W-1:0] head_coinc_window;
  logic                       head_three;
  logic     [GHOST_SPAN_W-1:0]  head_ghost_span;
  logic     [GHOST_TOL_W-1:0]   head_ghost_tol;
  logic     [GHOST_RATIO_W-1:0] head_ghost_ratio;
  logic     [PHOTON_W-1:0]      head_ghost_thresh;

  assign accept = tvalid_r && i_tready;
  assign can_load = !tvalid_r || i_tready;
  assign emit_slot = emit_pix_r[SLOT_W-1:0];
  // The pixel is compared too, so an item stream that breaks the order
  // contract stalls instead of sending a record under the wrong pixel.
  assign emit_ready      = (slot_state_r[emit_slot] == SLOT_DONE) &&
                           (slot_pixel_r[emit_slot] == emit_pix_r);
  assign cur_parity = cur_parity_r;
  assign head_cfg = i_row_cfg[row_head.parity];

  // only the bin, interpolation, filter and ghost fields go into the header
  assign head_cfg_unused = head_cfg;

  // The filter fields are zero in an unfiltered row, so its header is that of
  // a row without the filter.
  assign head_coinc_min    = head_cfg.coinc_en ? head_cfg.coinc_min : '0;
  assign head_coinc_window = head_cfg.coinc_en ? head_cfg.coinc_window : '0;

  // Likewise for the ghost fields. R is read here once and kept for the packet.
  assign head_three        = head_cfg.totals_beat || head_cfg.ghost_en;
  assign head_ghost_span   = head_cfg.ghost_en ? head_cfg.ghost_span : '0;
  assign head_ghost_tol    = head_cfg.ghost_en ? head_cfg.ghost_tol : '0;
  assign head_ghost_ratio  = head_cfg.ghost_en ? head_cfg.ghost_ratio : '0;
  assign head_ghost_thresh = head_cfg.ghost_en ? head_cfg.ghost_thresh : '0;

  // beat images
  logic       [     AXIS_W-1:0] header_beat;
  logic       [     AXIS_W-1:0] pix0_beat;
  logic       [     AXIS_W-1:0] pix1_beat;
  logic       [     AXIS_W-1:0] pix2_beat;
  logic       [     AXIS_W-1:0] error_beat;
  logic       [     AXIS_W-1:0] trailer_beat;
  err_event_t                   error_head;
  logic                         error_parity_unused;
  logic       [     LOST_W-1:0] trailer_lost;
  logic       [ERR_LEVEL_W-1:0] trailer_sent;

  assign header_beat = {
    BEAT_HEADER,
    row_head.row,
    row_head.parity,
    row_head.coarse_shots,
    row_head.fine_shots,
    head_cfg.coarse_bins,
    head_cfg.coarse_width,
    head_cfg.fine_bins,
    head_cfg.fine_width,
    8'(NUM_PIXELS - 1),
    3'(NUM_ECHOES),
    head_cfg.interp_parabola,
    head_cfg.coinc_en,
    head_coinc_min,
    head_coinc_window,
    head_three,
    head_cfg.ghost_en,
    head_ghost_span,
    head_ghost_tol,
    head_ghost_ratio,
    head_ghost_thresh,
    12'd0
  };

  assign pix0_beat = {
    emit_pix_r,
    slot_count_r[emit_slot],
    cur_row_r[7:0],
    6'd0,
    slot_echo_r[emit_slot][1],
    slot_echo_r[emit_slot][0]
  };

  assign pix1_beat = {
    slot_ambient_r[emit_slot],
    slot_flags_r[emit_slot],
    slot_echo_r[emit_slot][3],
    slot_echo_r[emit_slot][2]
  };

  // The ghost fields of a row without ghost rejection are sent as zero, so a
  // totals beat row is that of a block without the feature.
  logic [MAX_WINDOWS-1:0] pix2_retro;
  logic [GHOST_CNT_W-1:0] pix2_ghosts;

  assign pix2_retro  = cur_ghost_r ? MAX_WINDOWS'(slot_retro_r[emit_slot]) : '0;
  assign pix2_ghosts = cur_ghost_r ? slot_ghosts_r[emit_slot] : '0;

  assign pix2_beat = {
    emit_pix_r,
    49'd0,
    pix2_retro,
    pix2_ghosts,
    slot_totals_r[emit_slot].coarse_reject,
    slot_totals_r[emit_slot].fine_reject,
    slot_totals_r[emit_slot].coarse_oow,
    slot_totals_r[emit_slot].fine_oow
  };

  assign error_head = err_head[cur_parity];
  assign error_parity_unused = error_head.parity;
  assign error_beat = {
    BEAT_ERROR,
    error_head.source,
    error_head.code,
    error_head.pixel,
    error_head.pixel_ok,
    error_head.unit,
    error_head.info,
    64'd0
  };

  // at the last pixel beat the trailer takes the counts of the snapshot edge
  assign trailer_sent = (state_r == ST_LAST) ? err_level[cur_parity] : err_sent_r;
  assign trailer_lost = (state_r == ST_LAST) ? err_lost[cur_parity] : err_lost_r;
  assign trailer_beat = {BEAT_TRAILER, cur_row_r, 16'(trailer_sent), trailer_lost, 76'd0};

  // next beat
  always_comb begin
    state_nxt    = state_r;
    emit_pix_nxt = emit_pix_r;
    err_left_nxt = err_left_r;
    err_sent_nxt = err_sent_r;
    err_lost_nxt = err_lost_r;
    load         = 1'b0;
    load_data    = header_beat;
    load_last    = 1'b0;
    row_pop      = 1'b0;
    slot_free    = 1'b0;
    free_slot    = emit_slot;
    err_pop      = '0;
    err_snapshot = '0;
    closing      = 1'b0;

    case (state_r)
      ST_HEADER, ST_CLOSE: begin
        closing = (state_r == ST_CLOSE) && accept;
        if (can_load && ((state_r == ST_HEADER) || i_tready)) begin
          state_nxt = ST_HEADER;
          if (!row_empty) begin
            load         = 1'b1;
            load_data    = header_beat;
            row_pop      = 1'b1;
            emit_pix_nxt = '0;
            state_nxt    = ST_PIX0;
          end
        end
      end

      ST_PIX0: begin
        if (can_load && emit_ready) begin
          load      = 1'b1;
          load_data = pix0_beat;
          state_nxt = ST_PIX1;
        end
      end

      ST_PIX1: begin
        if (can_load) begin
          load      = 1'b1;
          load_data = pix1_beat;
          if (cur_three_r) begin
            state_nxt = ST_PIX2;
          end else begin
            slot_free = 1'b1;
            if (emit_pix_r == PIXEL_W'(NUM_PIXELS - 1)) begin
              state_nxt = ST_LAST;
            end else begin
              emit_pix_nxt = emit_pix_r + 1'b1;
              state_nxt    = ST_PIX0;
            end
          end
        end
      end

      ST_PIX2: begin
        if (can_load) begin
          load      = 1'b1;
          load_data = pix2_beat;
          slot_free = 1'b1;
          if (emit_pix_r == PIXEL_W'(NUM_PIXELS - 1)) begin
            state_nxt = ST_LAST;
          end else begin
            emit_pix_nxt = emit_pix_r + 1'b1;
            state_nxt    = ST_PIX0;
          end
        end
      end

      // the last pixel beat waits in the output register
      ST_LAST: begin
        if (i_tready) begin
          err_snapshot[cur_parity] = 1'b1;
          err_sent_nxt             = err_level[cur_parity];
          err_lost_nxt             = err_lost[cur_parity];
          load                     = 1'b1;
          if (err_level[cur_parity] != '0) begin
            load_data           = error_beat;
            err_pop[cur_parity] = 1'b1;
            err_left_nxt        = err_level[cur_parity] - 1'b1;
            state_nxt           = ST_ERROR;
          end else begin
            load_data = trailer_beat;
            load_last = 1'b1;
            state_nxt = ST_CLOSE;
          end
        end
      end

      ST_ERROR: begin
        if (can_load) begin
          load = 1'b1;
          if (err_left_r != '0) begin
            load_data           = error_beat;
            err_pop[cur_parity] = 1'b1;
            err_left_nxt        = err_left_r - 1'b1;
          end else begin
            load_data = trailer_beat;
            load_last = 1'b1;
            state_nxt = ST_CLOSE;
          end
        end
      end

      default: begin
        state_nxt = ST_HEADER;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_HEADER;
      cur_row_r    <= '0;
      cur_parity_r <= 1'b0;
      cur_three_r  <= 1'b0;
      cur_ghost_r  <= 1'b0;
      emit_pix_r <= '0;
      err_left_r <= '0;
      err_sent_r <= '0;
      err_lost_r <= '0;
      tvalid_r   <= 1'b0;
      tdata_r    <= '0;
      tlast_r    <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      emit_pix_r <= emit_pix_nxt;
      err_left_r <= err_left_nxt;
      err_sent_r <= err_sent_nxt;
      err_lost_r <= err_lost_nxt;
      if (row_pop) begin
        cur_row_r    <= row_head.row;
        cur_parity_r <= row_head.parity;
        cur_three_r  <= head_three;
        cur_ghost_r  <= head_cfg.ghost_en;
      end
      if (load) begin
        tvalid_r <= 1'b1;
        tdata_r  <= load_data;
        tlast_r  <= load_last;
      end else if (accept) begin
        tvalid_r <= 1'b0;
      end
    end
  end

  // gated by the reset, so the port is low before the first reset edge
  assign o_tvalid = tvalid_r && i_rst_n;
  assign o_tdata  = tdata_r;
  assign o_tlast  = tlast_r;

  // ===========================================================================
  // Row close, statistics and interrupt
  // ===========================================================================
  logic               row_closed_r;
  logic               row_closed_parity_r;
  logic               irq_overflow_r;
  logic [ERR_NOW_W:0] lost_now;
  logic [ERR_NOW_W:0] lost_now_r;

  assign lost_now = (ERR_NOW_W + 1)'(err_lost_now[0]) + (ERR_NOW_W + 1)'(err_lost_now[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_closed_r        <= 1'b0;
      row_closed_parity_r <= 1'b0;
      irq_overflow_r      <= 1'b0;
      lost_now_r          <= '0;
    end else begin
      row_closed_r   <= closing;
      irq_overflow_r <= (lost_now != '0);
      lost_now_r     <= lost_now;
      if (closing) begin
        row_closed_parity_r <= cur_parity;
      end
    end
  end

  assign o_row_closed        = row_closed_r;
  assign o_row_closed_parity = row_closed_parity_r;
  assign o_irq_err_overflow  = irq_overflow_r;

  mlh_sat_counter #(
    .WIDTH(32),
    .INC_W(1)
  ) u_stat_rows (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (row_closed_r),
    .o_count(o_stat_rows)
  );

  mlh_sat_counter #(
    .WIDTH(32),
    .INC_W(ERR_NOW_W + 1)
  ) u_stat_lost (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (lost_now_r),
    .o_count(o_stat_err_dropped)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Framing properties are written as single expressions so that the formal
  // flow can take them as they are. The record length of a packet is read
  // from bit 40 of its own header beat.
  logic [     15:0] frame_beat;
  logic             frame_three;
  logic             frame_ghost;
  logic [      1:0] frame_phase;
  logic [PIXEL_W:0] frame_pix;
  logic [     15:0] frame_end;
  logic             frame_in_pix;

  assign frame_end    = frame_three ? 16'(PIX_BEATS_THREE) : 16'(PIX_BEATS_TWO);
  assign frame_in_pix = (frame_beat != '0) && (frame_beat <= frame_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_beat  <= '0;
      frame_three <= 1'b0;
      frame_ghost <= 1'b0;
      frame_phase <= '0;
      frame_pix   <= '0;
    end else if (accept) begin
      frame_beat <= tlast_r ? '0 : frame_beat + 1'b1;
      if (frame_beat == '0) begin
        frame_three <= tdata_r[STREAM_HDR_TOTALS_BEAT];
        frame_ghost <= tdata_r[STREAM_HDR_GHOST_EN];
        frame_phase <= '0;
        frame_pix   <= '0;
      end else if (frame_in_pix) begin
        if (frame_phase == (frame_three ? 2'd2 : 2'd1)) begin
          frame_phase <= '0;
          frame_pix   <= frame_pix + 1'b1;
        end else begin
          frame_phase <= frame_phase + 1'b1;
        end
      end
    end
  end

  a_frame_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(accept && (frame_beat == '0)) || (tdata_r[AXIS_W-1-:4] == BEAT_HEADER))
  else $error("packet does not start with a header");
  a_frame_pixel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(accept && frame_in_pix && (frame_phase != 2'd1)) ||
    (tdata_r[AXIS_W-1-:PIXEL_W] == frame_pix[PIXEL_W-1:0]))
  else $error("pixel record out of order");
  a_frame_no_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(accept && (frame_beat <= frame_end)) || !tlast_r)
  else $error("packet ended inside its pixel records");
  a_frame_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(accept && (frame_beat > frame_end)) ||
    ((tdata_r[AXIS_W-1-:4] == BEAT_ERROR) && !tlast_r) ||
    ((tdata_r[AXIS_W-1-:4] == BEAT_TRAILER) && tlast_r))
  else $error("beat after the pixel records is neither an error record nor the trailer");
  a_frame_errors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_beat <= frame_end + 16'(1 + ERR_DEPTH))
  else $error("more error records than a queue holds");
  a_frame_totals :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(accept && frame_in_pix && (frame_phase == 2'd2)) ||
    (tdata_r[AXIS_W-1-PIXEL_W-:49] == '0))
  else $error("reserved bits of a totals beat set");
  a_frame_ghost_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(accept && frame_in_pix && (frame_phase == 2'd2)) ||
    (frame_ghost ?
     ((tdata_r[STREAM_TOT_RETRO_LSB+:MAX_WINDOWS] & ~ECHO_SLOTS) == '0) :
     (tdata_r[STREAM_TOT_GHOSTS_LSB+:GHOST_CNT_W+MAX_WINDOWS] == '0)))
  else $error("retroreflector bit past the echo slots, or ghost fields in a row without them");
  a_frame_header_ghost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(accept && (frame_beat == '0)) ||
    ((tdata_r[STREAM_HDR_GHOST_THRESH_LSB-1:0] == '0) &&
     (tdata_r[STREAM_HDR_GHOST_EN] ?
      tdata_r[STREAM_HDR_TOTALS_BEAT] :
      (tdata_r[STREAM_HDR_GHOST_EN-1:STREAM_HDR_GHOST_THRESH_LSB] == '0))))
  else $error("ghost fields of a header without ghost rejection, or two beats with it");

  // A reset released at a clock edge leaves the attempt of that edge enabled,
  // so the antecedent takes i_rst_n to keep the state from before reset out.
  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && tvalid_r && !i_tready |=> tvalid_r && $stable(
      tdata_r
  ) && $stable(
      tlast_r
  ))
  else $error("stream beat changed before it was accepted");
  a_row_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_push_valid |-> !row_full)
  else $error("fine pass end with two rows already queued");
  a_emit_pixel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_PIX0) && (slot_state_r[emit_slot] == SLOT_DONE) |->
      slot_pixel_r[emit_slot] == emit_pix_r)
  else $error("reorder slot holds another pixel than the next record");
  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !in_empty && (slot_state_r[in_slot] == SLOT_OPEN) |-> slot_open_match)
  else $error("item of a new pixel while its slot is still collecting");
  a_free_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_free |-> slot_state_r[free_slot] == SLOT_DONE && !(take && in_slot == free_slot))
  else $error("slot freed while not complete");
  a_pixel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !in_empty |-> int'(in_head.pixel) < NUM_PIXELS)
  else $error("item pixel out of range");
  a_ghost_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !in_empty |-> in_head.ghosts <= GHOST_CNT_W'(NUM_CANDS))
  else $error("item ghost count above the candidates of a pixel");
  a_last_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_LAST) || (state_r == ST_CLOSE) |-> tvalid_r)
  else $error("closing beat missing from the output register");

  // Input order contract. A pixel is done at its last item, and the row ends
  // when every pixel is done. An item may not belong to a pixel already done
  // in the row, nor to pixel p + 8 or later while pixel p is not done.
  logic [NUM_PIXELS-1:0] order_done_r;
  logic [NUM_PIXELS-1:0] order_done_nxt;
  logic                  order_ok;

  always_comb begin
    order_ok       = (int'(i_echo.pixel) < NUM_PIXELS);
    order_done_nxt = order_done_r;
    for (int pixel = 0; pixel < NUM_PIXELS; pixel++) begin
      if (order_done_r[pixel] && (pixel == int'(i_echo.pixel))) begin
        order_ok = 1'b0;
      end
      if (!order_done_r[pixel] && (pixel + NUM_BANKS <= int'(i_echo.pixel))) begin
        order_ok = 1'b0;
      end
      if (i_valid && o_ready && i_echo.pix_last && (pixel == int'(i_echo.pixel))) begin
        order_done_nxt[pixel] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_done_r <= '0;
    end else begin
      order_done_r <= (order_done_nxt == '1) ? '0 : order_done_nxt;
    end
  end

  a_input_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && o_ready |-> order_ok)
  else $error("item of pixel %0d breaks the input order", i_echo.pixel);
`endif

`ifdef FORMAL
  // ===========================================================================
  // Framing properties for the formal flow, immediate form
  // ===========================================================================
  logic [      15:0] formal_beat;
  logic              formal_three;
  logic              formal_ghost;
  logic [       1:0] formal_phase;
  logic [ PIXEL_W:0] formal_pix;
  logic [      15:0] formal_end;
  logic              formal_in_pix;
  logic              formal_stall;
  logic [AXIS_W-1:0] formal_data;
  logic              formal_last;

  // the proof starts in reset
  logic              formal_init = 1'b1;

  always_ff @(posedge i_clk) begin
    formal_init <= 1'b0;
  end

  always_comb begin
    if (formal_init) begin
      f_reset : assume (!i_rst_n);
    end
  end

  assign formal_end    = formal_three ? 16'(PIX_BEATS_THREE) : 16'(PIX_BEATS_TWO);
  assign formal_in_pix = (formal_beat != '0) && (formal_beat <= formal_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      formal_beat  <= '0;
      formal_three <= 1'b0;
      formal_ghost <= 1'b0;
      formal_phase <= '0;
      formal_pix   <= '0;
      formal_stall <= 1'b0;
    end else begin
      formal_stall <= tvalid_r && !i_tready;
      if (accept) begin
        formal_beat <= tlast_r ? '0 : formal_beat + 1'b1;
        if (formal_beat == '0) begin
          formal_three <= tdata_r[STREAM_HDR_TOTALS_BEAT];
          formal_ghost <= tdata_r[STREAM_HDR_GHOST_EN];
          formal_phase <= '0;
          formal_pix   <= '0;
        end else if (formal_in_pix) begin
          if (formal_phase == (formal_three ? 2'd2 : 2'd1)) begin
            formal_phase <= '0;
            formal_pix   <= formal_pix + 1'b1;
          end else begin
            formal_phase <= formal_phase + 1'b1;
          end
        end
      end
    end
    formal_data <= tdata_r;
    formal_last <= tlast_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_header : assert (!(accept && (formal_beat == '0)) || (tdata_r[AXIS_W-1-:4] == BEAT_HEADER));
      f_pixel :
      assert (!(accept && formal_in_pix && (formal_phase != 2'd1)) ||
              (tdata_r[AXIS_W-1-:PIXEL_W] == formal_pix[PIXEL_W-1:0]));
      f_no_last : assert (!(accept && (formal_beat <= formal_end)) || !tlast_r);
      f_tail :
      assert (!(accept && (formal_beat > formal_end)) ||
                       ((tdata_r[AXIS_W-1-:4] == BEAT_ERROR) && !tlast_r) ||
                       ((tdata_r[AXIS_W-1-:4] == BEAT_TRAILER) && tlast_r));
      f_errors : assert (formal_beat <= formal_end + 16'(1 + ERR_DEPTH));
      f_ghost_fields :
      assert (!(accept && formal_in_pix && (formal_phase == 2'd2)) ||
              (formal_ghost ?
               ((tdata_r[STREAM_TOT_RETRO_LSB+:MAX_WINDOWS] & ~ECHO_SLOTS) == '0) :
               (tdata_r[STREAM_TOT_GHOSTS_LSB+:GHOST_CNT_W+MAX_WINDOWS] == '0)));
      f_header_ghost :
      assert (!(accept && (formal_beat == '0)) ||
              ((tdata_r[STREAM_HDR_GHOST_THRESH_LSB-1:0] == '0) &&
               (tdata_r[STREAM_HDR_GHOST_EN] ?
                tdata_r[STREAM_HDR_TOTALS_BEAT] :
                (tdata_r[STREAM_HDR_GHOST_EN-1:STREAM_HDR_GHOST_THRESH_LSB] == '0))));
      f_stable :
      assert (!formal_stall || (tvalid_r && (tdata_r == formal_data) && (tlast_r == formal_last)));
      f_packet_end : cover (accept && tlast_r);
      f_packet_three : cover (accept && tlast_r && formal_three);
      f_packet_ghost : cover (accept && tlast_r && formal_ghost);
    end
  end
`endif

endmodule
