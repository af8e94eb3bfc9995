// =============================================================================
// mlh_readout_seq.sv : lockstep readout and clear of the banks
// =============================================================================

module mlh_readout_seq
  import mlh_pkg::*;
  import mlh_accum_pkg::*;
#(
    parameter int NUM_PIXELS   = 128,
    parameter int PIX_PER_BANK = NUM_PIXELS / NUM_BANKS,
    parameter int SUB_DEPTH    = PIX_PER_BANK * COARSE_WORDS / NUM_SUBS
) (
    input logic i_clk,
    input logic i_rst_n,

    input row_cfg_t   [1:0] i_row_cfg,
    input logic             i_pass_end,
    input pass_info_t       i_pass_end_info,

    // pixel state of the passes
    input logic        [          1:0][   SHOTS_W-1:0]                   i_valid_shots,
    input logic        [          1:0][NUM_PIXELS-1:0][     SHOTS_W-1:0] i_discards,
    input logic        [          1:0][NUM_PIXELS-1:0]                   i_pix_overrun,
    input logic        [          1:0][NUM_PIXELS-1:0]                   i_pix_link,
    input logic        [NUM_BANKS-1:0][           1:0][PIX_PER_BANK-1:0] i_saturated,
    input logic        [NUM_BANKS-1:0][1:0][PIX_PER_BANK-1:0][OOW_W-1:0] i_oow_total,
    input logic        [          1:0][NUM_PIXELS-1:0][PIX_TOTAL_W-1:0] i_reject,
    input zoom_pixel_t [          1:0][ NUM_BANKS-1:0][PIX_PER_BANK-1:0] i_zoom,

    // bank command
    output logic                         o_rd_valid,
    output logic                         o_rd_clear,
    output logic                         o_rd_half,
    output logic       [WORD_ADDR_W-1:0] o_rd_addr,
    output lane_item_t                   o_rd_meta,

    // items leaving the banks
    input  logic       [NUM_BANKS-1:0] i_item_valid,
    input  lane_item_t [NUM_BANKS-1:0] i_item,
    input  logic                       i_lanes_ready,
    output pix_ctx_t   [NUM_BANKS-1:0] o_item_ctx,

    output logic [1:0] o_half_clear,
    output logic       o_busy
);

  localparam int ROW_W = (SUB_DEPTH > 1) ? $clog2(SUB_DEPTH) : 1;
  localparam int LPIX_USED_W = (PIX_PER_BANK > 1) ? $clog2(PIX_PER_BANK) : 1;
  localparam int ITEM_WORD_W = BIN_IDX_W - 1;  // word in a pixel or window
  localparam int WORDS_W = BIN_IDX_W;  // word count, up to 256
  localparam int CTX_W = $bits(pix_ctx_t) * NUM_BANKS;

  // The schedule has at most one readout running and one waiting, because a
  // pass starts only once the readout of its half two passes back has left
  // the lanes. The second entry is margin.
  localparam int PASS_QUEUE_DEPTH = 2;
  localparam int PASS_QUEUE_W = $clog2(PASS_QUEUE_DEPTH + 1);

  typedef enum logic [2:0] {
    ST_INIT,
    ST_IDLE,
    ST_PREP,
    ST_READ,
    ST_DRAIN
  } state_e;

  // ---------------------------------------------------------------------------
  // Per-bank views of the pixel arrays
  // ---------------------------------------------------------------------------
  logic [1:0][NUM_BANKS-1:0][PIX_PER_BANK-1:0][SHOTS_W-1:0] bank_discards;
  logic [1:0][NUM_BANKS-1:0][PIX_PER_BANK-1:0]              bank_overrun;
  logic [1:0][NUM_BANKS-1:0][PIX_PER_BANK-1:0]              bank_link;
  logic [1:0][NUM_BANKS-1:0][PIX_PER_BANK-1:0][PIX_TOTAL_W-1:0] bank_reject;

  for (genvar half = 0; half < 2; half++) begin : g_view_half
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_view_bank
      for (genvar lpix = 0; lpix < PIX_PER_BANK; lpix++) begin : g_view_pix
        assign bank_discards[half][bank][lpix] = i_discards[half][lpix*NUM_BANKS+bank];
        assign bank_overrun[half][bank][lpix]  = i_pix_overrun[half][lpix*NUM_BANKS+bank];
        assign bank_link[half][bank][lpix]     = i_pix_link[half][lpix*NUM_BANKS+bank];
        assign bank_reject[half][bank][lpix]   = i_reject[half][lpix*NUM_BANKS+bank];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass end queue
  // ---------------------------------------------------------------------------
  pass_info_t                    queue_head;
  logic                          queue_full;
  logic                          queue_empty;
  logic                          queue_pop;
  logic       [PASS_QUEUE_W-1:0] queue_level;

  mlh_fifo #(
      .WIDTH($bits(pass_info_t)),
      .DEPTH(PASS_QUEUE_DEPTH)
  ) u_pass_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_pass_end),
      .i_data (i_pass_end_info),
      .o_full (queue_full),
      .i_pop  (queue_pop),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_level(queue_level)
  );

  // ---------------------------------------------------------------------------
  // Context buffer, one entry for each item on its way to the lanes
  // ---------------------------------------------------------------------------
  // It is pushed with every read and popped with the banks' item buffers, so
  // its head is the context of the item at the bank outputs.
  logic                                ctx_push;
  logic                                ctx_full;
  logic                                ctx_empty;
  logic                                ctx_pop;
  logic     [$clog2(ITEM_DEPTH+1)-1:0] ctx_level;
  pix_ctx_t [           NUM_BANKS-1:0] pix_ctx_r;

  assign ctx_pop = i_item_valid[0] && i_lanes_ready;

  mlh_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(ITEM_DEPTH)
  ) u_ctx_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ctx_push),
      .i_data (pix_ctx_r),
      .o_full (ctx_full),
      .i_pop  (ctx_pop),
      .o_data (o_item_ctx),
      .o_empty(ctx_empty),
      .o_level(ctx_level)
  );

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------
  state_e                        state_r;
  logic                          half_r;
  pass_ctx_t                     ctx_r;
  logic                          fine_r;
  logic      [        ROW_W-1:0] row_r;
  logic      [  LPIX_USED_W-1:0] lpix_r;
  logic      [        WIN_W-1:0] win_r;
  logic      [  ITEM_WORD_W-1:0] word_r;
  logic      [      WORDS_W-1:0] words_r;
  logic      [              2:0] wins_r;
  logic      [COARSE_BINS_W-1:0] bins_r;
  logic      [              1:0] drain_r;
  logic      [              1:0] clear_done_r;

  // ---------------------------------------------------------------------------
  // Readout geometry of the queued pass
  // ---------------------------------------------------------------------------
  row_cfg_t                      head_cfg;
  logic                          head_fine;
  logic      [COARSE_BINS_W-1:0] head_bins;
  logic      [      WORDS_W-1:0] head_words;
  logic      [              2:0] head_wins;
  logic                          head_empty;

  always_comb begin
    head_cfg  = i_row_cfg[queue_head.ctx.parity];
    head_fine = (queue_head.ctx.pass == PASS_FINE);
    if (head_fine) begin
      head_bins = COARSE_BINS_W'(head_cfg.fine_bins);
      if (head_cfg.fine_bins > FINE_BINS_W'(FINE_BINS_MAX)) begin
        head_bins = COARSE_BINS_W'(FINE_BINS_MAX);
      end
      head_wins = (head_cfg.num_windows > 3'(MAX_WINDOWS)) ? 3'(MAX_WINDOWS) : head_cfg.num_windows;
    end else begin
      head_bins = head_cfg.coarse_bins;
      if (head_cfg.coarse_bins > COARSE_BINS_W'(COARSE_BINS_MAX)) begin
        head_bins = COARSE_BINS_W'(COARSE_BINS_MAX);
      end
      head_wins = 3'd1;
    end
    head_words = WORDS_W'((head_bins + 1'b1) >> 1);
    head_empty = (head_words == '0) || (head_wins == '0);
  end

  // ---------------------------------------------------------------------------
  // Next read
  // ---------------------------------------------------------------------------
  logic       [WORD_ADDR_W-1:0] next_addr;
  logic                         word_last;
  logic                         win_last;
  logic                         pix_last;
  logic                         sub_clash;
  logic                         issue;
  lane_item_t                   next_meta;

  always_comb begin
    if (fine_r) begin
      next_addr = WORD_ADDR_W'({LPIX_W'(lpix_r), win_r, word_r[4:0]});
    end else begin
      next_addr = WORD_ADDR_W'({LPIX_W'(lpix_r), word_r});
    end
    next_addr[SUB_W-1:0] = next_addr[SUB_W-1:0] ^ word_swap(LPIX_W'(lpix_r));
    word_last            = (WORDS_W'(word_r) == words_r - 1'b1);
    win_last             = !fine_r || (3'(win_r) == wins_r - 1'b1);
    pix_last             = word_last && win_last;

    next_meta            = '0;
    next_meta.bin_ok[0]  = (COARSE_BINS_W'({word_r, 1'b0}) < bins_r);
    next_meta.bin_ok[1]  = (COARSE_BINS_W'({word_r, 1'b1}) < bins_r);
    next_meta.lpix       = LPIX_W'(lpix_r);
    next_meta.window     = fine_r ? win_r : '0;
    next_meta.word       = word_r;
    next_meta.first      = (word_r == '0);
    next_meta.last       = word_last;
    next_meta.pix_last   = pix_last;
    next_meta.ctx        = ctx_r;
  end

  // a read may not follow a read of the same sub-bank, whose clear is due now
  assign sub_clash = o_rd_valid && (o_rd_addr[SUB_W-1:0] == next_addr[SUB_W-1:0]);
  assign issue     = (state_r == ST_READ) && !ctx_full && !sub_clash;
  assign ctx_push  = issue;

  assign queue_pop = (state_r == ST_IDLE) && !queue_empty && ctx_empty;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_INIT;
      half_r       <= 1'b0;
      ctx_r        <= '0;
      fine_r       <= 1'b0;
      row_r        <= '0;
      lpix_r       <= '0;
      win_r        <= '0;
      word_r       <= '0;
      words_r      <= '0;
      wins_r       <= '0;
      bins_r       <= '0;
      drain_r      <= '0;
      clear_done_r <= '0;
    end else begin
      clear_done_r <= '0;
      case (state_r)
        ST_INIT: begin
          row_r <= row_r + 1'b1;
          if (row_r == ROW_W'(SUB_DEPTH - 1)) begin
            clear_done_r[half_r] <= 1'b1;
            half_r               <= 1'b1;
            if (half_r) begin
              state_r <= ST_IDLE;
            end
          end
        end

        ST_IDLE: begin
          if (queue_pop) begin
            half_r  <= queue_head.ctx.half;
            ctx_r   <= queue_head.ctx;
            fine_r  <= head_fine;
            lpix_r  <= '0;
            win_r   <= '0;
            word_r  <= '0;
            words_r <= head_words;
            wins_r  <= head_wins;
            bins_r  <= head_bins;
            drain_r <= '0;
            state_r <= head_empty ? ST_DRAIN : ST_PREP;
          end
        end

        ST_PREP: begin
          state_r <= ST_READ;
        end

        ST_READ: begin
          if (issue) begin
            word_r <= word_r + 1'b1;
            if (word_last) begin
              word_r <= '0;
              win_r  <= win_r + 1'b1;
              if (win_last) begin
                win_r  <= '0;
                lpix_r <= lpix_r + 1'b1;
                if (lpix_r == LPIX_USED_W'(PIX_PER_BANK - 1)) begin
                  state_r <= ST_DRAIN;
                end else begin
                  state_r <= ST_PREP;
                end
              end
            end
          end
        end

        ST_DRAIN: begin
          drain_r <= drain_r + 1'b1;
          if (drain_r == 2'd1) begin
            clear_done_r[half_r] <= 1'b1;
            state_r              <= ST_IDLE;
          end
        end

        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Pixel context of the next pixel
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (state_r == ST_PREP) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        pix_ctx_r[bank].denom     <= i_valid_shots[half_r] - bank_discards[half_r][bank][lpix_r];
        pix_ctx_r[bank].saturated <= i_saturated[bank][half_r][lpix_r];
        pix_ctx_r[bank].overrun   <= bank_overrun[half_r][bank][lpix_r];
        pix_ctx_r[bank].link_err  <= bank_link[half_r][bank][lpix_r];
        pix_ctx_r[bank].discarded <= (bank_discards[half_r][bank][lpix_r] != '0);
        pix_ctx_r[bank].reject    <= bank_reject[half_r][bank][lpix_r];
        pix_ctx_r[bank].oow       <= i_oow_total[bank][half_r][lpix_r];
        if (fine_r) begin
          pix_ctx_r[bank].coarse_denom <= i_zoom[ctx_r.parity][bank][lpix_r].coarse_denom;
        end else begin
          pix_ctx_r[bank].coarse_denom <= i_valid_shots[half_r] -
                                          bank_discards[half_r][bank][lpix_r];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank command
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rd_valid   <= 1'b0;
      o_rd_clear   <= 1'b0;
      o_rd_half    <= 1'b0;
      o_rd_addr    <= '0;
      o_half_clear <= '0;
    end else begin
      o_half_clear <= clear_done_r;
      o_rd_valid   <= issue;
      o_rd_clear   <= issue || (state_r == ST_INIT);
      if (state_r == ST_INIT) begin
        o_rd_half <= half_r;
        o_rd_addr <= WORD_ADDR_W'({row_r, SUB_W'(0)});
      end else if (issue) begin
        o_rd_half <= half_r;
        o_rd_addr <= next_addr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_rd_meta <= next_meta;
    end
  end

  assign o_busy = (state_r != ST_IDLE) || !queue_empty || !ctx_empty;

  // ---------------------------------------------------------------------------
  // Fields not used here
  // ---------------------------------------------------------------------------
  logic unused_fields;

  assign unused_fields = ^{i_item, i_item_valid[NUM_BANKS-1:1], queue_level, ctx_level,
                           queue_head.row, queue_head.valid_shots, head_cfg, i_zoom};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // a readout runs from its pop until its items have left the banks
  logic readout_running;

  assign readout_running = (state_r != ST_IDLE) || !ctx_empty;

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_end |-> !queue_full)
  else $error("pass end queue overflow");
  a_queue_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pass_end |-> (32'(queue_level) + 32'(readout_running)) <= 1)
  else $error("pass end with %0d readouts waiting and one %s", queue_level,
              readout_running ? "running" : "not running");
  a_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_item_valid == '0) || (i_item_valid == '1))
  else $error("banks out of lockstep");
  a_item_has_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_item_valid[0] |-> !ctx_empty)
  else $error("item without pixel context");
  a_item_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_item_valid[0] |-> (i_item[0].ctx == i_item[NUM_BANKS-1].ctx) &&
                        (i_item[0].word == i_item[NUM_BANKS-1].word))
  else $error("items of the banks differ");
  a_clear_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_half_clear));
`endif

endmodule
