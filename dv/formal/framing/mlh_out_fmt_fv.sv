// =============================================================================
// mlh_out_fmt_fv.sv : row framing checker for the proof and the simulator
// =============================================================================

module mlh_out_fmt_fv
  import mlh_pkg::*;
#(
  parameter int NUM_PIXELS     = 8,
  parameter int NUM_ECHOES     = 2,
  parameter int NUM_ERR_SRC    = 2,
  parameter int PROGRESS_BOUND = 3 * NUM_PIXELS + 16 + 6,
  parameter int GAP_BOUND      = 6,
  parameter int ERR_DEPTH      = 16,

  // proof groups: 0 stream and framing, 1 records, 2 error events, 3 progress
  parameter logic [3:0] CHECKS = 4'b1111
) (
  input logic i_clk,
  input logic i_rst_n,

  // formatter inputs
  input logic                                         i_stats_clear,
  input row_cfg_t   [            1:0]                 i_row_cfg,
  input logic                                         i_pass_end,
  input pass_info_t                                   i_pass_end_info,
  input logic                                         i_valid,
  input range_out_t                                   i_echo,
  input logic       [NUM_ERR_SRC-1:0]                 i_err_valid,
  input err_event_t [NUM_ERR_SRC-1:0]                 i_err,
  input logic       [            1:0][ERR_LOST_W-1:0] i_err_lost,
  input logic                                         i_tready,

  // watch selection
  input logic                           i_watch,
  input logic                           i_err_watch,
  input logic [$clog2(NUM_ERR_SRC)-1:0] i_err_watch_src,

  // formatter outputs, for the testbench
  output logic              o_ready,
  output logic              o_tvalid,
  output logic [AXIS_W-1:0] o_tdata,
  output logic              o_tlast,
  output logic              o_row_closed,
  output logic              o_row_closed_parity,

  // completed checks
  output logic [15:0] o_packets,
  output logic [15:0] o_records_checked,
  output logic [15:0] o_errors_checked
);

  localparam int LEVEL_W = $clog2(ERR_DEPTH + 1);
  localparam int ERR_PTR_W = (ERR_DEPTH > 1) ? $clog2(ERR_DEPTH) : 1;
  localparam int SEQ_W = 6;
  localparam int ROWCNT_W = 4;
  localparam int BEAT_W = $clog2(3 * NUM_PIXELS + ERR_DEPTH + 3);
  localparam int FOUND_W = 3;
  localparam int PROGRESS_W = 8;

  localparam logic [MAX_WINDOWS-1:0] ECHO_SLOTS = MAX_WINDOWS'((1 << NUM_ECHOES) - 1);

  localparam logic [3:0] BEAT_HEADER = 4'hA;
  localparam logic [3:0] BEAT_ERROR = 4'hE;
  localparam logic [3:0] BEAT_TRAILER = 4'hF;

  // ===========================================================================
  // Formatter
  // ===========================================================================
  logic [31:0] stat_err_dropped;
  logic [31:0] stat_rows;
  logic        irq_err_overflow;

  mlh_out_fmt #(
    .NUM_PIXELS (NUM_PIXELS),
    .NUM_ECHOES (NUM_ECHOES),
    .NUM_ERR_SRC(NUM_ERR_SRC),
    .ERR_DEPTH  (ERR_DEPTH)
  ) u_out_fmt (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_row_cfg          (i_row_cfg),
    .i_stats_clear      (i_stats_clear),
    .i_pass_end         (i_pass_end),
    .i_pass_end_info    (i_pass_end_info),
    .i_valid            (i_valid),
    .i_echo             (i_echo),
    .o_ready            (o_ready),
    .i_err_valid        (i_err_valid),
    .i_err              (i_err),
    .i_err_lost         (i_err_lost),
    .o_tvalid           (o_tvalid),
    .i_tready           (i_tready),
    .o_tdata            (o_tdata),
    .o_tlast            (o_tlast),
    .o_row_closed       (o_row_closed),
    .o_row_closed_parity(o_row_closed_parity),
    .o_stat_err_dropped (stat_err_dropped),
    .o_stat_rows        (stat_rows),
    .o_irq_err_overflow (irq_err_overflow)
  );

  // ===========================================================================
  // Input rows
  // ===========================================================================
  logic                        item_take;
  logic                        fine_end;
  logic [NUM_PIXELS-1:0]       pix_open_r;
  logic [NUM_PIXELS-1:0]       pix_done_r;
  logic [NUM_PIXELS-1:0]       pix_done_nxt;
  logic [  ROWCNT_W-1:0]       in_rows_r;
  logic [  ROWCNT_W-1:0]       fine_ends_r;
  logic [  ROWCNT_W-1:0]       closed_r;
  logic [           1:0][15:0] end_row_r;
  logic [           1:0]       end_parity_r;
  logic [           1:0][SHOTS_W-1:0] coarse_seen_r;
  logic [           1:0][SHOTS_W-1:0] end_coarse_r;
  logic [           1:0][SHOTS_W-1:0] end_fine_r;
  logic                        coarse_end;
  logic                        item_pixel_ok;
  logic                        item_order_ok;
  logic                        pass_end_ok;

  assign item_take  = i_valid && o_ready;
  assign fine_end   = i_pass_end && (i_pass_end_info.ctx.pass == PASS_FINE);
  assign coarse_end = i_pass_end && (i_pass_end_info.ctx.pass == PASS_COARSE);

  // input contract of one item and one pass end
  always_comb begin
    item_pixel_ok = (int'(i_echo.pixel) < NUM_PIXELS);
    item_order_ok = item_pixel_ok && !pix_done_r[i_echo.pixel];
    for (int pixel = 0; pixel < NUM_PIXELS; pixel++) begin
      if ((pixel + NUM_BANKS <= int'(i_echo.pixel)) && !pix_done_r[pixel]) begin
        item_order_ok = 1'b0;
      end
    end
    pass_end_ok = (ROWCNT_W'(fine_ends_r - closed_r) < ROWCNT_W'(2));
  end

  always_comb begin
    pix_done_nxt = pix_done_r;
    if (item_take && i_echo.pix_last && item_pixel_ok) begin
      pix_done_nxt[i_echo.pixel] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pix_open_r    <= '0;
      pix_done_r    <= '0;
      in_rows_r     <= '0;
      fine_ends_r   <= '0;
      closed_r      <= '0;
      end_row_r     <= '0;
      end_parity_r  <= '0;
      coarse_seen_r <= '0;
      end_coarse_r  <= '0;
      end_fine_r    <= '0;
    end else begin
      if (pix_done_nxt == '1) begin
        pix_open_r <= '0;
        pix_done_r <= '0;
        in_rows_r  <= in_rows_r + 1'b1;
      end else begin
        pix_done_r <= pix_done_nxt;
        if (item_take && item_pixel_ok) begin
          pix_open_r[i_echo.pixel] <= !i_echo.pix_last;
        end
      end
      // the header takes the latest coarse pass end of the row's parity, so
      // the coarse ends of both rows of an interleaved pair may come first
      if (coarse_end) begin
        coarse_seen_r[i_pass_end_info.ctx.parity] <= i_pass_end_info.valid_shots;
      end
      if (fine_end) begin
        fine_ends_r                  <= fine_ends_r + 1'b1;
        end_row_r[fine_ends_r[0]]    <= i_pass_end_info.row;
        end_parity_r[fine_ends_r[0]] <= i_pass_end_info.ctx.parity;
        end_coarse_r[fine_ends_r[0]] <= coarse_seen_r[i_pass_end_info.ctx.parity];
        end_fine_r[fine_ends_r[0]]   <= i_pass_end_info.valid_shots;
      end
      if (o_row_closed) begin
        closed_r <= closed_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Beat position in the packet
  // ===========================================================================
  logic                beat_take;
  logic                tvalid_q;
  logic                beat_take_q;
  logic                new_beat;
  logic [         3:0] beat_type;
  logic [  BEAT_W-1:0] beat_r;
  logic [ROWCNT_W-1:0] out_rows_r;
  logic [        15:0] pkt_row_r;
  logic                pkt_parity_r;
  logic [   LEVEL_W:0] pkt_errors_r;
  logic [   LEVEL_W:0] exp_errors_r;
  logic                is_header;
  logic                is_pixel;
  logic                is_tail;
  logic                is_trailer;
  logic                stall_q;
  logic [  AXIS_W-1:0] tdata_q;
  logic                tlast_q;
  logic                trailer_take_q;
  logic                trailer_parity_q;
  logic                pkt_three_r;
  logic                pkt_ghost_r;
  logic [   1:0]       phase_r;
  logic [ PIXEL_W:0]   pix_r;
  logic [  BEAT_W-1:0] last_pix;
  logic [   1:0]       last_phase;

  // The record length of a packet is taken from bit 40 of its own header.
  assign last_pix   = pkt_three_r ? BEAT_W'(3 * NUM_PIXELS) : BEAT_W'(2 * NUM_PIXELS);
  assign last_phase = pkt_three_r ? 2'd2 : 2'd1;

  assign beat_take  = o_tvalid && i_tready;
  assign beat_type  = o_tdata[127:124];
  assign new_beat   = o_tvalid && (!tvalid_q || beat_take_q);
  assign is_header  = (beat_r == '0);
  assign is_pixel   = (beat_r != '0) && (beat_r <= last_pix);
  assign is_tail    = (beat_r > last_pix);
  assign is_trailer = is_tail && (beat_type == BEAT_TRAILER);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tvalid_q         <= 1'b0;
      beat_take_q      <= 1'b0;
      stall_q          <= 1'b0;
      tdata_q          <= '0;
      tlast_q          <= 1'b0;
      trailer_take_q   <= 1'b0;
      trailer_parity_q <= 1'b0;
      beat_r           <= '0;
      out_rows_r       <= '0;
      pkt_row_r        <= '0;
      pkt_parity_r     <= 1'b0;
      pkt_errors_r     <= '0;
      pkt_three_r      <= 1'b0;
      pkt_ghost_r      <= 1'b0;
      phase_r          <= '0;
      pix_r            <= '0;
    end else begin
      tvalid_q         <= o_tvalid;
      beat_take_q      <= beat_take;
      stall_q          <= o_tvalid && !i_tready;
      tdata_q          <= o_tdata;
      tlast_q          <= o_tlast;
      trailer_take_q   <= beat_take && is_trailer;
      trailer_parity_q <= pkt_parity_r;
      if (beat_take) begin
        beat_r <= beat_r + 1'b1;
        if (is_header) begin
          pkt_row_r    <= o_tdata[123:108];
          pkt_parity_r <= o_tdata[107];
          pkt_errors_r <= '0;
          pkt_three_r  <= o_tdata[STREAM_HDR_TOTALS_BEAT];
          pkt_ghost_r  <= o_tdata[STREAM_HDR_GHOST_EN];
          phase_r      <= '0;
          pix_r        <= '0;
        end
        if (is_pixel) begin
          if (phase_r == last_phase) begin
            phase_r <= '0;
            pix_r   <= pix_r + 1'b1;
          end else begin
            phase_r <= phase_r + 1'b1;
          end
        end
        if (is_tail && (beat_type == BEAT_ERROR)) begin
          pkt_errors_r <= pkt_errors_r + 1'b1;
        end
        if (o_tlast) begin
          beat_r     <= '0;
          out_rows_r <= out_rows_r + 1'b1;
        end
      end
    end
  end

  // Ghost fields of a header: bits 11:0 reserved, bits 38:12 zero without
  // ghost rejection, and three-beat records with it.
  function automatic logic header_ghost_ok(input logic [AXIS_W-1:0] data);
    return (data[STREAM_HDR_GHOST_THRESH_LSB-1:0] == '0)
           && (data[STREAM_HDR_GHOST_EN] ? data[STREAM_HDR_TOTALS_BEAT]
               : (data[STREAM_HDR_GHOST_EN-1:STREAM_HDR_GHOST_THRESH_LSB] == '0));
  endfunction

  // Reserved bits of a totals beat, and its ghost fields: retroreflector bits
  // of echo slots only, and nothing in a row without ghost rejection.
  function automatic logic totals_shape_ok(input logic [AXIS_W-1:0] data, input logic ghost);
    return (data[120:72] == '0)
           && (ghost ? ((data[STREAM_TOT_RETRO_LSB+:MAX_WINDOWS] & ~ECHO_SLOTS) == '0)
               : (data[STREAM_TOT_GHOSTS_LSB+:GHOST_CNT_W+MAX_WINDOWS] == '0));
  endfunction

  // The header takes the row set of its parity at the edge that loads it,
  // the edge before it is first presented.
  row_cfg_t [1:0] cfg_q;
  logic           header_new;
  logic           header_cfg_ok;
  row_cfg_t       header_cfg;

  always_ff @(posedge i_clk) begin
    cfg_q <= i_row_cfg;
  end

  assign header_new    = new_beat && is_header;
  assign header_cfg    = cfg_q[o_tdata[107]];
  assign header_cfg_ok = (o_tdata[STREAM_HDR_TOTALS_BEAT]
                          == (header_cfg.totals_beat || header_cfg.ghost_en))
                         && (o_tdata[STREAM_HDR_GHOST_EN] == header_cfg.ghost_en)
                         && (!header_cfg.ghost_en
                             || ((o_tdata[STREAM_HDR_GHOST_SPAN_LSB+:GHOST_SPAN_W]
                                  == header_cfg.ghost_span)
                                 && (o_tdata[STREAM_HDR_GHOST_TOL_LSB+:GHOST_TOL_W]
                                     == header_cfg.ghost_tol)
                                 && (o_tdata[STREAM_HDR_GHOST_RATIO_LSB+:GHOST_RATIO_W]
                                     == header_cfg.ghost_ratio)
                                 && (o_tdata[STREAM_HDR_GHOST_THRESH_LSB+:PHOTON_W]
                                     == header_cfg.ghost_thresh)));

  // expected fields of each beat class
  logic               header_ok;
  logic               pixel_ok;
  logic               tail_ok;
  logic               trailer_ok;
  logic [PIXEL_W-1:0] beat_pixel;

  assign beat_pixel = pix_r[PIXEL_W-1:0];

  assign header_ok = (beat_type == BEAT_HEADER) && !o_tlast
                     && (o_tdata[123:108] == end_row_r[out_rows_r[0]])
                     && (o_tdata[107] == end_parity_r[out_rows_r[0]])
                     && (o_tdata[106:96] == end_coarse_r[out_rows_r[0]])
                     && (o_tdata[95:85] == end_fine_r[out_rows_r[0]])
                     && header_ghost_ok(o_tdata)
                     && (o_tdata[STREAM_HDR_COINC_EN] || (o_tdata[50:41] == '0));
  assign pixel_ok = !o_tlast
                    && ((phase_r != 2'd0) || (o_tdata[117:110] == pkt_row_r[7:0]))
                    && ((phase_r == 2'd1) || (o_tdata[127:121] == beat_pixel))
                    && ((phase_r != 2'd2) || totals_shape_ok(o_tdata, pkt_ghost_r));
  assign tail_ok = ((beat_type == BEAT_ERROR) && !o_tlast && (pkt_errors_r < exp_errors_r))
                   || ((beat_type == BEAT_TRAILER) && o_tlast);
  assign trailer_ok = (o_tdata[123:108] == pkt_row_r)
                      && (o_tdata[107:92] == 16'(pkt_errors_r))
                      && (pkt_errors_r == exp_errors_r);

  // ===========================================================================
  // Error queue model
  // ===========================================================================
  // An entry leaves the model queue when its beat enters the output register,
  // seen as a new error beat on the stream, because the formatter frees the
  // entry at that load and not at the acceptance of the beat.
  logic [            1:0][LEVEL_W-1:0] ref_level_r;
  logic [            1:0][LEVEL_W-1:0] ref_level;
  logic [            1:0][  SEQ_W-1:0] ref_wr_r;
  logic [            1:0][  SEQ_W-1:0] ref_rd_r;
  logic [            1:0]              ref_pop;
  logic [            1:0][LEVEL_W-1:0] ref_written;
  logic [NUM_ERR_SRC-1:0]              err_write;
  logic [NUM_ERR_SRC-1:0][LEVEL_W-1:0] err_rank;
  logic                                err_beat_new;

  assign err_beat_new = new_beat && is_tail && (beat_type == BEAT_ERROR);

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      ref_pop[parity]     = err_beat_new && (pkt_parity_r == 1'(parity));
      ref_level[parity]   = ref_level_r[parity] - LEVEL_W'(ref_pop[parity]);
      ref_written[parity] = '0;
    end
    for (int src = 0; src < NUM_ERR_SRC; src++) begin
      err_rank[src] = ref_written[i_err[src].parity];
      err_write[src] = i_err_valid[src]
                       && (ref_level[i_err[src].parity] + ref_written[i_err[src].parity]
                           < LEVEL_W'(ERR_DEPTH));
      if (err_write[src]) begin
        ref_written[i_err[src].parity] = ref_written[i_err[src].parity] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_level_r  <= '0;
      ref_wr_r     <= '0;
      ref_rd_r     <= '0;
      exp_errors_r <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        ref_level_r[parity] <= ref_level[parity] + ref_written[parity];
        ref_wr_r[parity]    <= ref_wr_r[parity] + SEQ_W'(ref_written[parity]);
        ref_rd_r[parity]    <= ref_rd_r[parity] + SEQ_W'(ref_pop[parity]);
      end
      if (beat_take && (beat_r == last_pix)) begin
        exp_errors_r <= (LEVEL_W + 1)'(ref_level[pkt_parity_r]);
      end
    end
  end

  // ===========================================================================
  // Watched error event
  // ===========================================================================
  logic                   err_armed_r;
  logic                   err_watch_parity_r;
  logic       [SEQ_W-1:0] err_watch_index_r;
  err_event_t             err_watch_r;
  logic                   err_watch_out;
  logic                   err_watch_ok;
  logic       [     15:0] errors_checked_r;

  assign err_watch_out = err_armed_r && ref_pop[err_watch_parity_r]
                         && (ref_rd_r[err_watch_parity_r] == err_watch_index_r);
  assign err_watch_ok = (o_tdata[123:120] == err_watch_r.source)
                        && (o_tdata[119:112] == err_watch_r.code)
                        && (o_tdata[111:105] == err_watch_r.pixel)
                        && (o_tdata[104] == err_watch_r.pixel_ok)
                        && (o_tdata[103:96] == err_watch_r.unit)
                        && (o_tdata[95:64] == err_watch_r.info)
                        && (pkt_parity_r == err_watch_parity_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_armed_r        <= 1'b0;
      err_watch_parity_r <= 1'b0;
      err_watch_index_r  <= '0;
      err_watch_r        <= '0;
      errors_checked_r   <= '0;
    end else if (err_watch_out) begin
      err_armed_r      <= 1'b0;
      errors_checked_r <= errors_checked_r + 1'b1;
    end else if (!err_armed_r && i_err_watch && (int'(i_err_watch_src) < NUM_ERR_SRC)
                 && err_write[i_err_watch_src]) begin
      err_armed_r <= 1'b1;
      err_watch_parity_r <= i_err[i_err_watch_src].parity;
      err_watch_index_r  <= ref_wr_r[i_err[i_err_watch_src].parity]
                            + SEQ_W'(err_rank[i_err_watch_src]);
      err_watch_r <= i_err[i_err_watch_src];
    end
  end

  // ===========================================================================
  // Watched pixel record
  // ===========================================================================
  logic                         armed_r;
  logic                         watch_done_r;
  logic       [    PIXEL_W-1:0] watch_pixel_r;
  logic       [   ROWCNT_W-1:0] watch_row_r;
  logic       [    FOUND_W-1:0] watch_found_r;
  echo_rec_t  [MAX_WINDOWS-1:0] watch_echo_r;
  logic       [  AMBIENT_W-1:0] watch_ambient_r;
  pix_flags_t                   watch_flags_r;
  pix_totals_t                  watch_totals_r;
  logic       [MAX_WINDOWS-1:0] watch_retro_r;
  logic       [GHOST_CNT_W-1:0] watch_ghosts_r;
  logic       [MAX_WINDOWS-1:0] watch_retro;
  logic                         watch_beat2;
  logic                         watch_end;
  logic                         record2_ok;
  logic                         watch_first;
  logic                         watch_item;
  logic                         watch_beat0;
  logic                         watch_beat1;
  logic                         record0_ok;
  logic                         record1_ok;
  logic       [    FOUND_W-1:0] watch_count;
  pix_flags_t                   watch_flags;
  logic       [           15:0] records_checked_r;

  assign watch_first = !armed_r && i_watch && item_take && item_pixel_ok
                       && !pix_open_r[i_echo.pixel];
  assign watch_item = armed_r && !watch_done_r && item_take && (i_echo.pixel == watch_pixel_r);
  assign watch_beat0 = armed_r && beat_take && (out_rows_r == watch_row_r) && is_pixel
                       && (pix_r == (PIXEL_W + 1)'(watch_pixel_r)) && (phase_r == 2'd0);
  assign watch_beat1 = armed_r && beat_take && (out_rows_r == watch_row_r) && is_pixel
                       && (pix_r == (PIXEL_W + 1)'(watch_pixel_r)) && (phase_r == 2'd1);
  assign watch_beat2 = armed_r && beat_take && (out_rows_r == watch_row_r) && is_pixel
                       && (pix_r == (PIXEL_W + 1)'(watch_pixel_r)) && (phase_r == 2'd2);
  assign watch_end   = pkt_three_r ? watch_beat2 : watch_beat1;

  always_comb begin
    watch_count = (int'(watch_found_r) > NUM_ECHOES) ? FOUND_W'(NUM_ECHOES) : watch_found_r;
    watch_flags = watch_flags_r;
    if (int'(watch_found_r) > NUM_ECHOES) begin
      watch_flags.truncated = 1'b1;
    end
    record0_ok = watch_done_r && (o_tdata[120:118] == watch_count)
                 && (o_tdata[51:0] == ((watch_count > 0) ? watch_echo_r[0] : '0))
                 && (o_tdata[103:52] == ((watch_count > 1) ? watch_echo_r[1] : '0));
    record1_ok = (o_tdata[127:112] == watch_ambient_r) && (o_tdata[111:104] == watch_flags)
                 && (o_tdata[51:0] == ((watch_count > 2) ? watch_echo_r[2] : '0))
                 && (o_tdata[103:52] == ((watch_count > 3) ? watch_echo_r[3] : '0));
    for (int slot = 0; slot < MAX_WINDOWS; slot++) begin
      watch_retro[slot] = (slot < int'(watch_count)) && watch_retro_r[slot];
    end
    record2_ok = (o_tdata[127:121] == watch_pixel_r) && (o_tdata[63:0] == watch_totals_r)
                 && (o_tdata[STREAM_TOT_GHOSTS_LSB+:GHOST_CNT_W+MAX_WINDOWS]
                     == (pkt_ghost_r ? {watch_retro, watch_ghosts_r} : '0));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r           <= 1'b0;
      watch_done_r      <= 1'b0;
      watch_pixel_r     <= '0;
      watch_row_r       <= '0;
      watch_found_r     <= '0;
      watch_echo_r      <= '0;
      watch_ambient_r   <= '0;
      watch_flags_r     <= '0;
      watch_totals_r    <= '0;
      watch_retro_r     <= '0;
      watch_ghosts_r    <= '0;
      records_checked_r <= '0;
    end else if (watch_end) begin
      armed_r           <= 1'b0;
      records_checked_r <= records_checked_r + 1'b1;
    end else if (watch_first || watch_item) begin
      armed_r         <= 1'b1;
      watch_done_r    <= i_echo.pix_last;
      watch_pixel_r   <= i_echo.pixel;
      watch_ambient_r <= i_echo.ambient;
      watch_totals_r  <= i_echo.totals;
      watch_ghosts_r  <= i_echo.ghosts;
      if (watch_first) begin
        watch_row_r <= in_rows_r;
        watch_found_r <= FOUND_W'(i_echo.found);
        watch_flags_r <= i_echo.flags;
        watch_echo_r <= '0;
        watch_echo_r[0] <= i_echo.echo;
        watch_retro_r <= '0;
        watch_retro_r[0] <= i_echo.retro;
      end else begin
        watch_flags_r <= watch_flags_r | i_echo.flags;
        if (i_echo.found && (int'(watch_found_r) <= NUM_ECHOES)) begin
          watch_found_r <= watch_found_r + 1'b1;
        end
        if (i_echo.found && (int'(watch_found_r) < MAX_WINDOWS)) begin
          watch_echo_r[watch_found_r[1:0]]  <= i_echo.echo;
          watch_retro_r[watch_found_r[1:0]] <= i_echo.retro;
        end
      end
    end
  end

  // ===========================================================================
  // Progress
  // ===========================================================================
  logic                  row_owed;
  logic [PROGRESS_W-1:0] progress_r;
  logic [PROGRESS_W-1:0] gap_r;

  assign row_owed = (fine_ends_r != out_rows_r) && (in_rows_r != out_rows_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !row_owed || !i_tready || (beat_take && o_tlast)) begin
      progress_r <= '0;
    end else if (progress_r != '1) begin
      progress_r <= progress_r + 1'b1;
    end
  end

  // cycles since the last accepted beat of an owed packet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !row_owed || !i_tready || beat_take) begin
      gap_r <= '0;
    end else if (gap_r != '1) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  assign o_packets         = 16'(stat_rows);
  assign o_records_checked = records_checked_r;
  assign o_errors_checked  = errors_checked_r;

  // ===========================================================================
  // Formatter state, for the invariants
  // ===========================================================================
  localparam logic [2:0] ST_HEADER = 3'd0;
  localparam logic [2:0] ST_PIX0 = 3'd1;
  localparam logic [2:0] ST_PIX1 = 3'd2;
  localparam logic [2:0] ST_PIX2 = 3'd3;
  localparam logic [2:0] ST_LAST = 3'd4;
  localparam logic [2:0] ST_ERROR = 3'd5;
  localparam logic [2:0] ST_CLOSE = 3'd6;
  localparam int ROW_INFO_W = 16 + 1 + 2 * SHOTS_W;

  logic       [        2:0]                 fmt_state;
  logic                                     fmt_tvalid;
  logic       [PIXEL_W-1:0]                 fmt_emit;
  logic       [LEVEL_W-1:0]                 fmt_err_left;
  logic       [LEVEL_W-1:0]                 fmt_err_sent;
  logic       [       15:0]                 fmt_row;
  logic                                     fmt_parity;
  logic                                     fmt_three;
  logic                                     fmt_ghost;
  logic       [        1:0][   SHOTS_W-1:0] fmt_coarse;
  logic       [        1:0][ROW_INFO_W-1:0] row_mem;
  logic                                     row_rd;
  logic                                     row_wr;
  logic       [        1:0]                 row_level;
  logic       [        1:0][   LEVEL_W-1:0] err_level;
  logic       [        1:0][ ERR_PTR_W-1:0] err_rd;
  logic       [        1:0][ ERR_PTR_W-1:0] err_wr;
  err_event_t [        1:0][ ERR_DEPTH-1:0] err_mem;

  assign fmt_state    = u_out_fmt.state_r;
  assign fmt_tvalid   = u_out_fmt.tvalid_r;
  assign fmt_emit     = u_out_fmt.emit_pix_r;
  assign fmt_err_left = u_out_fmt.err_left_r;
  assign fmt_err_sent = u_out_fmt.err_sent_r;
  assign fmt_row      = u_out_fmt.cur_row_r;
  assign fmt_parity   = u_out_fmt.cur_parity_r;
  assign fmt_three    = u_out_fmt.cur_three_r;
  assign fmt_ghost    = u_out_fmt.cur_ghost_r;
  assign fmt_coarse   = u_out_fmt.coarse_shots_r;
  assign row_mem      = u_out_fmt.u_row_fifo.mem_r;
  assign row_rd       = u_out_fmt.u_row_fifo.rd_ptr_r;
  assign row_wr       = u_out_fmt.u_row_fifo.wr_ptr_r;
  assign row_level    = u_out_fmt.u_row_fifo.level_r;

  for (genvar parity = 0; parity < 2; parity++) begin : g_err_view
    assign err_level[parity] = u_out_fmt.g_err_queue[parity].u_err_queue.level_r;
    assign err_rd[parity]    = u_out_fmt.g_err_queue[parity].u_err_queue.rd_ptr_r;
    assign err_wr[parity]    = u_out_fmt.g_err_queue[parity].u_err_queue.wr_ptr_r;
    assign err_mem[parity]   = u_out_fmt.g_err_queue[parity].u_err_queue.mem_r;
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================
  // inv_beat  : the output register and the beat count agree with the
  //             formatter state, and the packet fields with the current row
  // inv_rows  : queued rows and the packet in progress match the fine pass
  //             ends not yet sent, in order
  // inv_errq  : each error queue model matches its queue, the model one beat
  //             behind the queue
  // inv_watch : the watched error event sits unchanged at its place in the queue
  logic inv_beat;
  logic inv_rows;
  logic inv_errq;
  logic inv_err_watch;
  logic in_packet;

  assign in_packet = (fmt_state != ST_HEADER);

  always_comb begin
    int beat;
    int rec;
    int pix_end;
    int tail_base;
    beat      = int'(beat_r);
    rec       = fmt_three ? 3 : 2;
    pix_end   = rec * NUM_PIXELS;
    tail_base = pix_end + 1;
    inv_beat  = (fmt_state <= ST_CLOSE) && (int'(fmt_emit) < NUM_PIXELS)
                && (!fmt_ghost || fmt_three);

    // history of the stream
    if ((beat_take_q && !tvalid_q) || (stall_q != (tvalid_q && !beat_take_q))) begin
      inv_beat = 1'b0;
    end
    if (o_tvalid && (o_tlast != (fmt_state == ST_CLOSE))) begin
      inv_beat = 1'b0;
    end

    // register content and beat number in each state
    case (fmt_state)
      ST_HEADER: begin
        if (o_tvalid || (beat != 0)) inv_beat = 1'b0;
      end
      ST_PIX0: begin
        if (o_tvalid) begin
          if (beat != rec * int'(fmt_emit)) inv_beat = 1'b0;
          // the totals beat of the previous pixel waits in the register
          if ((fmt_emit != '0) && fmt_three && ((o_tdata[127:121] != fmt_emit - 1'b1)
                                                || !totals_shape_ok(o_tdata, fmt_ghost))) begin
            inv_beat = 1'b0;
          end
          if ((fmt_emit == '0) && ((beat_type != BEAT_HEADER) || (o_tdata[123:108] != fmt_row)
                                   || (o_tdata[107] != fmt_parity)
                                   || (o_tdata[STREAM_HDR_TOTALS_BEAT] != fmt_three)
                                   || (o_tdata[STREAM_HDR_GHOST_EN] != fmt_ghost)
                                   || !header_ghost_ok(o_tdata)
                                   || (!o_tdata[STREAM_HDR_COINC_EN] && (o_tdata[50:41] != '0))
                                   || (o_tdata[106:96] != end_coarse_r[out_rows_r[0]])
                                   || (o_tdata[95:85] != end_fine_r[out_rows_r[0]]))) begin
            inv_beat = 1'b0;
          end
        end else if (beat != rec * int'(fmt_emit) + 1) begin
          inv_beat = 1'b0;
        end
      end
      ST_PIX1: begin
        if (!o_tvalid || (beat != rec * int'(fmt_emit) + 1) || (o_tdata[127:121] != fmt_emit)
            || (o_tdata[117:110] != fmt_row[7:0])) begin
          inv_beat = 1'b0;
        end
      end
      ST_PIX2: begin
        if (!o_tvalid || !fmt_three || (beat != rec * int'(fmt_emit) + 2)) begin
          inv_beat = 1'b0;
        end
      end
      ST_LAST: begin
        if (!o_tvalid || (beat != pix_end) || (int'(fmt_emit) != NUM_PIXELS - 1)) begin
          inv_beat = 1'b0;
        end
        if (fmt_three && ((o_tdata[127:121] != fmt_emit)
                          || !totals_shape_ok(o_tdata, fmt_ghost))) begin
          inv_beat = 1'b0;
        end
      end
      ST_ERROR: begin
        if (!o_tvalid || (beat_type != BEAT_ERROR) || (fmt_err_left >= fmt_err_sent)
            || (int'(fmt_err_sent) > ERR_DEPTH)
            || (beat != pix_end + int'(fmt_err_sent) - int'(fmt_err_left))
            || (int'(exp_errors_r) != int'(fmt_err_sent))) begin
          inv_beat = 1'b0;
        end
      end
      default: begin
        if (!o_tvalid || (beat_type != BEAT_TRAILER) || (o_tdata[123:108] != fmt_row)
            || (o_tdata[107:92] != 16'(fmt_err_sent)) || (int'(fmt_err_sent) > ERR_DEPTH)
            || (beat != tail_base + int'(fmt_err_sent))
            || (int'(exp_errors_r) != int'(fmt_err_sent))) begin
          inv_beat = 1'b0;
        end
      end
    endcase

    // packet fields once the header has been accepted, and the record
    // position counters against the beat count
    if (beat >= 1) begin
      if ((pkt_row_r != fmt_row) || (pkt_parity_r != fmt_parity) || (pkt_three_r != fmt_three)
          || (pkt_ghost_r != fmt_ghost)
          || (int'(pkt_errors_r) != ((beat >= tail_base) ? beat - tail_base : 0))) begin
        inv_beat = 1'b0;
      end
      if (int'(phase_r) >= rec) inv_beat = 1'b0;
      if ((beat > pix_end) ? ((int'(pix_r) != NUM_PIXELS) || (phase_r != '0))
                           : (beat != 1 + rec * int'(pix_r) + int'(phase_r))) begin
        inv_beat = 1'b0;
      end
    end
  end

  // queued rows, the packet in progress first
  always_comb begin
    logic [ROWCNT_W-1:0] owed;
    logic [ROWCNT_W-1:0] index;
    owed = fine_ends_r - out_rows_r;
    inv_rows = (int'(owed) <= 2) && (int'(row_level) <= 2)
               && (owed == ROWCNT_W'(row_level) + ROWCNT_W'(in_packet))
               && (row_wr == (row_rd ^ row_level[0]))
               && (out_rows_r == ROWCNT_W'(closed_r + ROWCNT_W'(o_row_closed)))
               && (fmt_coarse == coarse_seen_r);
    if (in_packet && ((fmt_row != end_row_r[out_rows_r[0]])
                      || (fmt_parity != end_parity_r[out_rows_r[0]]))) begin
      inv_rows = 1'b0;
    end
    for (int entry = 0; entry < 2; entry++) begin
      index = out_rows_r + ROWCNT_W'(in_packet) + ROWCNT_W'(entry);
      if ((entry < int'(row_level))
          && ((row_mem[row_rd^entry[0]][ROW_INFO_W-1-:16] != end_row_r[index[0]])
              || (row_mem[row_rd^entry[0]][ROW_INFO_W-17] != end_parity_r[index[0]])
              || (row_mem[row_rd^entry[0]][2*SHOTS_W-1:SHOTS_W] != end_coarse_r[index[0]])
              || (row_mem[row_rd^entry[0]][SHOTS_W-1:0] != end_fine_r[index[0]]))) begin
        inv_rows = 1'b0;
      end
    end
  end

  // error queue models
  always_comb begin
    inv_errq = 1'b1;
    for (int parity = 0; parity < 2; parity++) begin
      if ((ref_level_r[parity] > LEVEL_W'(ERR_DEPTH)) || (ref_level[parity] != err_level[parity])
          || (err_wr[parity] != ERR_PTR_W'(ref_wr_r[parity]))
          || (err_rd[parity] != ERR_PTR_W'(ref_rd_r[parity] + SEQ_W'(ref_pop[parity])))
          || (SEQ_W'(ref_wr_r[parity] - ref_rd_r[parity]) != SEQ_W'(ref_level_r[parity]))) begin
        inv_errq = 1'b0;
      end
    end
    for (int parity = 0; parity < 2; parity++) begin
      if (ref_pop[parity] && (ref_level_r[parity] == '0)) inv_errq = 1'b0;
    end
    if (ref_pop != '0) begin
      if ((fmt_state != ST_ERROR) || (pkt_parity_r != fmt_parity)) inv_errq = 1'b0;
    end
    if ((fmt_state == ST_ERROR) && (fmt_err_left > err_level[fmt_parity])) begin
      inv_errq = 1'b0;
    end
  end

  // watched error event
  always_comb begin
    logic [SEQ_W-1:0] offset;
    offset        = err_watch_index_r - ref_rd_r[err_watch_parity_r];
    inv_err_watch = 1'b1;
    if (err_armed_r) begin
      if (int'(offset) >= int'(ref_level_r[err_watch_parity_r])
          || (err_watch_r.parity != err_watch_parity_r)) begin
        inv_err_watch = 1'b0;
      end
      if (((offset != '0) || !ref_pop[err_watch_parity_r])
          && (err_mem[err_watch_parity_r][ERR_PTR_W'(err_watch_index_r)] != err_watch_r)) begin
        inv_err_watch = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // p_stable      : a stalled beat holds its data and TLAST, and TVALID stays
  // p_header      : beat 0 is a header of the next queued row
  // p_header_cfg  : its record length and ghost fields are those of the row
  //                 set of its parity when it was loaded
  // p_pixel       : the pixel records, two or three beats each as the header
  //                 says, carry no TLAST and the pixels in order
  // p_tail        : later beats are error records, then one trailer with TLAST
  // p_trailer     : trailer row and sent count equal the packet's own
  // p_closed      : row closed pulse in the cycle after the trailer, its parity
  // p_record0/1/2 : watched pixel's record holds every item of that pixel
  // p_err_watch   : watched error event leaves in a packet of its own parity,
  //                 unchanged and in queue order
  // p_progress    : an owed packet ends within PROGRESS_BOUND ready cycles
  // p_gap         : an owed packet sends a beat within GAP_BOUND ready cycles
`ifdef FORMAL
  logic past_valid_r = 1'b0;
  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
  end

  // reach of the proof: packets with error records, each stalled at least once
  logic [1:0] cover_rows_r;
  logic       cover_stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cover_rows_r  <= '0;
      cover_stall_r <= 1'b0;
    end else begin
      if (stall_q) begin
        cover_stall_r <= 1'b1;
      end
      if (beat_take && is_trailer) begin
        cover_stall_r <= 1'b0;
        if (cover_stall_r && (pkt_errors_r != '0) && (cover_rows_r != '1)) begin
          cover_rows_r <= cover_rows_r + 1'b1;
        end
      end
    end
  end

  // reach of the interleaved order: coarse pass ends of both parities, then
  // the fine pass ends of both in consecutive cycles, and both packets sent
  logic [2:0] il_step_r;
  logic       il_parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      il_step_r   <= '0;
      il_parity_r <= 1'b0;
    end else begin
      unique case (il_step_r)
        3'd0: begin
          if (coarse_end && (fine_ends_r == closed_r)) begin
            il_step_r   <= 3'd1;
            il_parity_r <= i_pass_end_info.ctx.parity;
          end
        end
        3'd1: begin
          if (coarse_end && (i_pass_end_info.ctx.parity != il_parity_r)) il_step_r <= 3'd2;
        end
        3'd2: begin
          if (fine_end) begin
            il_step_r <= (i_pass_end_info.ctx.parity == il_parity_r) ? 3'd3 : 3'd0;
          end
        end
        3'd3: begin
          il_step_r <= (fine_end && (i_pass_end_info.ctx.parity != il_parity_r)) ? 3'd4 : 3'd0;
        end
        3'd4: begin
          if (beat_take && is_trailer) il_step_r <= 3'd5;
        end
        3'd5: begin
          if (beat_take && is_trailer) il_step_r <= 3'd6;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (past_valid_r && i_rst_n) begin
      c_one_row : cover (cover_rows_r == 2'd1);
      c_two_rows : cover (cover_rows_r == 2'd2);
      c_interleaved : cover (il_step_r == 3'd6);
      c_ghost_record : cover (watch_beat2 && pkt_ghost_r && (watch_retro != '0)
                              && (watch_ghosts_r != '0));
    end
  end

  // input contract
  always_comb begin
    if (!past_valid_r) begin
      assume (!i_rst_n);
    end
    if (i_valid && o_ready) begin
      assume (item_order_ok);
    end
    if (fine_end) begin
      assume (pass_end_ok);
    end
  end

  // the formatter's own framing checks count beats alike
  logic inv_own;

  assign inv_own = (u_out_fmt.formal_beat == 16'(beat_r)) && (u_out_fmt.formal_stall == stall_q)
                   && (u_out_fmt.formal_three == pkt_three_r)
                   && (u_out_fmt.formal_ghost == pkt_ghost_r)
                   && (u_out_fmt.formal_phase == phase_r) && (u_out_fmt.formal_pix == pix_r)
                   && (!stall_q || ((u_out_fmt.formal_data == tdata_q)
                                    && (u_out_fmt.formal_last == tlast_q)));

  always_ff @(posedge i_clk) begin
    if (past_valid_r && i_rst_n && (CHECKS[0] || CHECKS[2])) begin
      inv_beat_a : assert (inv_beat);
      inv_rows_a : assert (inv_rows);
      inv_errq_a : assert (inv_errq);
      inv_own_a : assert (inv_own);
    end
    if (past_valid_r && i_rst_n && CHECKS[2]) begin
      inv_err_watch_a : assert (inv_err_watch);
    end
  end

  always_ff @(posedge i_clk) begin
    if (past_valid_r && i_rst_n && CHECKS[0]) begin
      if (stall_q) begin
        p_stable : assert (o_tvalid && (o_tdata == tdata_q) && (o_tlast == tlast_q));
      end
      if (beat_take && is_header) begin
        p_header : assert (header_ok);
      end
      if (header_new) begin
        p_header_cfg : assert (header_cfg_ok);
      end
      if (beat_take && is_pixel) begin
        p_pixel : assert (pixel_ok);
      end
      if (beat_take && is_tail) begin
        p_tail : assert (tail_ok);
      end
      if (beat_take && is_trailer) begin
        p_trailer : assert (trailer_ok);
      end
      p_closed :
      assert ((o_row_closed == trailer_take_q)
                         && (!o_row_closed || (o_row_closed_parity == trailer_parity_q)));
    end
    if (past_valid_r && i_rst_n && CHECKS[1]) begin
      if (watch_beat0) begin
        p_record0 : assert (record0_ok);
      end
      if (watch_beat1) begin
        p_record1 : assert (record1_ok);
      end
      if (watch_beat2) begin
        p_record2 : assert (record2_ok);
      end
    end
    if (past_valid_r && i_rst_n && CHECKS[2] && err_watch_out) begin
      p_err_watch : assert (err_watch_ok);
    end
    if (past_valid_r && i_rst_n && CHECKS[3]) begin
      p_progress : assert (int'(progress_r) < PROGRESS_BOUND);
      p_gap : assert (int'(gap_r) < GAP_BOUND);
    end
  end
`else
  int fails = 0;

  m_item_order :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && o_ready |-> item_order_ok)
  else begin
    fails++;
    $error("item out of the input order");
  end
  m_pass_end :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) fine_end |-> pass_end_ok)
  else begin
    fails++;
    $error("fine pass end with two rows open");
  end

  p_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tvalid && !i_tready |=> o_tvalid && $stable(
    o_tdata
  ) && $stable(
    o_tlast
  ))
  else begin
    fails++;
    $error("stalled beat changed or withdrawn");
  end
  p_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_take && is_header |-> header_ok)
  else begin
    fails++;
    $error("beat 0 is not the header of the next row");
  end
  p_header_cfg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_new |-> header_cfg_ok)
  else begin
    fails++;
    $error("header record length or ghost fields differ from the row set of its parity");
  end
  p_pixel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_take && is_pixel |-> pixel_ok)
  else begin
    fails++;
    $error("pixel beat %0d out of order or with TLAST", beat_r);
  end
  p_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_take && is_tail |-> tail_ok)
  else begin
    fails++;
    $error("beat after the pixel records is no error record or trailer");
  end
  p_trailer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_take && is_trailer |-> trailer_ok)
  else begin
    fails++;
    $error("trailer row or sent count wrong");
  end
  p_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_row_closed == trailer_take_q) && (!o_row_closed || (o_row_closed_parity == trailer_parity_q)))
  else begin
    fails++;
    $error("row closed pulse does not follow the trailer");
  end
  p_record0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_beat0 |-> record0_ok)
  else begin
    fails++;
    $error("watched record, first beat wrong");
  end
  p_record1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_beat1 |-> record1_ok)
  else begin
    fails++;
    $error("watched record, second beat wrong");
  end
  p_record2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_beat2 |-> record2_ok)
  else begin
    fails++;
    $error("watched record, totals beat wrong");
  end
  p_err_watch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_watch_out |-> err_watch_ok)
  else begin
    fails++;
    $error("watched error event changed, out of order or in the other parity");
  end
  p_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(progress_r) < PROGRESS_BOUND)
  else begin
    fails++;
    $error("owed packet not ended within %0d ready cycles", PROGRESS_BOUND);
  end
  a_inv_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_beat)
  else begin
    fails++;
    $error("output register or beat count disagrees with the formatter state");
  end
  a_inv_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_rows)
  else begin
    fails++;
    $error("queued rows disagree with the fine pass ends");
  end
  a_inv_errq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_errq)
  else begin
    fails++;
    $error("error queue model disagrees with the queue");
  end
  a_inv_err_watch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_err_watch)
  else begin
    fails++;
    $error("watched error event changed in its queue");
  end
  p_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(gap_r) < GAP_BOUND)
  else begin
    fails++;
    $error("owed packet idle for %0d ready cycles", GAP_BOUND);
  end
`endif

endmodule
