// =============================================================================
// mlh_regs.sv : APB4 registers, shadow and active sets, interrupts
// =============================================================================

module mlh_regs
  import mlh_pkg::*;
  import mlh_regmap_pkg::*;
#(
    parameter int NUM_PIXELS     = 128,
    parameter int NUM_PORTS      = 8,
    parameter int NUM_ECHOES     = 4,
    parameter int COINC_HOLD_MAX = mlh_coinc_pkg::COINC_HOLD_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,

    // active sets and global settings
    output row_cfg_t [1:0]                               o_row_cfg,
    output logic     [1:0][  NUM_PIXELS-1:0][ CAL_W-1:0] o_cal,
    output logic     [1:0][WALK_ENTRIES-1:0][WALK_W-1:0] o_walk,
    output glb_cfg_t                                     o_glb_cfg,

    // control pulses
    output logic o_run_start,
    output logic o_run_interleave,
    output logic o_run_stop,
    output logic o_stats_clear,

    // row and run status
    input logic                 i_row_start,
    input logic                 i_row_parity,
    input logic [         15:0] i_row_number,
    input logic                 i_run_busy,
    input logic                 i_run_interleaved,
    input logic [NUM_PORTS-1:0] i_port_down,

    // statistics and interrupts
    input  port_stats_t  [NUM_PORTS-1:0] i_port_stats,
    input  block_stats_t                 i_stats,
    input  irq_events_t                  i_irq_event,
    output logic                         o_irq
);

  localparam int WALK_IDX_W = $clog2(WALK_ENTRIES);
  localparam int TBL_IDX_W = 7;  // calibration and statistics word index
  localparam int CAL_IDX_W = $clog2(NUM_PIXELS);
  localparam int STATS_SLOTS = 1 << TBL_IDX_W;

  typedef enum logic [1:0] {
    CMT_IDLE,
    CMT_CHECK,
    CMT_PENDING
  } commit_state_e;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic          [  APB_ADDR_W-1:0]                               addr_q;
  logic                                                           write_q;
  logic          [  APB_DATA_W-1:0]                               wdata_q;
  logic          [APB_DATA_W/8-1:0]                               strb_q;

  logic                                                           access_first;
  logic                                                           ready_r;
  logic                                                           slverr_r;
  logic          [  APB_DATA_W-1:0]                               rdata_r;
  logic                                                           wr_go_r;

  logic                                                           aligned;
  logic                                                           in_ctl;
  logic                                                           in_row;
  logic                                                           in_walk;
  logic                                                           in_stats;
  logic                                                           in_cal;
  logic          [             3:0]                               row_idx;
  logic          [  WALK_IDX_W-1:0]                               walk_idx;
  logic          [   TBL_IDX_W-1:0]                               tbl_idx;
  logic          [   CAL_IDX_W-1:0]                               cal_idx;
  logic                                                           ctl_hit;
  logic                                                           ctl_ro;
  logic                                                           mapped;
  logic                                                           read_only;
  logic                                                           shadow_hit;
  logic                                                           commit_bit;
  logic                                                           locked;
  logic                                                           refuse;
  logic          [  APB_DATA_W-1:0]                               ctl_rdata;
  logic          [  APB_DATA_W-1:0]                               rdata_nxt;
  logic          [  APB_DATA_W-1:0]                               wr_word;

  logic                                                           wr_ctl;
  logic                                                           wr_row;
  logic                                                           wr_walk;
  logic                                                           wr_cal;
  logic                                                           commit_req;

  row_cfg_t                                                       shadow_row_r;
  logic          [WALK_ENTRIES-1:0][      WALK_W-1:0]             shadow_walk_r;
  logic          [  NUM_PIXELS-1:0][       CAL_W-1:0]             shadow_cal_r;
  row_cfg_t      [             1:0]                               active_row_r;
  logic          [             1:0][WALK_ENTRIES-1:0][WALK_W-1:0] active_walk_r;
  logic          [             1:0][  NUM_PIXELS-1:0][ CAL_W-1:0] active_cal_r;
  logic                                                           latest_parity_r;
  glb_cfg_t                                                       glb_r;
  logic          [COINC_HOLD_W-1:0]                               run_hold_r;
  logic                                                           run_start_take;

  commit_state_e                                                  commit_state_r;
  logic                                                           refused_r;
  logic          [   NUM_RULES-1:0]                               rules_r;
  logic          [COMMIT_ROW_W-1:0]                               commit_row_r;
  logic          [            15:0]                               row_number_r;
  logic                                                           check_busy;
  logic                                                           check_done;
  logic          [   NUM_RULES-1:0]                               check_rules;
  logic                                                           commit_refused;
  logic                                                           commit_loaded;

  logic                                                           run_start_r;
  logic                                                           interleave_r;
  logic                                                           run_stop_r;
  logic                                                           stats_clear_r;

  logic          [   NUM_PORTS-1:0]                               port_down_r;
  logic          [     NUM_IRQ-1:0]                               irq_status_r;
  logic          [     NUM_IRQ-1:0]                               irq_enable_r;
  logic          [     NUM_IRQ-1:0]                               irq_set;
  logic          [     NUM_IRQ-1:0]                               irq_clear;

  logic          [  APB_DATA_W-1:0]                               build_word;
  logic          [ STATS_SLOTS-1:0][  APB_DATA_W-1:0]             stats_word;
  logic                                                           unused_pprot;
  logic          [  APB_DATA_W-1:0]                               status_word;

  // ---------------------------------------------------------------------------
  // APB capture
  // ---------------------------------------------------------------------------
  // Request fields are sampled every cycle, in reset too, so the first access
  // phase after reset finds the address of a setup phase held during reset.
  always_ff @(posedge i_clk) begin
    addr_q  <= i_paddr;
    write_q <= i_pwrite;
    wdata_q <= i_pwdata;
    strb_q  <= i_pstrb;
  end

  assign access_first = i_psel && i_penable && !ready_r;
  assign unused_pprot = ^i_pprot;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  assign aligned = (addr_q[1:0] == 2'b00);
  assign in_ctl = (addr_q[11:6] == 6'h00);
  assign in_row = (addr_q[11:6] == REG_ROW_COARSE[11:6]);
  assign in_walk = (addr_q[11:8] == WALK_BASE[11:8]);
  assign in_stats = (addr_q[11:9] == STATS_BASE[11:9]);
  assign in_cal = (addr_q[11:9] == CAL_BASE[11:9]);
  assign row_idx = addr_q[5:2];
  assign walk_idx = addr_q[7:2];
  assign tbl_idx = addr_q[8:2];
  assign cal_idx = tbl_idx[CAL_IDX_W-1:0];

  always_comb begin
    build_word                                   = '0;
    build_word[BUILD_PIXELS_LSB+:BUILD_PIXELS_W] = BUILD_PIXELS_W'(NUM_PIXELS);
    build_word[BUILD_PORTS_LSB+:BUILD_PORTS_W]   = BUILD_PORTS_W'(NUM_PORTS);
    build_word[BUILD_ECHOES_LSB+:BUILD_ECHOES_W] = BUILD_ECHOES_W'(NUM_ECHOES);
    build_word[BUILD_STATS_LSB+:BUILD_STATS_W]   = BUILD_STATS_W'(NUM_STATS);
  end

  always_comb begin
    status_word                                           = '0;
    status_word[STATUS_RUN_BUSY]                          = i_run_busy;
    status_word[STATUS_COMMIT_CHECKING]                   = (commit_state_r == CMT_CHECK);
    status_word[STATUS_COMMIT_PENDING]                    = (commit_state_r == CMT_PENDING);
    status_word[STATUS_COMMIT_REFUSED]                    = refused_r;
    status_word[STATUS_RUN_INTERLEAVED]                   = i_run_interleaved;
    status_word[STATUS_PORT_DOWN_LSB+:STATUS_PORT_DOWN_W] = STATUS_PORT_DOWN_W'(i_port_down);
    status_word[STATUS_ROW_LSB+:STATUS_ROW_W]             = row_number_r;
  end

  always_comb begin
    ctl_hit   = 1'b1;
    ctl_ro    = 1'b0;
    ctl_rdata = '0;
    case (addr_q[5:0])
      REG_ID[5:0]: begin
        ctl_ro    = 1'b1;
        ctl_rdata = ID_VALUE;
      end
      REG_BUILD[5:0]: begin
        ctl_ro    = 1'b1;
        ctl_rdata = build_word;
      end
      REG_CTRL[5:0]: begin
        ctl_rdata = '0;
      end
      REG_STATUS[5:0]: begin
        ctl_ro    = 1'b1;
        ctl_rdata = status_word;
      end
      REG_COMMIT_RULES[5:0]: begin
        ctl_ro    = 1'b1;
        ctl_rdata = APB_DATA_W'(rules_r);
      end
      REG_COMMIT_ROW[5:0]: begin
        ctl_ro    = 1'b1;
        ctl_rdata = APB_DATA_W'(commit_row_r);
      end
      REG_IRQ_STATUS[5:0]: begin
        ctl_rdata = APB_DATA_W'(irq_status_r);
      end
      REG_IRQ_ENABLE[5:0]: begin
        ctl_rdata = APB_DATA_W'(irq_enable_r);
      end
      REG_GLB_LINK[5:0]: begin
        ctl_rdata[GLB_PRBS_MODE]                                = glb_r.prbs_mode;
        ctl_rdata[GLB_LINK_ERR_LIMIT_LSB+:GLB_LINK_ERR_LIMIT_W] = glb_r.link_err_limit;
        ctl_rdata[GLB_LINK_RECOVER_LSB+:GLB_LINK_RECOVER_W]     = glb_r.link_recover;
      end
      REG_GLB_ROWS[5:0]: begin
        ctl_rdata[GLB_ROW_COUNT_LSB+:GLB_ROW_COUNT_W] = glb_r.row_count;
      end
      REG_GLB_DMA_BASE[5:0]: begin
        ctl_rdata[GLB_DMA_BASE_LSB+:GLB_DMA_BASE_W] = glb_r.dma_base[GLB_DMA_BASE_LSB+:GLB_DMA_BASE_W];
      end
      REG_GLB_COINC[5:0]: begin
        ctl_rdata[GLB_COINC_HOLD_LSB+:GLB_COINC_HOLD_W] = glb_r.coinc_hold;
      end
      default: ctl_hit = 1'b0;
    endcase
  end

  // GLB_COINC hold after the write
  // The merge takes the register itself, not the read mux, to keep the mux
  // off the path into the refusal.
  logic [COINC_HOLD_W-1:0] hold_merged;
  logic                    hold_illegal;

  assign hold_merged = COINC_HOLD_W'(strobe_merge(
      APB_DATA_W'(glb_r.coinc_hold) << GLB_COINC_HOLD_LSB, wdata_q, strb_q
  ) >> GLB_COINC_HOLD_LSB);

  assign hold_illegal = (addr_q == REG_GLB_COINC) &&
                        ((hold_merged < COINC_HOLD_W'(COINC_HOLD_MIN)) ||
                         (hold_merged > COINC_HOLD_W'(COINC_HOLD_MAX)));

  // Transfers refused with PSLVERR
  assign mapped     = (in_ctl && ctl_hit) ||
                      (in_row && (int'(row_idx) < NUM_ROW_REGS)) ||
                      in_walk ||
                      (in_stats && (int'(tbl_idx) < NUM_STATS)) ||
                      (in_cal && (int'(tbl_idx) < NUM_PIXELS));
  assign read_only = (in_ctl && ctl_ro) || in_stats;
  assign shadow_hit = in_row || in_walk || in_cal;
  assign commit_bit = (addr_q == REG_CTRL) && strb_q[0] && wdata_q[CTRL_COMMIT];
  assign locked = (commit_state_r != CMT_IDLE);
  assign refuse     = !aligned || !mapped ||
                      (write_q && read_only) ||
                      (write_q && locked && (shadow_hit || commit_bit)) ||
                      (write_q && hold_illegal);

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // Spare slots and the slots of ports that the build lacks read as zero.
  // Slots past NUM_STATS are also refused by the decode.
  always_comb begin
    stats_word = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      stats_word[STAT_PORT_BASE+port*STAT_PORT_SLOTS+:STAT_PORT_SLOTS] =
          port_stats_slots(i_port_stats[port]);
    end
    stats_word[STAT_SHOTS]          = i_stats.shots;
    stats_word[STAT_INVALID_SHOTS]  = i_stats.invalid_shots;
    stats_word[STAT_STRAY_STROBES]  = i_stats.stray_strobes;
    stats_word[STAT_LATE_EVENTS]    = i_stats.late_events;
    stats_word[STAT_ORPHANS]        = i_stats.orphans;
    stats_word[STAT_DISCARDS]       = i_stats.discards;
    stats_word[STAT_OUT_OF_WINDOW]  = i_stats.out_of_window;
    stats_word[STAT_SATURATIONS]    = i_stats.saturations;
    stats_word[STAT_BINNED]         = i_stats.binned;
    stats_word[STAT_ROWS]           = i_stats.rows;
    stats_word[STAT_ERR_DROPPED]    = i_stats.err_dropped;
    stats_word[STAT_DMA_ERRORS]     = i_stats.dma_errors;
    stats_word[STAT_INVALID_EVENTS] = i_stats.invalid_events;
    stats_word[STAT_ECHOES]         = i_stats.echoes;
    stats_word[STAT_PASS_WAIT]      = i_stats.pass_wait;
    stats_word[STAT_COINC_REJECTS]  = i_stats.coinc_rejects;
    stats_word[STAT_GHOSTS]         = i_stats.ghosts;
  end

  always_comb begin
    rdata_nxt = '0;
    if (in_ctl) begin
      rdata_nxt = ctl_rdata;
    end else if (in_row) begin
      rdata_nxt = row_word(addr_q[5:0], shadow_row_r);
    end else if (in_walk) begin
      rdata_nxt = APB_DATA_W'($signed(shadow_walk_r[walk_idx]));
    end else if (in_stats) begin
      rdata_nxt = stats_word[tbl_idx];
    end else if (in_cal) begin
      rdata_nxt = APB_DATA_W'($signed(shadow_cal_r[cal_idx]));
    end
  end

  // ---------------------------------------------------------------------------
  // Response, one wait state
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r  <= 1'b0;
      slverr_r <= 1'b0;
      rdata_r  <= '0;
      wr_go_r  <= 1'b0;
    end else begin
      ready_r  <= access_first;
      slverr_r <= access_first && refuse;
      rdata_r  <= (access_first && !write_q && !refuse) ? rdata_nxt : '0;
      wr_go_r  <= access_first && write_q && !refuse;
    end
  end

  // gated by the reset, so the port is low before the first reset edge
  assign o_pready  = ready_r && i_rst_n;
  assign o_pslverr = slverr_r;
  assign o_prdata  = rdata_r;

  // ---------------------------------------------------------------------------
  // Write targets, in the completing cycle
  // ---------------------------------------------------------------------------
  // The merged word is formed in the first access cycle, beside the read
  // data. Only this access writes the targets, so it still holds their value
  // when the write completes.
  logic [APB_DATA_W-1:0] wr_word_r;

  always_ff @(posedge i_clk) begin
    if (access_first) begin
      wr_word_r <= strobe_merge(rdata_nxt, wdata_q, strb_q);
    end
  end

  assign wr_word    = wr_word_r;
  assign wr_ctl     = wr_go_r && in_ctl;
  assign wr_row     = wr_go_r && in_row;
  assign wr_walk    = wr_go_r && in_walk;
  assign wr_cal     = wr_go_r && in_cal;
  assign commit_req = wr_ctl && commit_bit;

  // ---------------------------------------------------------------------------
  // Control pulses
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_start_r   <= 1'b0;
      interleave_r  <= 1'b0;
      run_stop_r    <= 1'b0;
      stats_clear_r <= 1'b0;
    end else begin
      run_start_r <= wr_ctl && (addr_q == REG_CTRL) && strb_q[0] && wdata_q[CTRL_RUN_START];
      interleave_r  <= wr_ctl && (addr_q == REG_CTRL) && strb_q[0] && wdata_q[CTRL_RUN_START]
                       && wdata_q[CTRL_INTERLEAVE];
      run_stop_r <= wr_ctl && (addr_q == REG_CTRL) && strb_q[0] && wdata_q[CTRL_RUN_STOP];
      stats_clear_r <= wr_ctl && (addr_q == REG_CTRL) && strb_q[0] && wdata_q[CTRL_STATS_CLEAR];
    end
  end

  assign o_run_start      = run_start_r;
  assign o_run_interleave = interleave_r;
  assign o_run_stop       = run_stop_r;
  assign o_stats_clear    = stats_clear_r;

  // ---------------------------------------------------------------------------
  // Global settings
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      glb_r <= glb_cfg_reset();
    end else if (wr_ctl) begin
      case (addr_q)
        REG_GLB_LINK: begin
          glb_r.prbs_mode      <= wr_word[GLB_PRBS_MODE];
          glb_r.link_err_limit <= wr_word[GLB_LINK_ERR_LIMIT_LSB+:GLB_LINK_ERR_LIMIT_W];
          glb_r.link_recover   <= wr_word[GLB_LINK_RECOVER_LSB+:GLB_LINK_RECOVER_W];
        end
        REG_GLB_ROWS: begin
          glb_r.row_count <= wr_word[GLB_ROW_COUNT_LSB+:GLB_ROW_COUNT_W];
        end
        REG_GLB_DMA_BASE: begin
          glb_r.dma_base <= {wr_word[GLB_DMA_BASE_LSB+:GLB_DMA_BASE_W], 4'h0};
        end
        REG_GLB_COINC: begin
          glb_r.coinc_hold <= wr_word[GLB_COINC_HOLD_LSB+:GLB_COINC_HOLD_W];
        end
        default: ;
      endcase
    end
  end

  // The hold is taken at the edge where the run start pulse meets an idle
  // sequencer, which is the edge at which the sequencer begins the run. A run
  // that ends at the edge completing the CTRL write still lets the next one
  // start, so RUN_BUSY at that earlier edge would miss it.
  assign run_start_take = run_start_r && !i_run_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_hold_r <= RST_COINC_HOLD;
    end else if (run_start_take) begin
      run_hold_r <= glb_r.coinc_hold;
    end
  end

  always_comb begin
    o_glb_cfg            = glb_r;
    o_glb_cfg.coinc_hold = run_hold_r;
  end

  // ---------------------------------------------------------------------------
  // Shadow set
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_row_r <= row_cfg_reset(3'(NUM_ECHOES));
    end else if (wr_row) begin
      shadow_row_r <= row_apply(addr_q[5:0], shadow_row_r, wr_word);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_walk_r <= '0;
    end else if (wr_walk) begin
      shadow_walk_r[walk_idx] <= wr_word[WALK_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_cal_r <= '0;
    end else if (wr_cal) begin
      shadow_cal_r[cal_idx] <= wr_word[CAL_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Active sets, loaded at a row start of their parity
  // ---------------------------------------------------------------------------
  // Without a commit a row takes the set of the latest row start, which is
  // not always the other parity's set, because every run begins at row 0. A
  // row start of the latest row's parity keeps its own set, so no wide
  // multiplexer is needed.
  assign commit_loaded = i_row_start && (commit_state_r == CMT_PENDING);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latest_parity_r <= 1'b0;
    end else if (i_row_start) begin
      latest_parity_r <= i_row_parity;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int parity = 0; parity < 2; parity++) begin
        active_row_r[parity]  <= row_cfg_reset(3'(NUM_ECHOES));
        active_walk_r[parity] <= '0;
        active_cal_r[parity]  <= '0;
      end
    end else if (i_row_start) begin
      if (commit_state_r == CMT_PENDING) begin
        active_row_r[i_row_parity]  <= shadow_row_r;
        active_walk_r[i_row_parity] <= shadow_walk_r;
        active_cal_r[i_row_parity]  <= shadow_cal_r;
      end else if (i_row_parity != latest_parity_r) begin
        active_row_r[i_row_parity]  <= active_row_r[!i_row_parity];
        active_walk_r[i_row_parity] <= active_walk_r[!i_row_parity];
        active_cal_r[i_row_parity]  <= active_cal_r[!i_row_parity];
      end
    end
  end

  assign o_row_cfg = active_row_r;
  assign o_walk    = active_walk_r;
  assign o_cal     = active_cal_r;

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  mlh_regs_check #(
      .NUM_PIXELS(NUM_PIXELS),
      .NUM_ECHOES(NUM_ECHOES)
  ) u_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (commit_req),
      .i_row_cfg(shadow_row_r),
      .i_cal    (shadow_cal_r),
      .o_busy   (check_busy),
      .o_done   (check_done),
      .o_rules  (check_rules)
  );

  assign commit_refused = check_done && (check_rules != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_state_r <= CMT_IDLE;
      refused_r      <= 1'b0;
      rules_r        <= '0;
      commit_row_r   <= '0;
    end else begin
      case (commit_state_r)
        CMT_IDLE: begin
          if (commit_req) begin
            commit_state_r <= CMT_CHECK;
            refused_r      <= 1'b0;
            rules_r        <= '0;
          end
        end
        CMT_CHECK: begin
          if (check_done) begin
            commit_state_r <= commit_refused ? CMT_IDLE : CMT_PENDING;
            refused_r      <= commit_refused;
            rules_r        <= check_rules;
          end
        end
        CMT_PENDING: begin
          if (i_row_start) begin
            commit_state_r <= CMT_IDLE;
            commit_row_r   <= i_row_number;
          end
        end
        default: commit_state_r <= CMT_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_number_r <= '0;
    end else if (i_row_start) begin
      row_number_r <= i_row_number;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_set                     = '0;
    irq_set[IRQ_ROW_DONE]       = i_irq_event.row_done;
    irq_set[IRQ_RUN_DONE]       = i_irq_event.run_done;
    irq_set[IRQ_COMMIT_REFUSED] = commit_refused;
    irq_set[IRQ_COMMIT_DONE]    = commit_loaded;
    irq_set[IRQ_PORT_DOWN]      = |(i_port_down & ~port_down_r);
    irq_set[IRQ_ERR_OVERFLOW]   = i_irq_event.err_overflow;
    irq_set[IRQ_DMA_ERROR]      = i_irq_event.dma_error;
    irq_set[IRQ_OVERRUN]        = i_irq_event.overrun;
  end

  assign irq_clear = (wr_ctl && (addr_q == REG_IRQ_STATUS) && strb_q[0]) ?
                     wdata_q[NUM_IRQ-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_down_r  <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      port_down_r  <= i_port_down;
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      if (wr_ctl && (addr_q == REG_IRQ_ENABLE)) begin
        irq_enable_r <= wr_word[NUM_IRQ-1:0];
      end
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // ---------------------------------------------------------------------------
  // Build checks
  // ---------------------------------------------------------------------------
  // GLB_COINC leaves reset at 472, so a smaller hold limit would start the
  // register outside the range that its writes keep.
  if ((COINC_HOLD_MAX < int'(RST_COINC_HOLD)) || (COINC_HOLD_MAX >= (1 << COINC_HOLD_W)))
  begin : g_hold_limit
    $error(
        "COINC_HOLD_MAX %0d outside %0d to %0d",
        COINC_HOLD_MAX,
        RST_COINC_HOLD,
        (1 << COINC_HOLD_W) - 1
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable)
  else $error("PREADY outside an access phase");
  a_slverr_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  // A reset released at a clock edge leaves the attempt of that edge enabled,
  // so the antecedent takes i_rst_n to keep the state from before reset out.
  a_one_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_psel && i_penable && !o_pready |=> o_pready);
  a_addr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable |-> addr_q == i_paddr)
  else $error("PADDR changed between setup and access");
  a_check_matches_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_busy |-> commit_state_r == CMT_CHECK);
  a_shadow_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    locked |-> !(wr_row || wr_walk || wr_cal));
  a_hold_at_run_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !run_start_take |=> $stable(
      run_hold_r
  ))
  else $error("run hold changed outside a run start");
  a_hold_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (glb_r.coinc_hold >= COINC_HOLD_W'(COINC_HOLD_MIN)) &&
    (glb_r.coinc_hold <= COINC_HOLD_W'(COINC_HOLD_MAX)) &&
    (run_hold_r >= COINC_HOLD_W'(COINC_HOLD_MIN)) &&
    (run_hold_r <= COINC_HOLD_W'(COINC_HOLD_MAX)))
  else $error("coincidence hold outside %0d to %0d", COINC_HOLD_MIN, COINC_HOLD_MAX);
  for (genvar parity = 0; parity < 2; parity++) begin : g_active_check
    localparam int SET_W = $bits(row_cfg_t) + NUM_PIXELS * CAL_W + WALK_ENTRIES * WALK_W;

    logic             load;
    logic [SET_W-1:0] set;

    assign load = i_row_start && (i_row_parity == 1'(parity));
    assign set  = {active_row_r[parity], active_cal_r[parity], active_walk_r[parity]};

    logic             load_q;
    logic [SET_W-1:0] set_q;

    // A reset edge counts as a load, because the copy keeps the set from
    // before it and a reset of one cycle would otherwise fail the check.
    always_ff @(posedge i_clk) begin
      load_q <= load || !i_rst_n;
      set_q  <= set;
    end

    a_active_only_at_row_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !load_q |-> set == set_q)
    else $error("active set changed outside a row start of its parity");
  end
`endif

endmodule
