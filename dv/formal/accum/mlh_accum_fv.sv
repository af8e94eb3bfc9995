// =============================================================================
// mlh_accum_fv.sv : bank update count check, small bank
// =============================================================================

module mlh_accum_fv
  import mlh_pkg::*;
#(
    parameter int COUNT_W   = 2,
    parameter int SUB_DEPTH = 2,
    parameter int DRAIN_MAX = 12
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_upd_valid,
    input  logic [2:0] i_upd_word,
    input  logic       i_upd_odd,
    input  logic       i_stop,
    input  logic [2:0] i_target,
    input  logic       i_item_ready,
    output logic       o_check,
    output logic       o_check_ok
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int NUM_SUBS = mlh_accum_pkg::NUM_SUBS;
  localparam logic [2:0] WORD_MASK = 3'(NUM_SUBS * SUB_DEPTH - 1);

  typedef enum logic [2:0] {
    PH_CLEAR,
    PH_ACCUM,
    PH_DRAIN,
    PH_READ,
    PH_WAIT
  } phase_e;

  // ---------------------------------------------------------------------------
  // Reset, held in the first cycle of a proof
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign rst_n = i_rst_n && started_r;

  // ---------------------------------------------------------------------------
  // Bank under test
  // ---------------------------------------------------------------------------
  logic                         upd_valid;
  hupdate_t                     upd;
  logic                         upd_ready;
  logic                         rd_valid;
  logic                         rd_clear;
  logic       [WORD_ADDR_W-1:0] rd_addr;
  logic                         item_valid;
  lane_item_t                   item;
  logic       [            1:0] busy;
  logic                         pass_start;
  pass_info_t                   pass_start_info;

  mlh_hist_bank #(
      .PIX_PER_BANK(1),
      .COUNT_W     (COUNT_W),
      .SUB_DEPTH   (SUB_DEPTH)
  ) u_hist_bank (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_pass_start     (pass_start),
      .i_pass_start_info(pass_start_info),
      .i_valid          (upd_valid),
      .i_update         (upd),
      .o_ready          (upd_ready),
      .i_rd_valid       (rd_valid),
      .i_rd_clear       (rd_clear),
      .i_rd_half        (1'b0),
      .i_rd_addr        (rd_addr),
      .i_rd_meta        ('0),
      .o_item_valid     (item_valid),
      .o_item           (item),
      .i_item_ready     (i_item_ready),
      .o_saturated      (),
      .o_tot_sum        (),
      .o_busy           (busy),
      .o_binned         (),
      .o_sat            (),
      .o_inflight_dec   (),
      .o_inflight_half  ()
  );

  // ---------------------------------------------------------------------------
  // Phases: clear every row, accumulate, drain, read the target word back
  // ---------------------------------------------------------------------------
  phase_e                    phase_r;
  logic   [1:0]              row_r;
  logic   [2:0]              upd_word;
  logic   [2:0]              target_word;
  logic   [2:0]              target_r;
  logic   [1:0][COUNT_W-1:0] shadow_r;
  logic   [4:0]              drain_r;

  assign upd_word    = i_upd_word & WORD_MASK;
  assign target_word = i_target & WORD_MASK;

  always_comb begin
    upd             = '0;
    upd.addr        = WORD_ADDR_W'(upd_word);
    upd.bin_odd     = i_upd_odd;
    upd.ctx.half    = 1'b0;
    upd.ctx.pass    = PASS_COARSE;
    upd_valid       = (phase_r == PH_ACCUM) && i_upd_valid && !i_stop;
    rd_valid        = (phase_r == PH_READ);
    rd_clear        = (phase_r == PH_READ) || (phase_r == PH_CLEAR);
    rd_addr         = (phase_r == PH_CLEAR) ? WORD_ADDR_W'({row_r, 2'b00}) : WORD_ADDR_W'(target_r);
    // a pass of half 0 starts with the last row clear
    pass_start      = (phase_r == PH_CLEAR) && (row_r == 2'(SUB_DEPTH - 1));
    pass_start_info = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      phase_r  <= PH_CLEAR;
      row_r    <= '0;
      target_r <= target_word;
      shadow_r <= '0;
      drain_r  <= '0;
    end else begin
      case (phase_r)
        PH_CLEAR: begin
          row_r <= row_r + 1'b1;
          if (row_r == 2'(SUB_DEPTH - 1)) begin
            phase_r <= PH_ACCUM;
          end
        end
        PH_ACCUM: begin
          if (upd_valid && upd_ready && (upd_word == target_r) &&
              (shadow_r[i_upd_odd] != COUNT_MAX)) begin
            shadow_r[i_upd_odd] <= shadow_r[i_upd_odd] + 1'b1;
          end
          if (i_stop) begin
            phase_r <= PH_DRAIN;
            drain_r <= '0;
          end
        end
        PH_DRAIN: begin
          drain_r <= drain_r + 1'b1;
          if (!busy[0]) begin
            phase_r <= PH_READ;
          end
        end
        PH_READ: begin
          phase_r <= PH_WAIT;
        end
        PH_WAIT: begin
          if (item_valid && i_item_ready) begin
            phase_r  <= PH_CLEAR;
            row_r    <= '0;
            target_r <= target_word;
            shadow_r <= '0;
          end
        end
        default: phase_r <= PH_CLEAR;
      endcase
    end
  end

  assign o_check = (phase_r == PH_WAIT) && item_valid && i_item_ready;
  assign o_check_ok = (item.counts[0] == BIN_W'(shadow_r[0])) &&
                      (item.counts[1] == BIN_W'(shadow_r[1]));

  // ---------------------------------------------------------------------------
  // Stored count of every word
  // ---------------------------------------------------------------------------
  // A word's count is its buffer entry if it has one, else its memory row, plus
  // the updates still in stages 0 and 1. It must equal the updates accepted
  // since the word was last cleared, held at the maximum. The internal names
  // are read by hierarchical reference.
  localparam int NUM_WORDS = NUM_SUBS * SUB_DEPTH;
  localparam int ROW_W = (SUB_DEPTH > 1) ? $clog2(SUB_DEPTH) : 1;
  localparam int SUB_W = mlh_accum_pkg::SUB_W;
  localparam int KEY_W = 1 + ROW_W + SUB_W;
  localparam int DATA_W = 2 * COUNT_W;
  localparam int BUF_DEPTH = mlh_accum_pkg::WB_DEPTH;

  function automatic logic [COUNT_W-1:0] add_sat(input logic [COUNT_W-1:0] count,
                                                 input logic [1:0] inc);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(inc);
    return (sum > (COUNT_W + 1)'(COUNT_MAX)) ? COUNT_MAX : sum[COUNT_W-1:0];
  endfunction

  logic [ NUM_SUBS-1:0][SUB_DEPTH-1:0][ DATA_W-1:0] mem_view;
  logic [ NUM_SUBS-1:0][   DATA_W-1:0]              rdata_view;
  logic [NUM_WORDS-1:0][          1:0][COUNT_W-1:0] stored;
  logic [NUM_WORDS-1:0][          1:0][COUNT_W-1:0] model_r;
  logic                                             counts_match;
  logic                                             keys_unique;
  logic                                             room_ok;
  logic                                             read_data_ok;
  logic                                             quiet_ok;
  logic                                             half_ok;
  logic [          3:0]                             held;

  assign mem_view[0]   = u_hist_bank.g_half[0].g_sub[0].u_ram.g_flops.mem_r;
  assign mem_view[1]   = u_hist_bank.g_half[0].g_sub[1].u_ram.g_flops.mem_r;
  assign mem_view[2]   = u_hist_bank.g_half[0].g_sub[2].u_ram.g_flops.mem_r;
  assign mem_view[3]   = u_hist_bank.g_half[0].g_sub[3].u_ram.g_flops.mem_r;
  assign rdata_view[0] = u_hist_bank.g_half[0].g_sub[0].u_ram.g_flops.rdata_r;
  assign rdata_view[1] = u_hist_bank.g_half[0].g_sub[1].u_ram.g_flops.rdata_r;
  assign rdata_view[2] = u_hist_bank.g_half[0].g_sub[2].u_ram.g_flops.rdata_r;
  assign rdata_view[3] = u_hist_bank.g_half[0].g_sub[3].u_ram.g_flops.rdata_r;

  always_comb begin
    counts_match = 1'b1;
    for (int word = 0; word < NUM_WORDS; word++) begin
      logic [KEY_W-1:0] key;
      logic [DATA_W-1:0] base;
      logic [1:0][1:0] inc;
      key  = {1'b0, (ROW_W + SUB_W)'(word)};
      base = mem_view[word%NUM_SUBS][word/NUM_SUBS];
      inc  = '0;
      if (u_hist_bank.r1_valid_r && (u_hist_bank.r1_key_r == key)) begin
        base = rdata_view[word%NUM_SUBS];
        inc[u_hist_bank.r1_odd_r] = inc[u_hist_bank.r1_odd_r] + 1'b1;
      end
      for (int idx = 0; idx < BUF_DEPTH; idx++) begin
        if (u_hist_bank.buf_valid_r[idx] && (u_hist_bank.buf_key_r[idx] == key)) begin
          base = u_hist_bank.buf_data_r[idx];
        end
      end
      if (u_hist_bank.r0_valid_r && (u_hist_bank.r0_key == key)) begin
        inc[u_hist_bank.r0_upd_r.bin_odd] = inc[u_hist_bank.r0_upd_r.bin_odd] + 1'b1;
      end
      stored[word][0] = add_sat(base[COUNT_W-1:0], inc[0]);
      stored[word][1] = add_sat(base[DATA_W-1:COUNT_W], inc[1]);
      counts_match    = counts_match && (stored[word] == model_r[word]);
    end

    // helpers that make the invariant inductive
    keys_unique = 1'b1;
    held = 4'(u_hist_bank.r0_valid_r) + 4'(u_hist_bank.r1_valid_r);
    half_ok     = !(u_hist_bank.r0_valid_r && u_hist_bank.r0_upd_r.ctx.half) &&
                  !(u_hist_bank.r1_valid_r && u_hist_bank.r1_key_r.half) &&
                  !(u_hist_bank.clr_pend_r && u_hist_bank.clr_half_r);
    for (int idx = 0; idx < BUF_DEPTH; idx++) begin
      held = held + 4'(u_hist_bank.buf_valid_r[idx]);
      if (u_hist_bank.buf_valid_r[idx]) begin
        half_ok = half_ok && !u_hist_bank.buf_key_r[idx].half;
        if (u_hist_bank.r1_valid_r && (u_hist_bank.r1_key_r == u_hist_bank.buf_key_r[idx])) begin
          keys_unique = 1'b0;
        end
        for (int other = idx + 1; other < BUF_DEPTH; other++) begin
          if (u_hist_bank.buf_valid_r[other] &&
              (u_hist_bank.buf_key_r[other] == u_hist_bank.buf_key_r[idx])) begin
            keys_unique = 1'b0;
          end
        end
      end
    end
    room_ok = (held <= 4'(BUF_DEPTH));
    read_data_ok = !u_hist_bank.r1_valid_r ||
                   (rdata_view[u_hist_bank.r1_key_r.sub] ==
                    mem_view[u_hist_bank.r1_key_r.sub][u_hist_bank.r1_key_r.row]);
    quiet_ok     = ((phase_r == PH_ACCUM) || (phase_r == PH_DRAIN) || (held == '0)) &&
                   (!u_hist_bank.clr_pend_r || ((phase_r == PH_WAIT) && (held == '0)));
  end

  // The model follows accepted updates and the zero writes of readout and clear.
  // It starts from the memory in the first cycle after reset, because the
  // memory is not reset and can still be written in the reset cycle.
  logic settled_r;

  always_ff @(posedge i_clk) begin
    settled_r <= rst_n;
    for (int word = 0; word < NUM_WORDS; word++) begin
      logic [1:0][COUNT_W-1:0] base;
      base = settled_r ? model_r[word] : stored[word];
      if (u_hist_bank.zero_cmd && (rd_addr[ROW_W+SUB_W-1:SUB_W] == ROW_W'(word / NUM_SUBS))) begin
        base = '0;
      end else if (u_hist_bank.clr_fire &&
                   (u_hist_bank.clr_addr_r[ROW_W+SUB_W-1:0] == (ROW_W + SUB_W)'(word))) begin
        base = '0;
      end else if (upd_valid && upd_ready && (upd_word == 3'(word))) begin
        base[i_upd_odd] = add_sat(base[i_upd_odd], 2'd1);
      end
      model_r[word] <= base;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties: the read-back count equals the accepted updates, saturated,
  // and the pipeline drains within its bound
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  f_counts_match :
  assert property (@(posedge i_clk) !rst_n || !settled_r || counts_match);
  f_keys_unique :
  assert property (@(posedge i_clk) !rst_n || keys_unique);
  f_room :
  assert property (@(posedge i_clk) !rst_n || room_ok);
  f_read_data :
  assert property (@(posedge i_clk) !rst_n || read_data_ok);
  f_quiet :
  assert property (@(posedge i_clk) !rst_n || quiet_ok);
  f_half :
  assert property (@(posedge i_clk) !rst_n || half_ok);
`ifndef FV_INDUCTION
  f_count_exact :
  assert property (@(posedge i_clk) !rst_n || !o_check || o_check_ok);
  f_drain_bound :
  assert property (@(posedge i_clk) !rst_n || (drain_r <= 5'(DRAIN_MAX)));
  f_no_stray_item :
  assert property (@(posedge i_clk) !rst_n || !item_valid || (phase_r == PH_WAIT));
`endif
`else
  // the simulator starts the memory unknown, so the check waits for the first clear
  logic cleared_r;


  always_ff @(posedge i_clk) begin
    if (!rst_n) cleared_r <= 1'b0;
    else if (phase_r == PH_ACCUM) cleared_r <= 1'b1;
  end

  a_counts_match :
  assert property (@(posedge i_clk) disable iff (!rst_n || !settled_r || !cleared_r) counts_match)
  else $error("stored counts differ from the accepted updates");
  a_keys_unique :
  assert property (@(posedge i_clk) disable iff (!rst_n) keys_unique)
  else $error("word held twice");
  a_room :
  assert property (@(posedge i_clk) disable iff (!rst_n) room_ok)
  else $error("more words held than the buffer takes");
  a_read_data :
  assert property (@(posedge i_clk) disable iff (!rst_n) read_data_ok)
  else $error("sum stage read data stale");
  a_quiet :
  assert property (@(posedge i_clk) disable iff (!rst_n) quiet_ok)
  else $error("updates held outside accumulation");
  a_half :
  assert property (@(posedge i_clk) disable iff (!rst_n) half_ok)
  else $error("update of the other half");
  a_count_exact :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_check |-> o_check_ok)
  else
    $error(
        "read-back count %0d %0d, updates %0d %0d",
        item.counts[0],
        item.counts[1],
        shadow_r[0],
        shadow_r[1]
    );
  a_drain_bound :
  assert property (@(posedge i_clk) disable iff (!rst_n) drain_r <= 5'(DRAIN_MAX))
  else $error("bank did not drain");
  a_no_stray_item :
  assert property (@(posedge i_clk) disable iff (!rst_n) item_valid |-> (phase_r == PH_WAIT))
  else $error("item without a read");
`endif

endmodule
