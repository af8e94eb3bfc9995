// =============================================================================
// mlh_peak_filter.sv : matched filter with block padding, two outputs a cycle
// =============================================================================

module mlh_peak_filter
  import mlh_pkg::*;
  import mlh_lane_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,

    input row_cfg_t [1:0] i_row_cfg,

    input  logic       i_valid,
    input  cbin_item_t i_item,
    input  pix_ctx_t   i_ctx,
    output logic       o_ready,

    output logic                            o_valid,
    output word_meta_t                      o_meta,
    output bin_t        [BINS_PER_WORD-1:0] o_bins,
    output block_meta_t [              1:0] o_blocks
);

  localparam int NB = BINS_PER_WORD;
  localparam int PROD_W = CBIN_W + TAP_W;

  typedef struct packed {
    cbin_item_t item;
    pix_ctx_t   ctx;
  } in_entry_t;

  // ---------------------------------------------------------------------------
  // Input buffer and stall
  // ---------------------------------------------------------------------------
  logic            buf_full;
  logic            buf_empty;
  logic            buf_pop;
  logic      [1:0] buf_level;
  in_entry_t       buf_head;

  mlh_fifo #(
      .WIDTH($bits(in_entry_t)),
      .DEPTH(2)
  ) u_in_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_valid && !buf_full),
      .i_data ({i_item, i_ctx}),
      .o_full (buf_full),
      .i_pop  (buf_pop),
      .o_data (buf_head),
      .o_empty(buf_empty),
      .o_level(buf_level)
  );

  assign o_ready = i_rst_n && !buf_full;

  // ---------------------------------------------------------------------------
  // Front, words and padding
  // ---------------------------------------------------------------------------
  // Three padding words follow the last word of every block. They repeat the
  // last bin so that the filter can finish the block and give y at bin N.
  // The context of a block is kept in one of two records, which the words
  // name by slot. A block is read at its stop word six stages on, while the
  // next block fills the other record.
  logic        [       1:0]             pad_left_r;
  logic        [CBIN_W-1:0]             pad_value_r;
  index_t                               last_index_r;
  word_meta_t                           hold_r;
  logic                                 slot_r;
  block_meta_t [       1:0]             block_r;
  logic                                 pad_active;
  cbin_item_t                           head;
  logic                                 pixel_first;
  logic                                 front_valid;
  word_meta_t                           front_meta;
  block_meta_t                          front_block;
  logic        [    NB-1:0][CBIN_W-1:0] front_c;

  assign head        = buf_head.item;
  assign pad_active  = (pad_left_r != '0);
  assign buf_pop     = i_en && !pad_active && !buf_empty;
  assign front_valid = pad_active || !buf_empty;
  assign pixel_first = head.first && (head.ctx.pass == PASS_COARSE || head.window == '0);

  always_comb begin
    front_meta  = hold_r;
    front_block = block_r[slot_r];
    front_c     = '0;
    if (pad_active) begin
      front_c          = {pad_value_r, pad_value_r};
      front_meta.start = 1'b0;
      front_meta.stop  = (pad_left_r == 2'd1);
      front_meta.index = last_index_r + index_t'(PAD_WORDS + 1) - index_t'(pad_left_r);
    end else begin
      front_c[0]       = head.cbins[0];
      front_c[1]       = head.bin_ok[1] ? head.cbins[1] : head.cbins[0];
      front_meta.start = head.first;
      front_meta.stop  = 1'b0;
      front_meta.index = index_t'(head.word);
      if (head.first) begin
        front_meta.pass        = head.ctx;
        front_meta.pixel_first = pixel_first;
        front_meta.slot        = !slot_r;
        front_block.lpix       = head.lpix;
        front_block.window     = head.window;
        front_block.no_denom   = head.no_denom;
        front_block.total      = '0;
        front_block.tot_count  = '0;
      end
      if (pixel_first) begin
        front_block.ctx   = buf_head.ctx;
        front_block.clamp = 1'b0;
      end
      front_block.pix_last = head.pix_last;
      front_block.clamp    = front_block.clamp | head.live_clamp;
      for (int b = 0; b < NB; b++) begin
        if (head.bin_ok[b]) begin
          front_block.total     = front_block.total + TOTAL_W'(head.cbins[b]);
          front_block.tot_count = front_block.tot_count + TOTC_W'(head.raw[b]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pad_left_r <= '0;
      slot_r     <= 1'b0;
    end else if (i_en) begin
      if (pad_active) begin
        pad_left_r <= pad_left_r - 1'b1;
      end else if (buf_pop && head.last) begin
        pad_left_r <= 2'(PAD_WORDS);
      end
      if (buf_pop && head.first) begin
        slot_r <= !slot_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_pop) begin
      hold_r                   <= front_meta;
      block_r[front_meta.slot] <= front_block;
      pad_value_r              <= front_c[1];
      last_index_r             <= front_meta.index;
    end
  end

  assign o_blocks = block_r;

  // ---------------------------------------------------------------------------
  // Shift register of corrected bins
  // ---------------------------------------------------------------------------
  // After word w, bins 2w-7 to 2w+1 are held. Bins before the block repeat bin 0.
  logic                                 s_valid_r;
  word_meta_t                           s_meta_r;
  logic       [NUM_SLOTS:0][CBIN_W-1:0] window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
    end else if (i_en) begin
      s_valid_r <= front_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && front_valid) begin
      s_meta_r <= front_meta;
      if (front_meta.start) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          window_r[slot] <= front_c[0];
        end
      end else begin
        for (int slot = 0; slot < NUM_SLOTS - 1; slot++) begin
          window_r[slot] <= window_r[slot+2];
        end
        window_r[NUM_SLOTS-1] <= front_c[0];
      end
      window_r[NUM_SLOTS] <= front_c[1];
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  row_cfg_t                            s_cfg;
  logic     [NUM_SLOTS-1:0][TAP_W-1:0] s_taps;
  logic     [NUM_SLOTS-1:0]            s_used;
  index_t                              s_bins;
  index_t                              s_first_bin;

  assign s_cfg       = i_row_cfg[s_meta_r.pass.parity];
  assign s_taps      = slot_taps(s_cfg.taps, s_cfg.num_taps);
  assign s_used      = slot_used(s_cfg.num_taps);
  assign s_bins      = block_bins(s_cfg.coarse_bins, s_cfg.fine_bins, s_meta_r.pass.pass);
  assign s_first_bin = index_t'((s_meta_r.index - index_t'(2)) <<< 1);

  logic                                           m_valid_r;
  word_meta_t                                     m_meta_r;
  logic       [NB-1:0][NUM_SLOTS-1:0][PROD_W-1:0] m_prod_r;
  logic       [NB-1:0][NUM_SLOTS-1:0][CBIN_W-1:0] m_box_r;
  logic       [NB-1:0][    CNT_W-1:0]             m_count_r;
  logic       [NB-1:0][   CBIN_W-1:0]             m_c_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r <= 1'b0;
    end else if (i_en) begin
      m_valid_r <= s_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && s_valid_r) begin
      m_meta_r <= s_meta_r;
      for (int b = 0; b < NB; b++) begin
        logic   [CNT_W-1:0] count;
        index_t             bin;
        count = '0;
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          bin = s_first_bin + index_t'(b + slot - SLOT_PRE);
          m_prod_r[b][slot] <= s_taps[slot] * window_r[slot+b];
          if (s_used[slot] && bin >= 0 && bin < s_bins) begin
            m_box_r[b][slot] <= window_r[slot+b];
            count = count + 1'b1;
          end else begin
            m_box_r[b][slot] <= '0;
          end
        end
        m_count_r[b] <= count;
        m_c_r[b]     <= window_r[SLOT_PRE+b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------
  logic                                        a1_valid_r;
  word_meta_t                                  a1_meta_r;
  logic       [NB-1:0][       1:0][FILT_W-2:0] a1_prod_r;
  logic       [NB-1:0][       1:0][ BOX_W-2:0] a1_box_r;
  logic       [NB-1:0][ CNT_W-1:0]             a1_count_r;
  logic       [NB-1:0][CBIN_W-1:0]             a1_c_r;

  logic                                        a2_valid_r;
  word_meta_t                                  a2_meta_r;
  bin_t       [NB-1:0]                         a2_bin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a1_valid_r <= 1'b0;
      a2_valid_r <= 1'b0;
    end else if (i_en) begin
      a1_valid_r <= m_valid_r;
      a2_valid_r <= a1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && m_valid_r) begin
      a1_meta_r  <= m_meta_r;
      a1_count_r <= m_count_r;
      a1_c_r     <= m_c_r;
      for (int b = 0; b < NB; b++) begin
        for (int half = 0; half < 2; half++) begin
          a1_prod_r[b][half] <= (FILT_W - 1)'(m_prod_r[b][4*half])
                              + (FILT_W - 1)'(m_prod_r[b][4*half+1])
                              + (FILT_W - 1)'(m_prod_r[b][4*half+2])
                              + (FILT_W - 1)'(m_prod_r[b][4*half+3]);
          a1_box_r[b][half]  <= (BOX_W - 1)'(m_box_r[b][4*half])
                              + (BOX_W - 1)'(m_box_r[b][4*half+1])
                              + (BOX_W - 1)'(m_box_r[b][4*half+2])
                              + (BOX_W - 1)'(m_box_r[b][4*half+3]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && a1_valid_r) begin
      a2_meta_r <= a1_meta_r;
      for (int b = 0; b < NB; b++) begin
        a2_bin_r[b].c     <= a1_c_r[b];
        a2_bin_r[b].y     <= FILT_W'(a1_prod_r[b][0]) + FILT_W'(a1_prod_r[b][1]);
        a2_bin_r[b].box   <= BOX_W'(a1_box_r[b][0]) + BOX_W'(a1_box_r[b][1]);
        a2_bin_r[b].count <= a1_count_r[b];
      end
    end
  end

  assign o_valid = a2_valid_r;
  assign o_meta  = a2_meta_r;
  assign o_bins  = a2_bin_r;

  // fields used only in part
  logic unused_bits;

  assign unused_bits = ^{buf_level, s_cfg};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_no_pop_in_pad : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_pop |-> pad_left_r == '0)
    else $error("word taken during block padding");
  a_block_words : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_pop && head.last |-> head.word >= 2)
    else $error("block shorter than three words");
  // verilog_format: on
`endif

endmodule
