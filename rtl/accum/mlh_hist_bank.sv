// =============================================================================
// mlh_hist_bank.sv : histogram bank, read-modify-write and readout
// =============================================================================

module mlh_hist_bank
  import mlh_pkg::*;
  import mlh_accum_pkg::*;
#(
    parameter int PIX_PER_BANK = 16,
    parameter int COUNT_W      = BIN_W,                                   // bits a bin
    parameter int SUB_DEPTH    = PIX_PER_BANK * COARSE_WORDS / NUM_SUBS,  // rows a sub-bank
    parameter int BUF_DEPTH    = WB_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_pass_start,
    input pass_info_t i_pass_start_info,

    // updates from bin mapping
    input  logic     i_valid,
    input  hupdate_t i_update,
    output logic     o_ready,

    // readout command, shared by all banks
    input logic                         i_rd_valid,
    input logic                         i_rd_clear,
    input logic                         i_rd_half,
    input logic       [WORD_ADDR_W-1:0] i_rd_addr,
    input lane_item_t                   i_rd_meta,

    // readout items to the lane
    output logic       o_item_valid,
    output lane_item_t o_item,
    input  logic       i_item_ready,

    // per-half pixel state and status
    output logic [             1:0][PIX_PER_BANK-1:0]               o_saturated,
    output logic [1:0][PIX_PER_BANK-1:0][MAX_WINDOWS-1:0][TOTSUM_W-1:0] o_tot_sum,
    output logic [             1:0]                                 o_busy,
    output logic                                                    o_binned,
    output logic [   SAT_CNT_W-1:0]                                 o_sat,
    output logic                                                    o_inflight_dec,
    output logic                                                    o_inflight_half
);

  localparam int ROW_W = (SUB_DEPTH > 1) ? $clog2(SUB_DEPTH) : 1;
  localparam int DATA_W = 2 * COUNT_W;
  localparam int BUF_CNT_W = $clog2(BUF_DEPTH + 3);
  localparam int LPIX_USED_W = (PIX_PER_BANK > 1) ? $clog2(PIX_PER_BANK) : 1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef struct packed {
    logic             half;
    logic [ROW_W-1:0] row;
    logic [SUB_W-1:0] sub;
  } key_t;

  function automatic key_t make_key(input logic half, input logic [ROW_W+SUB_W-1:0] addr);
    return {half, addr};
  endfunction

  // one bin plus up to two, held at the maximum, and the updates lost
  function automatic logic [COUNT_W+1:0] add_sat(input logic [COUNT_W-1:0] count,
                                                 input logic [1:0] inc);
    logic [  COUNT_W:0] sum;
    logic [COUNT_W-1:0] result;
    logic [        1:0] lost;

    sum = {1'b0, count} + (COUNT_W + 1)'(inc);
    if (sum > (COUNT_W + 1)'(COUNT_MAX)) begin
      result = COUNT_MAX;
      lost   = 2'(sum - (COUNT_W + 1)'(COUNT_MAX));
    end else begin
      result = sum[COUNT_W-1:0];
      lost   = '0;
    end
    return {lost, result};
  endfunction

  // ---------------------------------------------------------------------------
  // Sub-bank ports
  // ---------------------------------------------------------------------------
  logic [1:0][NUM_SUBS-1:0]             ram_en;
  logic [1:0][NUM_SUBS-1:0]             ram_we;
  logic [1:0][NUM_SUBS-1:0][ ROW_W-1:0] ram_row;
  logic [1:0][NUM_SUBS-1:0][DATA_W-1:0] ram_wdata;
  logic [1:0][NUM_SUBS-1:0][DATA_W-1:0] ram_rdata;

  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar sub = 0; sub < NUM_SUBS; sub++) begin : g_sub
      mlh_sp_ram #(
          .DEPTH(SUB_DEPTH),
          .WIDTH(DATA_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (ram_en[half][sub]),
          .i_we   (ram_we[half][sub]),
          .i_addr (ram_row[half][sub]),
          .i_wdata(ram_wdata[half][sub]),
          .o_rdata(ram_rdata[half][sub])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline state
  // ---------------------------------------------------------------------------
  // Stage 0 holds an accepted update and issues its read. Stage 1 takes the
  // read data and adds. The sum then waits in the write buffer for a free
  // cycle of its sub-bank. A key is held at most once across the three.
  logic                                        r0_valid_r;
  hupdate_t                                    r0_upd_r;
  key_t                                        r0_key;

  logic                                        r1_valid_r;
  key_t                                        r1_key_r;
  logic     [LPIX_USED_W-1:0]                  r1_lpix_r;
  logic                                        r1_odd_r;

  logic     [  BUF_DEPTH-1:0]                  buf_valid_r;
  key_t     [  BUF_DEPTH-1:0]                  buf_key_r;
  logic     [  BUF_DEPTH-1:0][LPIX_USED_W-1:0] buf_lpix_r;
  logic     [  BUF_DEPTH-1:0][     DATA_W-1:0] buf_data_r;

  assign r0_key = make_key(r0_upd_r.ctx.half, r0_upd_r.addr[ROW_W+SUB_W-1:0]);

  // ---------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------
  // Room is reserved for every word that could still enter the buffer, so the
  // sum stage never waits.
  logic [BUF_CNT_W-1:0] buf_count;
  logic                 accept;

  always_comb begin
    buf_count = BUF_CNT_W'(r0_valid_r) + BUF_CNT_W'(r1_valid_r);
    for (int idx = 0; idx < BUF_DEPTH; idx++) begin
      buf_count = buf_count + BUF_CNT_W'(buf_valid_r[idx]);
    end
  end

  assign o_ready = (buf_count < BUF_CNT_W'(BUF_DEPTH));
  assign accept  = i_valid && o_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r0_valid_r <= 1'b0;
    end else begin
      r0_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      r0_upd_r <= i_update;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 0: forwarding match and read
  // ---------------------------------------------------------------------------
  logic                 hit_r1;
  logic [BUF_DEPTH-1:0] hit_buf;
  logic                 r0_read;

  always_comb begin
    hit_r1 = r0_valid_r && r1_valid_r && (r0_key == r1_key_r);
    for (int idx = 0; idx < BUF_DEPTH; idx++) begin
      hit_buf[idx] = r0_valid_r && buf_valid_r[idx] && (r0_key == buf_key_r[idx]);
    end
  end

  assign r0_read = r0_valid_r && !hit_r1 && !(|hit_buf);

  // ---------------------------------------------------------------------------
  // Readout clear pending from the previous read
  // ---------------------------------------------------------------------------
  logic                   clr_pend_r;
  logic                   clr_half_r;
  logic [WORD_ADDR_W-1:0] clr_addr_r;
  logic                   clr_fire;
  logic                   zero_cmd;

  assign clr_fire = clr_pend_r && !(i_rd_valid && (i_rd_half == clr_half_r) &&
                                    (i_rd_addr[SUB_W-1:0] == clr_addr_r[SUB_W-1:0]));
  assign zero_cmd = !i_rd_valid && i_rd_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clr_pend_r <= 1'b0;
    end else if (i_rd_valid && i_rd_clear) begin
      clr_pend_r <= 1'b1;
    end else if (clr_fire) begin
      clr_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid && i_rd_clear) begin
      clr_half_r <= i_rd_half;
      clr_addr_r <= i_rd_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------
  // Readout reads, readout clears, row clears, stage 0 reads, then buffer
  // writes. Readout never uses a half that holds updates, which the assertions
  // check, so the buffer only has to avoid stage 0. A sub-bank is kept from the
  // buffer whenever stage 0 holds an update of it, read or merged, so the drain
  // does not wait for the forwarding compare and an entry that takes a merge is
  // never written in the same cycle.
  logic [          1:0][ NUM_SUBS-1:0] sub_free;
  logic [ NUM_SUBS-1:0][BUF_DEPTH-1:0] buf_pick;
  logic [BUF_DEPTH-1:0]                buf_write;
  logic [ NUM_SUBS-1:0]                buf_pick_half;
  logic [ NUM_SUBS-1:0][    ROW_W-1:0] buf_pick_row;
  logic [ NUM_SUBS-1:0][   DATA_W-1:0] buf_pick_data;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int sub = 0; sub < NUM_SUBS; sub++) begin
        sub_free[half][sub] = !(r0_valid_r && (r0_key.half == 1'(half)) &&
                                (r0_key.sub == SUB_W'(sub)));
      end
    end
  end

  // lowest waiting entry of each sub-bank whose half is free
  always_comb begin
    buf_pick      = '0;
    buf_write     = '0;
    buf_pick_half = '0;
    buf_pick_row  = '0;
    buf_pick_data = '0;
    for (int sub = 0; sub < NUM_SUBS; sub++) begin
      for (int idx = BUF_DEPTH - 1; idx >= 0; idx--) begin
        if (buf_valid_r[idx] && (buf_key_r[idx].sub == SUB_W'(sub)) &&
            sub_free[buf_key_r[idx].half][sub]) begin
          buf_pick[sub] = BUF_DEPTH'(1) << idx;
        end
      end
      for (int idx = 0; idx < BUF_DEPTH; idx++) begin
        if (buf_pick[sub][idx]) begin
          buf_pick_half[sub] = buf_key_r[idx].half;
          buf_pick_row[sub]  = buf_key_r[idx].row;
          buf_pick_data[sub] = buf_data_r[idx];
        end
      end
      buf_write = buf_write | buf_pick[sub];
    end
  end

  always_comb begin
    ram_en    = '0;
    ram_we    = '0;
    ram_row   = '0;
    ram_wdata = '0;

    for (int half = 0; half < 2; half++) begin
      for (int sub = 0; sub < NUM_SUBS; sub++) begin
        if (i_rd_valid && (i_rd_half == 1'(half)) && (i_rd_addr[SUB_W-1:0] == SUB_W'(sub))) begin
          ram_en[half][sub]  = 1'b1;
          ram_row[half][sub] = ROW_W'(i_rd_addr >> SUB_W);
        end else if (clr_fire && (clr_half_r == 1'(half)) &&
                     (clr_addr_r[SUB_W-1:0] == SUB_W'(sub))) begin
          ram_en[half][sub]  = 1'b1;
          ram_we[half][sub]  = 1'b1;
          ram_row[half][sub] = ROW_W'(clr_addr_r >> SUB_W);
        end else if (zero_cmd && (i_rd_half == 1'(half))) begin
          ram_en[half][sub]  = 1'b1;
          ram_we[half][sub]  = 1'b1;
          ram_row[half][sub] = ROW_W'(i_rd_addr >> SUB_W);
        end else if (r0_read && (r0_key.half == 1'(half)) && (r0_key.sub == SUB_W'(sub))) begin
          ram_en[half][sub]  = 1'b1;
          ram_row[half][sub] = r0_key.row;
        end else if ((|buf_pick[sub]) && (buf_pick_half[sub] == 1'(half))) begin
          ram_en[half][sub]    = 1'b1;
          ram_we[half][sub]    = 1'b1;
          ram_row[half][sub]   = buf_pick_row[sub];
          ram_wdata[half][sub] = buf_pick_data[sub];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: add
  // ---------------------------------------------------------------------------
  logic [ DATA_W-1:0] r1_old;
  logic [        1:0] r1_inc_even;
  logic [        1:0] r1_inc_odd;
  logic [COUNT_W+1:0] r1_even_sum;
  logic [COUNT_W+1:0] r1_odd_sum;
  logic [ DATA_W-1:0] r1_new;
  logic [        2:0] r1_lost;

  assign r1_old      = ram_rdata[r1_key_r.half][r1_key_r.sub];
  assign r1_inc_even = 2'(!r1_odd_r) + 2'(hit_r1 && !r0_upd_r.bin_odd);
  assign r1_inc_odd  = 2'(r1_odd_r) + 2'(hit_r1 && r0_upd_r.bin_odd);
  assign r1_even_sum = add_sat(r1_old[COUNT_W-1:0], r1_inc_even);
  assign r1_odd_sum  = add_sat(r1_old[DATA_W-1:COUNT_W], r1_inc_odd);
  assign r1_new      = {r1_odd_sum[COUNT_W-1:0], r1_even_sum[COUNT_W-1:0]};
  assign r1_lost     = 3'(r1_even_sum[COUNT_W+1:COUNT_W]) + 3'(r1_odd_sum[COUNT_W+1:COUNT_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= r0_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r0_read) begin
      r1_key_r  <= r0_key;
      r1_lpix_r <= LPIX_USED_W'(r0_upd_r.lpix);
      r1_odd_r  <= r0_upd_r.bin_odd;
    end
  end

  // ---------------------------------------------------------------------------
  // Write buffer
  // ---------------------------------------------------------------------------
  logic [  BUF_DEPTH-1:0] buf_free_pick;
  logic [     DATA_W-1:0] buf_hit_data;
  logic [    COUNT_W+1:0] buf_hit_sum;
  logic [     DATA_W-1:0] buf_hit_new;
  logic                   buf_lost;
  logic                   buf_hit_half;
  logic [LPIX_USED_W-1:0] buf_hit_lpix;

  always_comb begin
    buf_free_pick = '0;
    for (int idx = BUF_DEPTH - 1; idx >= 0; idx--) begin
      if (!buf_valid_r[idx]) begin
        buf_free_pick = BUF_DEPTH'(1) << idx;
      end
    end

    buf_hit_data = '0;
    buf_hit_half = 1'b0;
    buf_hit_lpix = '0;
    for (int idx = 0; idx < BUF_DEPTH; idx++) begin
      if (hit_buf[idx]) begin
        buf_hit_data = buf_data_r[idx];
        buf_hit_half = buf_key_r[idx].half;
        buf_hit_lpix = buf_lpix_r[idx];
      end
    end

    if (r0_upd_r.bin_odd) begin
      buf_hit_sum = add_sat(buf_hit_data[DATA_W-1:COUNT_W], 2'd1);
      buf_hit_new = {buf_hit_sum[COUNT_W-1:0], buf_hit_data[COUNT_W-1:0]};
    end else begin
      buf_hit_sum = add_sat(buf_hit_data[COUNT_W-1:0], 2'd1);
      buf_hit_new = {buf_hit_data[DATA_W-1:COUNT_W], buf_hit_sum[COUNT_W-1:0]};
    end
    buf_lost = (|hit_buf) && buf_hit_sum[COUNT_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_valid_r <= '0;
    end else begin
      for (int idx = 0; idx < BUF_DEPTH; idx++) begin
        if (r1_valid_r && buf_free_pick[idx]) begin
          buf_valid_r[idx] <= 1'b1;
        end else if (buf_write[idx]) begin
          buf_valid_r[idx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int idx = 0; idx < BUF_DEPTH; idx++) begin
      if (r1_valid_r && buf_free_pick[idx]) begin
        buf_key_r[idx]  <= r1_key_r;
        buf_lpix_r[idx] <= r1_lpix_r;
        buf_data_r[idx] <= r1_new;
      end else if (hit_buf[idx]) begin
        buf_data_r[idx] <= buf_hit_new;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation flags and statistics
  // ---------------------------------------------------------------------------
  logic [          1:0][PIX_PER_BANK-1:0] saturated_r;
  logic                                   binned_r;
  logic [SAT_CNT_W-1:0]                   sat_r;

  logic [          1:0][PIX_PER_BANK-1:0] sat_read;
  logic [          1:0][PIX_PER_BANK-1:0] sat_merge;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int lpix = 0; lpix < PIX_PER_BANK; lpix++) begin
        sat_read[half][lpix] = r1_valid_r && (r1_lost != '0) && (r1_key_r.half == 1'(half)) &&
                               (r1_lpix_r == LPIX_USED_W'(lpix));
        sat_merge[half][lpix] = buf_lost && (buf_hit_half == 1'(half)) &&
                                (buf_hit_lpix == LPIX_USED_W'(lpix));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      saturated_r <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        for (int lpix = 0; lpix < PIX_PER_BANK; lpix++) begin
          if (i_pass_start && (i_pass_start_info.ctx.half == 1'(half))) begin
            saturated_r[half][lpix] <= 1'b0;
          end else if (sat_read[half][lpix] || sat_merge[half][lpix]) begin
            saturated_r[half][lpix] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= '0;
    end else begin
      sat_r <= SAT_CNT_W'((r1_valid_r ? r1_lost : 3'd0) + 3'(buf_lost));
    end
  end

  assign binned_r        = r0_valid_r;
  assign o_binned        = binned_r;
  assign o_sat           = sat_r;
  assign o_saturated     = saturated_r;
  assign o_inflight_dec  = r0_valid_r;
  assign o_inflight_half = r0_upd_r.ctx.half;

  // ---------------------------------------------------------------------------
  // ToT sums of the fine pass
  // ---------------------------------------------------------------------------
  // The sum of a fine update is read in its read stage and written back in the
  // next cycle. A read of the entry that is being written takes the new sum.
  logic [1:0][PIX_PER_BANK-1:0][MAX_WINDOWS-1:0][TOTSUM_W-1:0] tot_sum_r;
  logic                                                   tot_valid_r;
  logic                                                   tot_half_r;
  logic [ LPIX_USED_W-1:0]                                tot_lpix_r;
  logic [       WIN_W-1:0]                                tot_window_r;
  logic [       TOT_W-1:0]                                tot_value_r;
  logic [    TOTSUM_W-1:0]                                tot_old_r;
  logic [      TOTSUM_W:0]                                tot_next;
  logic [    TOTSUM_W-1:0]                                tot_new;
  logic                                                   tot_take;
  logic                                                   tot_same;

  assign tot_take = r0_valid_r && (r0_upd_r.ctx.pass == PASS_FINE);
  assign tot_same = tot_valid_r && (tot_half_r == r0_upd_r.ctx.half)
                    && (tot_lpix_r == LPIX_USED_W'(r0_upd_r.lpix))
                    && (tot_window_r == r0_upd_r.window);
  assign tot_next = {1'b0, tot_old_r} + (TOTSUM_W + 1)'(tot_value_r);
  assign tot_new = tot_next[TOTSUM_W] ? '1 : tot_next[TOTSUM_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tot_valid_r <= 1'b0;
    end else begin
      tot_valid_r <= tot_take;
    end
  end

  always_ff @(posedge i_clk) begin
    tot_half_r   <= r0_upd_r.ctx.half;
    tot_lpix_r   <= LPIX_USED_W'(r0_upd_r.lpix);
    tot_window_r <= r0_upd_r.window;
    tot_value_r  <= r0_upd_r.tot;
    tot_old_r    <= tot_same ? tot_new
                    : tot_sum_r[r0_upd_r.ctx.half][LPIX_USED_W'(r0_upd_r.lpix)][r0_upd_r.window];
  end

  // a pass start clears the sums of its own half only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tot_sum_r <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (i_pass_start && (i_pass_start_info.ctx.half == 1'(half))) begin
          tot_sum_r[half] <= '0;
        end else if (tot_valid_r && (tot_half_r == 1'(half))) begin
          tot_sum_r[half][tot_lpix_r][tot_window_r] <= tot_new;
        end
      end
    end
  end

  assign o_tot_sum = tot_sum_r;

  // ---------------------------------------------------------------------------
  // Busy by half
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int half = 0; half < 2; half++) begin
      o_busy[half] = (r0_valid_r && (r0_upd_r.ctx.half == 1'(half))) ||
          (r1_valid_r && (r1_key_r.half == 1'(half))) || (tot_valid_r && (tot_half_r == 1'(half)));
      for (int idx = 0; idx < BUF_DEPTH; idx++) begin
        o_busy[half] = o_busy[half] || (buf_valid_r[idx] && (buf_key_r[idx].half == 1'(half)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Readout items
  // ---------------------------------------------------------------------------
  logic                                  rd_pend_r;
  logic                                  rd_half_r;
  logic       [               SUB_W-1:0] rd_sub_r;
  lane_item_t                            rd_meta_r;
  lane_item_t                            rd_item;
  logic                                  item_full;
  logic                                  item_empty;
  logic       [$clog2(ITEM_DEPTH+1)-1:0] item_level;
  logic       [              DATA_W-1:0] rd_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pend_r <= 1'b0;
    end else begin
      rd_pend_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_half_r <= i_rd_half;
      rd_sub_r  <= i_rd_addr[SUB_W-1:0];
      rd_meta_r <= i_rd_meta;
    end
  end

  always_comb begin
    rd_word           = ram_rdata[rd_half_r][rd_sub_r];
    rd_item           = rd_meta_r;
    rd_item.counts[0] = BIN_W'(rd_word[COUNT_W-1:0]);
    rd_item.counts[1] = BIN_W'(rd_word[DATA_W-1:COUNT_W]);
  end

  mlh_fifo #(
      .WIDTH($bits(lane_item_t)),
      .DEPTH(ITEM_DEPTH)
  ) u_item_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rd_pend_r),
      .i_data (rd_item),
      .o_full (item_full),
      .i_pop  (i_item_ready && !item_empty),
      .o_data (o_item),
      .o_empty(item_empty),
      .o_level(item_level)
  );

  assign o_item_valid = !item_empty;

  // ---------------------------------------------------------------------------
  // Fields not used here
  // ---------------------------------------------------------------------------
  logic unused_fields;

  assign unused_fields = ^{i_pass_start_info.row, i_pass_start_info.valid_shots,
                           i_pass_start_info.ctx.parity, r0_upd_r.ctx.parity,
                           i_rd_meta.counts, r1_lost[2], item_full, item_level};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [1:0] rd_owns;

  assign rd_owns[0] = (i_rd_valid || i_rd_clear) && !i_rd_half || (clr_pend_r && !clr_half_r);
  assign rd_owns[1] = (i_rd_valid || i_rd_clear) && i_rd_half || (clr_pend_r && clr_half_r);

  a_half_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_owns & o_busy) == '0)
  else $error("readout and accumulation on one half");
  a_no_update_of_read_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !rd_owns[i_update.ctx.half])
  else $error("update of the half being read out");
  a_clear_no_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clr_pend_r |-> clr_fire)
  else $error("readout read on the sub-bank of a pending clear");
  a_clear_not_with_zero_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clr_pend_r |-> !zero_cmd)
  else $error("row clear while a read clear is pending");
  a_key_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({hit_r1, hit_buf}))
  else $error("word held twice in the pipeline");
  a_tot_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tot_valid_r |-> !(i_pass_start && (i_pass_start_info.ctx.half == tot_half_r)))
  else $error("ToT sum written in the cycle of its own half's pass start");
  logic [1:0] pass_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_seen_r <= '0;
    end else if (i_pass_start) begin
      pass_seen_r[i_pass_start_info.ctx.half] <= 1'b1;
    end
  end

  a_update_after_pass_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> pass_seen_r[i_update.ctx.half])
  else $error("update of a half with no pass start since reset");
  for (genvar sub = 0; sub < NUM_SUBS; sub++) begin : g_write_check
    a_buf_write_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (buf_pick[sub] != '0) |-> ram_we[buf_pick_half[sub]][sub] &&
                                (ram_row[buf_pick_half[sub]][sub] == buf_pick_row[sub]) &&
                                (ram_wdata[buf_pick_half[sub]][sub] == buf_pick_data[sub]))
    else $error("buffer write lost to another access");
  end
  a_merge_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hit_buf & buf_write) == '0)
  else $error("buffer entry written while it takes a merge");
  a_one_write_a_sub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      buf_write
  ) == $countones(
      buf_pick
  ))
  else $error("buffer entry picked twice");
  a_buf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r1_valid_r |-> (|buf_free_pick))
  else $error("write buffer overflow");
  a_item_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pend_r |-> !item_full || i_item_ready)
  else $error("readout item lost");
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> (32'(i_update.addr) < NUM_SUBS * SUB_DEPTH))
  else $error("update address outside the bank");
  a_pass_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pass_start |-> !o_busy[i_pass_start_info.ctx.half])
  else $error("pass start on a half with pending updates");
  c_merge_sum :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_r1);
  c_merge_buffer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |hit_buf);
  c_drain_several :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(buf_write) > 1);
  c_buffer_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !o_ready);
  c_saturation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sat_r != '0);
  // A reset released at a clock edge leaves the attempt of that edge enabled,
  // so the antecedent takes i_rst_n to keep the state from before reset out.
  a_item_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_item_valid && !i_item_ready |=> o_item_valid && $stable(
      o_item
  ))
  else $error("item changed while stalled");
`endif

endmodule
