// =============================================================================
// mlh_zoom.sv : fine window placement and zoom table
// =============================================================================

module mlh_zoom
  import mlh_pkg::*;
#(
    parameter int NUM_PIXELS   = 128,
    parameter int PIX_PER_BANK = 16,
    parameter int NUM_ECHOES   = 4
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input row_cfg_t [1:0] i_row_cfg,

    input logic         i_valid,
    input zoom_result_t i_result,

    output zoom_pixel_t [1:0][NUM_BANKS-1:0][PIX_PER_BANK-1:0] o_zoom_table,
    output logic                                               o_zoom_done
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Times are signed steps, wide enough for the coarse range of any register
  // value, so that no intermediate wraps.
  localparam int TIME_W = 19;
  localparam int NWIN = NUM_ECHOES;
  localparam int NSTAGE = 3 * (NWIN - 1);
  localparam int COUNT_W = $clog2(NUM_PIXELS + 1);
  localparam int LPIX_USE = (PIX_PER_BANK > 1) ? $clog2(PIX_PER_BANK) : 1;
  localparam int SPAN_W = FINE_BINS_W + 3;  // fine bins << fine width
  localparam int END_W = COARSE_BINS_W + 7;  // coarse bins << coarse shift

  typedef logic signed [TIME_W-1:0] time_t;

  // one pixel on its way through placement
  typedef struct packed {
    logic [NWIN-1:0]           live;       // active, then placed once resolved
    logic [NWIN-1:0]           retro;
    time_t [NWIN-1:0]          start;
    time_t [NWIN-1:0]          centre;
    logic [NWIN-1:0][NWIN-1:0] above;      // above[i][j]: centre i > centre j
    logic [SPAN_W-1:0]         span;
    logic [END_W-1:0]          range_end;
    time_t                     lo;         // gap of the window in work
    time_t                     hi;
    time_t                     hi_start;
    logic [LPIX_W-1:0]         lpix;
    logic [BANK_W-1:0]         bank;
    logic                      parity;
    logic [SHOTS_W-1:0]        denom;
    logic [CBIN_W-1:0]         ambient;
    logic [PIX_TOTAL_W-1:0]    reject;
    logic [PIX_TOTAL_W-1:0]    oow;
    pix_flags_t                flags;
    logic [GHOST_CNT_W-1:0]    ghosts;
  } pixel_t;

  // ---------------------------------------------------------------------------
  // Capture
  // ---------------------------------------------------------------------------
  logic         cap_valid_r;
  zoom_result_t cap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
    end else begin
      cap_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    cap_r <= i_result;
  end

  // ---------------------------------------------------------------------------
  // Centre and configuration
  // ---------------------------------------------------------------------------
  logic   [COARSE_BINS_W-1:0] coarse_bins;
  logic   [              1:0] coarse_width;
  logic   [  FINE_BINS_W-1:0] fine_bins;
  logic   [              1:0] fine_width;
  logic   [              2:0] num_windows;
  logic   [              2:0] num_use;
  logic                       centre_valid_r;
  pixel_t                     centre_r;
  time_t  [         NWIN-1:0] raw_start_r;

  assign coarse_bins  = i_row_cfg[cap_r.parity].coarse_bins;
  assign coarse_width = i_row_cfg[cap_r.parity].coarse_width;
  assign fine_bins    = i_row_cfg[cap_r.parity].fine_bins;
  assign fine_width   = i_row_cfg[cap_r.parity].fine_width;
  assign num_windows  = i_row_cfg[cap_r.parity].num_windows;
  assign num_use      = (32'(num_windows) < NWIN) ? num_windows : 3'(NWIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      centre_valid_r <= 1'b0;
    end else begin
      centre_valid_r <= cap_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    time_t span;
    logic [END_W-1:0] range_end;
    time_t centre;

    span      = time_t'(fine_bins) << fine_width;
    range_end = END_W'(coarse_bins) << (3'd4 + 3'(coarse_width));

    centre_r           <= '0;
    centre_r.span      <= SPAN_W'(span);
    centre_r.range_end <= range_end;
    centre_r.lpix      <= cap_r.lpix;
    centre_r.bank      <= cap_r.bank;
    centre_r.parity    <= cap_r.parity;
    centre_r.denom     <= cap_r.denom;
    centre_r.ambient   <= cap_r.ambient;
    centre_r.reject    <= cap_r.reject;
    centre_r.oow       <= cap_r.oow;
    centre_r.flags     <= cap_r.flags;
    centre_r.ghosts    <= cap_r.ghosts;
    for (int win = 0; win < NWIN; win++) begin
      centre = (time_t'(cap_r.cands[win].bin) << (3'd4 + 3'(coarse_width)))
             + (time_t'(8) << coarse_width);
      centre_r.centre[win] <= centre;
      centre_r.live[win]   <= (win < 32'(num_use)) && cap_r.cands[win].valid && (cap_r.denom != '0);
      centre_r.retro[win]  <= cap_r.cands[win].retro;
      raw_start_r[win]     <= centre - (span >>> 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Clip to the coarse range
  // ---------------------------------------------------------------------------
  logic   clip_valid_r;
  pixel_t clip_r;
  time_t  centre_limit;

  assign centre_limit = time_t'(centre_r.range_end) - time_t'(centre_r.span);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clip_valid_r <= 1'b0;
    end else begin
      clip_valid_r <= centre_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    clip_r <= centre_r;
    for (int win = 0; win < NWIN; win++) begin
      if (raw_start_r[win] < 0) begin
        clip_r.start[win] <= '0;
      end else if (raw_start_r[win] > centre_limit) begin
        clip_r.start[win] <= centre_limit;
      end else begin
        clip_r.start[win] <= raw_start_r[win];
      end
      for (int other = 0; other < NWIN; other++) begin
        clip_r.above[win][other] <= centre_r.centre[win] > centre_r.centre[other];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window 0 is final here
  // ---------------------------------------------------------------------------
  logic   [NSTAGE:0] stage_valid_r;
  pixel_t [NSTAGE:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r[0] <= 1'b0;
    end else begin
      stage_valid_r[0] <= clip_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_r[0] <= clip_r;
  end

  // ---------------------------------------------------------------------------
  // Overlap resolution, three stages a window
  // ---------------------------------------------------------------------------
  for (genvar win = 1; win < NWIN; win++) begin : g_win
    localparam int GAP = 3 * win - 2;
    localparam int PLACE = 3 * win - 1;
    localparam int ENDS = 3 * win;

    // nearest placed neighbours on each side of the centre
    pixel_t            prev;
    logic   [NWIN-1:0] left;
    logic   [NWIN-1:0] right;
    logic   [NWIN-1:0] near_left;
    logic   [NWIN-1:0] near_right;
    time_t             lo;
    time_t             hi;
    time_t             hi_start;
    time_t             left_start;
    time_t             right_start;

    assign prev = stage_r[GAP-1];

    always_comb begin
      left       = '0;
      right      = '0;
      near_left  = '0;
      near_right = '0;
      for (int other = 0; other < win; other++) begin
        left[other]  = prev.live[other] && prev.above[win][other];
        right[other] = prev.live[other] && !prev.above[win][other];
      end
      for (int other = 0; other < win; other++) begin
        near_left[other]  = left[other];
        near_right[other] = right[other];
        for (int rival = 0; rival < win; rival++) begin
          if (rival != other && left[rival] && prev.above[rival][other]) begin
            near_left[other] = 1'b0;
          end
          if (rival != other && right[rival] && prev.above[other][rival]) begin
            near_right[other] = 1'b0;
          end
        end
      end
      left_start  = '0;
      right_start = '0;
      for (int other = 0; other < win; other++) begin
        left_start  = left_start | (near_left[other] ? prev.start[other] : '0);
        right_start = right_start | (near_right[other] ? prev.start[other] : '0);
      end
      lo       = (near_left == '0) ? '0 : left_start + time_t'(prev.span);
      hi       = (near_right == '0) ? time_t'(prev.range_end) : right_start;
      hi_start = hi - time_t'(prev.span);
    end

    always_ff @(posedge i_clk) begin
      stage_r[GAP]          <= prev;
      stage_r[GAP].lo       <= lo;
      stage_r[GAP].hi       <= hi;
      stage_r[GAP].hi_start <= hi_start;
    end

    // placed only with the centre in the gap and room for the whole span
    pixel_t gap;
    logic   fits;

    assign gap = stage_r[GAP];
    assign fits = (gap.centre[win] >= gap.lo) && (gap.centre[win] < gap.hi)
               && (gap.hi_start >= gap.lo);

    always_ff @(posedge i_clk) begin
      stage_r[PLACE]           <= gap;
      stage_r[PLACE].live[win] <= gap.live[win] && fits;
      if (gap.start[win] < gap.lo) begin
        stage_r[PLACE].start[win] <= gap.lo;
      end else if (gap.start[win] > gap.hi_start) begin
        stage_r[PLACE].start[win] <= gap.hi_start;
      end else begin
        stage_r[PLACE].start[win] <= gap.start[win];
      end
    end

    // Registered once more to keep three stages a window, so the table is
    // written at its stated edge.
    always_ff @(posedge i_clk) begin
      stage_r[ENDS] <= stage_r[PLACE];
    end

    for (genvar step = GAP; step <= ENDS; step++) begin : g_valid
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          stage_valid_r[step] <= 1'b0;
        end else begin
          stage_valid_r[step] <= stage_valid_r[step-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table write
  // ---------------------------------------------------------------------------
  pixel_t      done_pixel;
  logic        write;
  zoom_pixel_t entry;

  assign done_pixel = stage_r[NSTAGE];
  assign write      = stage_valid_r[NSTAGE];

  always_comb begin
    entry               = '0;
    entry.coarse_denom  = done_pixel.denom;
    entry.ambient       = done_pixel.ambient;
    entry.coarse_reject = done_pixel.reject;
    entry.coarse_oow    = done_pixel.oow;
    entry.coarse_flags  = done_pixel.flags;
    entry.ghosts        = done_pixel.ghosts;
    for (int win = 0; win < NWIN; win++) begin
      if (done_pixel.live[win]) begin
        entry.windows[win].valid = 1'b1;
        entry.windows[win].start = done_pixel.start[win][STAMP_W-1:0];
        entry.windows[win].retro = done_pixel.retro[win];
      end
    end
  end

  // table flops are not reset, an entry is defined once its pixel is written
  zoom_pixel_t [1:0][NUM_BANKS-1:0][PIX_PER_BANK-1:0] table_r;

  always_ff @(posedge i_clk) begin
    if (write) begin
      table_r[done_pixel.parity][done_pixel.bank][done_pixel.lpix[LPIX_USE-1:0]] <= entry;
    end
  end

  assign o_zoom_table = table_r;

  // ---------------------------------------------------------------------------
  // Row completion, counted per parity
  // ---------------------------------------------------------------------------
  logic [1:0][COUNT_W-1:0] count_r;
  logic                    done_r;
  logic                    row_full;

  assign row_full = (count_r[done_pixel.parity] == COUNT_W'(NUM_PIXELS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      done_r  <= 1'b0;
    end else begin
      done_r <= write && row_full;
      if (write) begin
        count_r[done_pixel.parity] <= row_full ? '0 : count_r[done_pixel.parity] + 1'b1;
      end
    end
  end

  assign o_zoom_done = done_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_lpix_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_valid_r |-> 32'(cap_r.lpix) < PIX_PER_BANK);
  a_ghost_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_valid_r |-> 32'(cap_r.ghosts) <= NUM_CANDS);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_zoom_done |=> !o_zoom_done);

  // placed windows hold their centre, stay in range and never overlap
  for (genvar win = 0; win < NWIN; win++) begin : g_check
    a_holds_centre :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write && done_pixel.live[win] |->
        done_pixel.start[win] <= done_pixel.centre[win]
        && done_pixel.centre[win] < done_pixel.start[win] + time_t'(done_pixel.span));
    a_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write && done_pixel.live[win] |->
        done_pixel.start[win] >= 0
        && done_pixel.start[win] <= time_t'(done_pixel.range_end) - time_t'(done_pixel.span));
    for (genvar other = 0; other < win; other++) begin : g_pair
      a_disjoint :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write && done_pixel.live[win] && done_pixel.live[other] |->
          done_pixel.start[win] >= done_pixel.start[other] + time_t'(done_pixel.span)
          || done_pixel.start[other] >= done_pixel.start[win] + time_t'(done_pixel.span));
    end
  end
`endif

endmodule
