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

    input peak_cfg_t [1:0] i_cfg,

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
  localparam int PART_SPLIT_W = CBIN_W / 2;  // bins are split here for the products and box sums
  localparam int PART_W = CBIN_W - PART_SPLIT_W;
  localparam int PROD_W = PART_W + TAP_W;
  localparam int PROD_SUM_W = PROD_W + 3;
  localparam int BOX_GROUP_W = PART_W + 2;
  localparam int BOX_PART_W = PART_W + 3;

  typedef struct packed {
    cbin_item_t item;
    pix_ctx_t   ctx;
  } in_entry_t;

  // ---------------------------------------------------------------------------
  // Input buffer and stall
  // ---------------------------------------------------------------------------
  // The free entry is written in every cycle, so that i_valid moves only the
  // pointers and the level and not the enables of the whole entry.
  in_entry_t [1:0] buf_mem_r;
  logic            buf_wr_ptr_r;
  logic            buf_rd_ptr_r;
  logic      [1:0] buf_level_r;
  logic            buf_full;
  logic            buf_empty;
  logic            buf_push;
  logic            buf_pop;
  in_entry_t       buf_head;

  assign buf_full  = (buf_level_r == 2'd2);
  assign buf_empty = (buf_level_r == 2'd0);
  assign buf_push  = i_valid && !buf_full;
  assign buf_head  = buf_mem_r[buf_rd_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_wr_ptr_r <= 1'b0;
      buf_rd_ptr_r <= 1'b0;
      buf_level_r  <= '0;
    end else begin
      if (buf_push) begin
        buf_wr_ptr_r <= !buf_wr_ptr_r;
      end
      if (buf_pop) begin
        buf_rd_ptr_r <= !buf_rd_ptr_r;
      end
      case ({
        buf_push, buf_pop
      })
        2'b10:   buf_level_r <= buf_level_r + 1'b1;
        2'b01:   buf_level_r <= buf_level_r - 1'b1;
        default: buf_level_r <= buf_level_r;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!buf_full) begin
      buf_mem_r[buf_wr_ptr_r] <= {i_item, i_ctx};
    end
  end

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
      end
      if (pixel_first) begin
        front_block.ctx   = buf_head.ctx;
        front_block.clamp = 1'b0;
      end
      front_block.pix_last = head.pix_last;
      front_block.clamp    = front_block.clamp | head.live_clamp;
    end
  end

  // Block sums, added one cycle after the word is taken to keep them off the
  // buffer read. They are read at the stop word, at least six cycles later.
  logic                         sum_valid_r;
  logic                         sum_first_r;
  logic                         sum_slot_r;
  logic [CBIN_W:0]              sum_c_r;
  logic [ BIN_W:0]              sum_raw_r;
  logic [     1:0][TOTAL_W-1:0] total_r;
  logic [     1:0][ TOTC_W-1:0] tot_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= buf_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_pop) begin
      sum_first_r <= head.first;
      sum_slot_r <= front_meta.slot;
      sum_c_r     <= (head.bin_ok[0] ? (CBIN_W + 1)'(head.cbins[0]) : '0)
                   + (head.bin_ok[1] ? (CBIN_W + 1)'(head.cbins[1]) : '0);
      sum_raw_r   <= (head.bin_ok[0] ? (BIN_W + 1)'(head.raw[0]) : '0)
                   + (head.bin_ok[1] ? (BIN_W + 1)'(head.raw[1]) : '0);
    end
    if (sum_valid_r) begin
      total_r[sum_slot_r]     <= (sum_first_r ? '0 : total_r[sum_slot_r]) + TOTAL_W'(sum_c_r);
      tot_count_r[sum_slot_r] <= (sum_first_r ? '0 : tot_count_r[sum_slot_r]) + TOTC_W'(sum_raw_r);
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

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      o_blocks[slot]           = block_r[slot];
      o_blocks[slot].total     = total_r[slot];
      o_blocks[slot].tot_count = tot_count_r[slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Shift register of corrected bins
  // ---------------------------------------------------------------------------
  // After word w, bins 2w-7 to 2w+1 are held. Bins before the block repeat bin 0.
  logic                                      s_valid_r;
  word_meta_t                                s_meta_r;
  logic       [  NUM_SLOTS:0][   CBIN_W-1:0] window_r;
  logic       [       NB-1:0][NUM_SLOTS-1:0] s_mask_r;  // slots in the template and the block
  logic       [NUM_SLOTS-1:0][    TAP_W-1:0] s_taps_r;

  // box mask of the word entering the shift register
  logic       [NUM_SLOTS-1:0]                front_used;
  index_t                                    front_bins;
  index_t                                    front_first_bin;
  logic       [       NB-1:0][NUM_SLOTS-1:0] front_mask;

  assign front_used = i_cfg[front_meta.pass.parity].slot_used;
  assign front_bins = pick_bins(
      i_cfg[front_meta.pass.parity].coarse_bins,
      i_cfg[front_meta.pass.parity].fine_bins,
      front_meta.pass.pass
  );
  assign front_first_bin = index_t'((front_meta.index - index_t'(2)) <<< 1);

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        index_t bin;
        bin = front_first_bin + index_t'(b + slot - SLOT_PRE);
        front_mask[b][slot] = front_used[slot] && bin >= 0 && bin < front_bins;
      end
    end
  end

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
      s_mask_r <= front_mask;
      s_taps_r <= i_cfg[front_meta.pass.parity].slot_taps;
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

  // Probability and cap of the bins under the centre slots. They enter with
  // the bins at slots 7 and 8 and reach slots 3 and 4 two words later. A
  // padding word or a block start needs no fill, because no bin outside the
  // block becomes a candidate.
  typedef struct packed {
    logic [PROB_W-1:0] prob;
    logic              cap;
  } prob_t;

  prob_t [2:0][NB-1:0] p_window_r;

  always_ff @(posedge i_clk) begin
    if (i_en && front_valid) begin
      for (int b = 0; b < NB; b++) begin
        p_window_r[2][b] <= pad_active ? '0 : '{prob: head.prob[b], cap: head.cap[b]};
      end
      p_window_r[1:0] <= p_window_r[2:1];
    end
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  logic m_valid_r;
  word_meta_t m_meta_r;
  logic [NB-1:0][NUM_SLOTS-1:0][1:0][PROD_W-1:0] m_prod_r;  // low and high part of the bin
  logic [NB-1:0][1:0][1:0][BOX_GROUP_W-1:0] m_box_r;  // part and group of four slots
  logic [NB-1:0][CNT_W-1:0] m_count_r;
  logic [NB-1:0][CBIN_W-1:0] m_c_r;
  prob_t [NB-1:0] m_prob_r;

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
      m_prob_r <= p_window_r[0];
      for (int b = 0; b < NB; b++) begin
        logic [CNT_W-1:0] count;
        logic [1:0][1:0][BOX_GROUP_W-1:0] box;
        count = '0;
        box   = '0;
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          m_prod_r[b][slot][0] <= s_taps_r[slot] * window_r[slot+b][PART_SPLIT_W-1:0];
          m_prod_r[b][slot][1] <= s_taps_r[slot] * window_r[slot+b][CBIN_W-1:PART_SPLIT_W];
          if (s_mask_r[b][slot]) begin
            box[0][slot/4] = box[0][slot/4] + BOX_GROUP_W'(window_r[slot+b][PART_SPLIT_W-1:0]);
            box[1][slot/4] = box[1][slot/4] + BOX_GROUP_W'(window_r[slot+b][CBIN_W-1:PART_SPLIT_W]);
            count = count + 1'b1;
          end
        end
        m_box_r[b]   <= box;
        m_count_r[b] <= count;
        m_c_r[b]     <= window_r[SLOT_PRE+b];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------
  // The products and box sums are summed in their low and high parts, and the
  // carry of the low part joins the high part one stage later, to keep every
  // carry chain short.
  logic                                            a1_valid_r;
  word_meta_t                                      a1_meta_r;
  logic       [NB-1:0][       1:0][PROD_SUM_W-1:0] a1_prod_r;
  logic       [NB-1:0][       1:0][BOX_PART_W-1:0] a1_box_r;
  logic       [NB-1:0][ CNT_W-1:0]                 a1_count_r;
  logic       [NB-1:0][CBIN_W-1:0]                 a1_c_r;
  prob_t      [NB-1:0]                             a1_prob_r;

  logic                                            a2_valid_r;
  word_meta_t                                      a2_meta_r;
  bin_t       [NB-1:0]                             a2_bin_r;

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
      a1_prob_r  <= m_prob_r;
      for (int b = 0; b < NB; b++) begin
        for (int part = 0; part < 2; part++) begin
          logic [PROD_SUM_W-1:0] sum;
          sum = '0;
          for (int slot = 0; slot < NUM_SLOTS; slot++) begin
            sum = sum + PROD_SUM_W'(m_prod_r[b][slot][part]);
          end
          a1_prod_r[b][part] <= sum;
          a1_box_r[b][part]  <= BOX_PART_W'(m_box_r[b][part][0]) + BOX_PART_W'(m_box_r[b][part][1]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && a1_valid_r) begin
      a2_meta_r <= a1_meta_r;
      for (int b = 0; b < NB; b++) begin
        a2_bin_r[b].c <= a1_c_r[b];
        a2_bin_r[b].y <= {
          a1_prod_r[b][1] + PROD_SUM_W'(a1_prod_r[b][0][PROD_SUM_W-1:PART_SPLIT_W]),
          a1_prod_r[b][0][PART_SPLIT_W-1:0]
        };
        a2_bin_r[b].box <= {
          a1_box_r[b][1] + BOX_PART_W'(a1_box_r[b][0][BOX_PART_W-1:PART_SPLIT_W]),
          a1_box_r[b][0][PART_SPLIT_W-1:0]
        };
        a2_bin_r[b].count <= a1_count_r[b];
        a2_bin_r[b].prob <= a1_prob_r[b].prob;
        a2_bin_r[b].cap <= a1_prob_r[b].cap;
      end
    end
  end

  assign o_valid = a2_valid_r;
  assign o_meta  = a2_meta_r;
  assign o_bins  = a2_bin_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // verilog_format: off
  a_buf_level : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_level_r <= 2'd2 && ((buf_level_r == 2'd1) == (buf_wr_ptr_r != buf_rd_ptr_r)))
    else $error("input buffer level out of step with its pointers");
  a_no_pop_in_pad : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_pop |-> pad_left_r == '0)
    else $error("word taken during block padding");
  a_block_words : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_pop && head.last |-> head.word >= 2)
    else $error("block shorter than three words");
  // verilog_format: on
`endif

endmodule
