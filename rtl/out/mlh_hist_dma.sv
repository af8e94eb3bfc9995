// =============================================================================
// mlh_hist_dma.sv : raw histogram dump over an AXI4 write master
// =============================================================================

module mlh_hist_dma
  import mlh_pkg::*;
#(
    parameter  int PIX_PER_BANK = 16,
    localparam int ROW_NUM_W    = 16
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input row_cfg_t [1:0] i_row_cfg,
    input glb_cfg_t       i_glb_cfg,
    input logic           i_stats_clear,

    // row start from the sequencer
    input logic                 i_row_start,
    input logic [ROW_NUM_W-1:0] i_row_number,

    // lane tap, valid only on transfers
    input  logic       [NUM_BANKS-1:0] i_item_valid,
    input  lane_item_t [NUM_BANKS-1:0] i_item,
    output logic                       o_ready,

    // AXI4 write master
    output logic [    AXI_ID_W-1:0] o_awid,
    output logic [  AXI_ADDR_W-1:0] o_awaddr,
    output logic [             7:0] o_awlen,
    output logic [             2:0] o_awsize,
    output logic [             1:0] o_awburst,
    output logic [             3:0] o_awcache,
    output logic [             2:0] o_awprot,
    output logic                    o_awvalid,
    input  logic                    i_awready,
    output logic [  AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_DATA_W/8-1:0] o_wstrb,
    output logic                    o_wlast,
    output logic                    o_wvalid,
    input  logic                    i_wready,
    input  logic [    AXI_ID_W-1:0] i_bid,
    input  logic [             1:0] i_bresp,
    input  logic                    i_bvalid,
    output logic                    o_bready,

    output logic       [31:0] o_stat_errors,
    output logic              o_irq_error,
    output logic              o_err_valid,
    output err_event_t        o_err
);

  localparam int BUF_DEPTH = 32;
  localparam int BUF_LEVEL_W = $clog2(BUF_DEPTH + 1);
  localparam int DESC_DEPTH = 16;
  localparam int DESC_LEVEL_W = $clog2(DESC_DEPTH + 1);
  localparam int MAX_OUTSTANDING = 8;
  localparam int OUT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int LEN_W = 4;
  localparam int DUMP_W = 16;  // bin field in memory
  localparam int LANES_PER_BEAT = AXI_DATA_W / DUMP_W;
  localparam int BANKS_PER_BEAT = LANES_PER_BEAT / BINS_PER_WORD;
  localparam int OFFSET_W = 19;  // 512 KB image
  localparam int BLOCK_LSB = 4;  // beat bits of a 256-byte block
  localparam int BLOCK_MSB = 7;
  localparam int SLOTS = 4;  // rows told apart by the write ID, row number mod 4
  localparam int SLOT_W = 2;

  localparam logic [2:0] AXSIZE_16B = 3'd4;
  localparam logic [1:0] AXBURST_INC = 2'b01;
  localparam logic [3:0] AXCACHE_MB = 4'b0011;

  typedef enum logic [1:0] {
    STAGE_EMPTY,
    STAGE_BEAT0,
    STAGE_BEAT1
  } stage_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [LEN_W-1:0]      len;
    logic [ROW_NUM_W-1:0]  row;
    logic                  pass;
  } desc_t;

  typedef struct packed {
    logic [LEN_W-1:0]     len;
    logic [ROW_NUM_W-1:0] row;
    logic                 drop;
  } sched_t;

  // ===========================================================================
  // Item intake
  // ===========================================================================
  lane_item_t                                  item;
  logic                                        take;
  logic                                        item_dumps;
  logic       [  ROW_NUM_W-1:0]                item_row;
  logic       [            1:0][ROW_NUM_W-1:0] cur_row_r;
  logic                                        recover_r;
  logic       [BUF_LEVEL_W-1:0]                buf_level;

  // stop state, one stopped row for each ID slot
  logic       [      SLOTS-1:0]                stop_r;
  logic       [      SLOTS-1:0][ROW_NUM_W-1:0] stop_row_r;

  function automatic logic row_stopped(input logic [SLOTS-1:0] stop,
                                       input logic [SLOTS-1:0][ROW_NUM_W-1:0] stop_row,
                                       input logic [ROW_NUM_W-1:0] row);
    return stop[row[SLOT_W-1:0]] && (stop_row[row[SLOT_W-1:0]] == row);
  endfunction

  assign item = i_item[0];
  assign take = i_item_valid[0];

  // bins come from every lane, and the base is the only global setting used
  logic     item_fields_unused;
  glb_cfg_t glb_cfg_unused;
  assign item_fields_unused = ^{item.counts, item.bin_ok, item.pix_last, item.first};
  assign glb_cfg_unused = i_glb_cfg;

  // an item belongs to the latest row started with its parity
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_row_r <= '0;
    end else if (i_row_start) begin
      cur_row_r[i_row_number[0]] <= i_row_number;
    end
  end

  assign item_row = cur_row_r[item.ctx.parity];

  always_comb begin
    logic enabled;
    enabled = (item.ctx.pass == PASS_COARSE) ? i_row_cfg[item.ctx.parity].dump_coarse
                                             : i_row_cfg[item.ctx.parity].dump_fine;
    item_dumps = take && enabled && !row_stopped(stop_r, stop_row_r, item_row);
  end

  // beat images and address of beat 0
  logic [            1:0][AXI_DATA_W-1:0] item_beats;
  logic [WORD_ADDR_W-1:0]                 item_word_addr;
  logic [   OFFSET_W-1:5]                 item_offset;
  logic [ AXI_ADDR_W-1:5]                 item_addr;

  always_comb begin
    for (int beat = 0; beat < 2; beat++) begin
      for (int lane = 0; lane < LANES_PER_BEAT; lane++) begin
        int bank;
        int bin;
        bank = beat * BANKS_PER_BEAT + lane / BINS_PER_WORD;
        bin = lane % BINS_PER_WORD;
        item_beats[beat][lane*DUMP_W+:DUMP_W] =
          i_item[bank].bin_ok[bin] ? DUMP_W'(i_item[bank].counts[bin]) : '0;
      end
    end
  end

  always_comb begin
    if (item.ctx.pass == PASS_COARSE) begin
      item_word_addr = {item.lpix, item.word};
    end else begin
      item_word_addr = {1'b0, item.lpix, item.window, item.word[4:0]};
    end
  end

  // word address in 32-byte units, the base taken at a 256-byte boundary
  assign item_offset = {item.ctx.parity, item.ctx.pass, item_word_addr};
  assign item_addr   = {i_glb_cfg.dma_base[AXI_ADDR_W-1:8], 3'd0} + (AXI_ADDR_W - 5)'(item_offset);

  // ===========================================================================
  // Stage, one beat a cycle into the buffer
  // ===========================================================================
  stage_e                                  stage_r;
  logic   [           1:0][AXI_DATA_W-1:0] stage_beats_r;
  logic   [AXI_ADDR_W-1:5]                 stage_addr_r;
  logic   [ ROW_NUM_W-1:0]                 stage_row_r;
  logic                                    stage_pass_r;
  logic                                    stage_last_r;

  logic                                    push;
  logic                                    push_second;
  logic   [AXI_DATA_W-1:0]                 push_data;
  logic   [AXI_ADDR_W-1:0]                 push_addr;

  assign push        = (stage_r != STAGE_EMPTY);
  assign push_second = (stage_r == STAGE_BEAT1);
  assign push_data   = stage_beats_r[push_second];
  assign push_addr   = {stage_addr_r, push_second, 4'd0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= STAGE_EMPTY;
    end else if (item_dumps) begin
      stage_r <= STAGE_BEAT0;
    end else if (stage_r == STAGE_BEAT0) begin
      stage_r <= STAGE_BEAT1;
    end else begin
      stage_r <= STAGE_EMPTY;
    end
  end

  // stage data is not reset, it is loaded with the stage state
  always_ff @(posedge i_clk) begin
    if (item_dumps) begin
      stage_beats_r <= item_beats;
      stage_addr_r  <= item_addr;
      stage_row_r   <= item_row;
      stage_pass_r  <= item.ctx.pass;
      stage_last_r  <= item.last;
    end
  end


  // ===========================================================================
  // Beat buffer
  // ===========================================================================
  logic                  buf_pop;
  logic [AXI_DATA_W-1:0] buf_head;
  logic                  buf_full;
  logic                  buf_empty;

  mlh_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_beat_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (push_data),
      .o_full (buf_full),
      .i_pop  (buf_pop),
      .o_data (buf_head),
      .o_empty(buf_empty),
      .o_level(buf_level)
  );

  // registered ready, because it stalls every lane at the top level
  logic                   ready_r;
  logic                   recover_nxt;
  logic [BUF_LEVEL_W-1:0] level_nxt;

  assign level_nxt = buf_level + BUF_LEVEL_W'(push) - BUF_LEVEL_W'(buf_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= !item_dumps && !recover_nxt && (level_nxt <= BUF_LEVEL_W'(BUF_DEPTH - 3));
    end
  end

  assign o_ready = ready_r;

  // ===========================================================================
  // Burst builder
  // ===========================================================================
  logic                   open_r;
  logic  [AXI_ADDR_W-1:0] open_addr_r;
  logic  [     LEN_W-1:0] open_len_r;
  logic  [ ROW_NUM_W-1:0] open_row_r;
  logic                   open_pass_r;
  logic  [     LEN_W-1:0] len_nxt;
  logic                   close;
  logic                   flush;
  desc_t                  desc_push;

  assign len_nxt = open_r ? open_len_r + 1'b1 : '0;
  assign close   = push_second && ((push_addr[BLOCK_MSB:BLOCK_LSB] == '1) || stage_last_r);

  // A burst left open by an error stop is closed here and dropped later. A
  // closing beat always follows the opening beat of its item, so open_r is set.
  assign flush   = open_r && !push && row_stopped(stop_r, stop_row_r, open_row_r);

  always_comb begin
    desc_push.addr = open_addr_r;
    desc_push.len  = flush ? open_len_r : len_nxt;
    desc_push.row  = open_row_r;
    desc_push.pass = open_pass_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= 1'b0;
      open_addr_r <= '0;
      open_len_r  <= '0;
      open_row_r  <= '0;
      open_pass_r <= 1'b0;
    end else if (push) begin
      open_r     <= !close;
      open_len_r <= len_nxt;
      if (!open_r) begin
        open_addr_r <= push_addr;
        open_row_r  <= stage_row_r;
        open_pass_r <= stage_pass_r;
      end
    end else if (flush) begin
      open_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Burst descriptors and write schedule
  // ===========================================================================
  desc_t desc_head;
  logic desc_full;
  logic desc_empty;
  logic desc_pop;
  sched_t sched_push;
  sched_t sched_head;
  logic sched_full;
  logic sched_empty;
  logic sched_pop;
  logic sched_push_valid;
  logic [DESC_LEVEL_W-1:0] desc_level_unused;
  logic [DESC_LEVEL_W-1:0] sched_level_unused;

  // The oldest descriptor waits in a head register, so the issue decision
  // starts from registers. A descriptor that finds the FIFO empty goes
  // straight to the head, so it can issue in the cycle after its push.
  logic desc_fifo_empty;
  logic desc_fifo_pop;
  logic desc_fifo_push;
  desc_t desc_fifo_head;
  logic desc_head_valid_r;
  desc_t desc_head_r;
  logic desc_head_free;
  logic desc_load_fifo;
  logic desc_load_push;

  assign desc_head_free = !desc_head_valid_r || desc_pop;
  assign desc_load_fifo = desc_head_free && !desc_fifo_empty;
  assign desc_load_push = desc_head_free && desc_fifo_empty && (close || flush);
  assign desc_fifo_push = (close || flush) && !desc_load_push;
  assign desc_fifo_pop  = desc_load_fifo;

  mlh_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (desc_fifo_push),
      .i_data (desc_push),
      .o_full (desc_full),
      .i_pop  (desc_fifo_pop),
      .o_data (desc_fifo_head),
      .o_empty(desc_fifo_empty),
      .o_level(desc_level_unused)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_head_valid_r <= 1'b0;
    end else if (desc_head_free) begin
      desc_head_valid_r <= desc_load_fifo || desc_load_push;
    end
  end

  // head data is not reset
  always_ff @(posedge i_clk) begin
    if (desc_load_fifo) begin
      desc_head_r <= desc_fifo_head;
    end else if (desc_load_push) begin
      desc_head_r <= desc_push;
    end
  end

  assign desc_head  = desc_head_r;
  assign desc_empty = !desc_head_valid_r;

  // ===========================================================================
  // Write address
  // ===========================================================================
  logic                                 awvalid_r;
  logic [  AXI_ID_W-1:0]                awid_r;
  logic [AXI_ADDR_W-1:0]                awaddr_r;
  logic [           7:0]                awlen_r;
  logic [           2:0]                awsize_r;
  logic [           1:0]                awburst_r;
  logic [           3:0]                awcache_r;
  logic [     OUT_W-1:0]                outstanding_r;
  logic                                 head_ready;
  logic                                 issue;
  logic                                 drop;
  logic                                 b_take;
  logic                                 bready_r;
  logic                                 b_error;
  logic                                 new_stop;
  logic [     SLOTS-1:0]                stop_now;
  logic [     SLOTS-1:0][ROW_NUM_W-1:0] stop_row_nxt;
  logic [ ROW_NUM_W-1:0]                b_row;
  logic [    SLOT_W-1:0]                b_slot;
  logic [    SLOT_W-1:0]                head_slot;
  logic                                 slot_free;

  // per ID slot, the bursts outstanding and the row they belong to
  logic [     SLOTS-1:0][    OUT_W-1:0] slot_out_r;
  logic [     SLOTS-1:0][ROW_NUM_W-1:0] slot_row_r;

  // A burst waits while its ID still has bursts of an older row outstanding,
  // so every response names exactly one row.
  assign head_slot = desc_head.row[SLOT_W-1:0];
  assign slot_free = (slot_out_r[head_slot] == '0) || (slot_row_r[head_slot] == desc_head.row);

  // an error response blocks new addresses from its own cycle on
  assign head_ready = !desc_empty && !recover_r && !b_error && !sched_full;
  assign drop = head_ready && row_stopped(stop_r, stop_row_r, desc_head.row);
  assign issue = head_ready && !row_stopped(
      stop_r, stop_row_r, desc_head.row
  ) && slot_free && (!awvalid_r || i_awready) && (outstanding_r < OUT_W'(MAX_OUTSTANDING));
  assign desc_pop = issue || drop;

  assign sched_push_valid = issue || drop;
  assign sched_push.len = desc_head.len;
  assign sched_push.row = desc_head.row;
  assign sched_push.drop = drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      awid_r    <= '0;
      awaddr_r  <= '0;
      awlen_r   <= '0;
      awsize_r  <= '0;
      awburst_r <= '0;
      awcache_r <= '0;
    end else if (issue) begin
      awvalid_r <= 1'b1;
      awid_r    <= {1'b0, desc_head.row[1], desc_head.pass, desc_head.row[0]};
      awaddr_r  <= desc_head.addr;
      awlen_r   <= 8'(desc_head.len);
      awsize_r  <= AXSIZE_16B;
      awburst_r <= AXBURST_INC;
      awcache_r <= AXCACHE_MB;
    end else if (i_awready) begin
      awvalid_r <= 1'b0;
    end
  end

  // gated by the reset, so the port is low before the first reset edge
  assign o_awvalid = awvalid_r && i_rst_n;
  assign o_awid    = awid_r;
  assign o_awaddr  = awaddr_r;
  assign o_awlen   = awlen_r;
  assign o_awsize  = awsize_r;
  assign o_awburst = awburst_r;
  assign o_awcache = awcache_r;
  assign o_awprot  = 3'b000;

  mlh_fifo #(
      .WIDTH($bits(sched_t)),
      .DEPTH(DESC_DEPTH)
  ) u_sched_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (sched_push_valid),
      .i_data (sched_push),
      .o_full (sched_full),
      .i_pop  (sched_pop),
      .o_data (sched_head),
      .o_empty(sched_empty),
      .o_level(sched_level_unused)
  );

  // ===========================================================================
  // Write data
  // ===========================================================================
  logic                    wvalid_r;
  logic [  AXI_DATA_W-1:0] wdata_r;
  logic [AXI_DATA_W/8-1:0] wstrb_r;
  logic                    wlast_r;
  logic [       LEN_W-1:0] wbeat_r;
  logic                    wbeat_last;
  logic                    send;
  logic                    discard;

  assign wbeat_last = (wbeat_r == sched_head.len);
  assign send       = !sched_empty && !sched_head.drop && (!wvalid_r || i_wready);
  assign discard    = !sched_empty && sched_head.drop;
  assign buf_pop    = send || discard;
  assign sched_pop  = buf_pop && wbeat_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wvalid_r <= 1'b0;
      wdata_r  <= '0;
      wstrb_r  <= '0;
      wlast_r  <= 1'b0;
      wbeat_r  <= '0;
    end else begin
      if (send) begin
        wvalid_r <= 1'b1;
        wdata_r  <= buf_head;
        wstrb_r  <= row_stopped(stop_now, stop_row_nxt, sched_head.row) ? '0 : '1;
        wlast_r  <= wbeat_last;
      end else if (i_wready) begin
        wvalid_r <= 1'b0;
      end
      if (buf_pop) begin
        wbeat_r <= wbeat_last ? '0 : wbeat_r + 1'b1;
      end
    end
  end

  // gated by the reset, so the port is low before the first reset edge
  assign o_wvalid = wvalid_r && i_rst_n;
  assign o_wdata  = wdata_r;
  assign o_wstrb  = wstrb_r;
  assign o_wlast  = wlast_r;

  // ===========================================================================
  // Responses, stop and recovery
  // ===========================================================================
  logic       [OUT_W-1:0] outstanding_nxt;
  logic                   err_valid_r;
  logic                   b_error_r;
  err_event_t             err_r;
  logic                   bid_unused;

  // the response's row is the row of its ID slot
  assign b_take          = i_bvalid && bready_r;
  assign b_error         = b_take && i_bresp[1];
  assign b_slot          = {i_bid[2], i_bid[0]};
  assign b_row           = slot_row_r[b_slot];
  assign bid_unused      = ^{i_bid[AXI_ID_W-1], i_bid[1]};
  assign new_stop        = b_error && !row_stopped(stop_r, stop_row_r, b_row);
  assign outstanding_nxt = outstanding_r + OUT_W'(issue) - OUT_W'(b_take);
  assign recover_nxt     = (recover_r || b_error) && (outstanding_nxt != '0);

  always_comb begin
    stop_now     = stop_r;
    stop_row_nxt = stop_row_r;
    if (b_error) begin
      stop_now[b_slot]     = 1'b1;
      stop_row_nxt[b_slot] = b_row;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r      <= 1'b0;
      outstanding_r <= '0;
      recover_r     <= 1'b0;
      stop_r        <= '0;
      stop_row_r    <= '0;
    end else begin
      bready_r      <= 1'b1;
      outstanding_r <= outstanding_nxt;
      recover_r     <= recover_nxt;
      stop_r        <= stop_now;
      stop_row_r    <= stop_row_nxt;
    end
  end

  // outstanding bursts of each ID slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_out_r <= '0;
      slot_row_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic add;
        logic sub;
        add = issue && (head_slot == SLOT_W'(slot));
        sub = b_take && (b_slot == SLOT_W'(slot));
        slot_out_r[slot] <= slot_out_r[slot] + OUT_W'(add) - OUT_W'(sub);
        if (add) begin
          slot_row_r[slot] <= desc_head.row;
        end
      end
    end
  end

  // gated by the reset, so the port is low before the first reset edge
  assign o_bready = bready_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_r       <= '0;
      b_error_r   <= 1'b0;
    end else begin
      err_valid_r <= new_stop;
      b_error_r   <= b_error;
      if (new_stop) begin
        err_r.source   <= ERR_SRC_DMA;
        err_r.code     <= 8'(i_bresp);
        err_r.parity   <= b_row[0];
        err_r.pixel_ok <= 1'b0;
        err_r.pixel    <= '0;
        err_r.unit     <= 8'(i_bid);
        err_r.info     <= 32'(b_row);
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;
  assign o_irq_error = err_valid_r;

  mlh_sat_counter #(
      .WIDTH(32),
      .INC_W(1)
  ) u_stat_errors (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_stats_clear),
      .i_inc  (b_error_r),
      .o_count(o_stat_errors)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_item_valid == '0) || (i_item_valid == '1))
  else $error("lane items out of lockstep");
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> o_ready)
  else $error("item taken while not ready");
  a_lpix_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> int'(item.lpix) < PIX_PER_BANK)
  else $error("local pixel out of range");
  a_buf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !buf_full)
  else $error("beat buffer overflow");
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (close || flush) |-> !desc_full)
  else $error("descriptor queue overflow");
  a_desc_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !desc_fifo_empty |-> desc_head_valid_r)
  else $error("descriptors wait behind an empty head");
  a_close_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close |-> open_r)
  else $error("burst closed before it was opened");
  a_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && open_r |-> push_addr == open_addr_r + AXI_ADDR_W'({len_nxt, 4'd0}))
  else $error("burst beats not contiguous");
  logic [11:0] burst_end;
  assign burst_end = awaddr_r[11:0] + 12'({awlen_r[3:0], 4'd0});
  a_burst_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    awvalid_r |-> (awaddr_r[11:BLOCK_MSB+1] == burst_end[11:BLOCK_MSB+1]) &&
                  (burst_end >= awaddr_r[11:0]))
  else $error("burst leaves its 256-byte block");
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUT_W'(MAX_OUTSTANDING))
  else $error("more than eight bursts outstanding");
  a_no_b_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> outstanding_r != '0)
  else $error("write response with no burst outstanding");
  a_data_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_pop |-> !buf_empty)
  else $error("burst data missing from the buffer");
  // A reset released at a clock edge leaves the attempt of that edge enabled,
  // so the antecedent takes i_rst_n to keep the state from before reset out.
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && awvalid_r && !i_awready |=> awvalid_r && $stable(
      awaddr_r
  ) && $stable(
      awlen_r
  ) && $stable(
      awid_r
  ))
  else $error("write address changed before it was accepted");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && wvalid_r && !i_wready |=> wvalid_r && $stable(
      wdata_r
  ) && $stable(
      wstrb_r
  ) && $stable(
      wlast_r
  ))
  else $error("write data changed before it was accepted");
  a_ready_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ready == ((stage_r != STAGE_BEAT0) && !recover_r &&
                (buf_level <= BUF_LEVEL_W'(BUF_DEPTH - 3))) || $past(
      !i_rst_n
  ))
  else $error("registered ready out of step with the buffer");
  a_slot_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_take |-> slot_out_r[b_slot] != '0)
  else $error("write response for an ID slot with no burst outstanding");
  a_slot_one_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> (slot_out_r[head_slot] == '0) || (slot_row_r[head_slot] == desc_head.row))
  else $error("burst issued while its ID has bursts of another row outstanding");
  a_recover_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recover_r |-> !issue && !take)
  else $error("address issued or item taken during recovery");
`endif

endmodule
