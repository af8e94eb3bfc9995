// =============================================================================
// mlh_top.sv : lidar histogramming and ranging processor top level
// =============================================================================

module mlh_top
  import mlh_pkg::*;
#(
  parameter int NUM_PIXELS = 128,
  parameter int NUM_PORTS  = 8,
  parameter int NUM_ECHOES = 4,

  // largest coincidence hold of the build, cycles
  parameter int COINC_HOLD_MAX = mlh_coinc_pkg::COINC_HOLD_MAX
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // event ports
  input  logic [NUM_PORTS-1:0]                i_ev_valid,
  input  logic [NUM_PORTS-1:0]                i_ev_seg,
  input  logic [NUM_PORTS-1:0][HALF_W-1:0]    i_ev_data,
  input  logic [NUM_PORTS-1:0]                i_ev_parity,

  // shot strobe and laser
  input  logic                                i_ref_valid,
  input  logic [STAMP_W-1:0]                  i_ref_time,
  output logic                                o_fire,
  output logic [DITHER_W-1:0]                 o_fire_dither,
  output logic [15:0]                         o_fire_row,

  // APB4 slave
  input  logic                                i_psel,
  input  logic                                i_penable,
  input  logic                                i_pwrite,
  input  logic [APB_ADDR_W-1:0]               i_paddr,
  input  logic [APB_DATA_W-1:0]               i_pwdata,
  input  logic [APB_DATA_W/8-1:0]             i_pstrb,
  input  logic [2:0]                          i_pprot,
  output logic [APB_DATA_W-1:0]               o_prdata,
  output logic                                o_pready,
  output logic                                o_pslverr,

  // AXI4-Stream row records
  output logic                                o_tvalid,
  input  logic                                i_tready,
  output logic [AXIS_W-1:0]                   o_tdata,
  output logic                                o_tlast,

  // AXI4 histogram write master
  output logic [AXI_ID_W-1:0]                 o_awid,
  output logic [AXI_ADDR_W-1:0]               o_awaddr,
  output logic [7:0]                          o_awlen,
  output logic [2:0]                          o_awsize,
  output logic [1:0]                          o_awburst,
  output logic [3:0]                          o_awcache,
  output logic [2:0]                          o_awprot,
  output logic                                o_awvalid,
  input  logic                                i_awready,
  output logic [AXI_DATA_W-1:0]               o_wdata,
  output logic [AXI_DATA_W/8-1:0]             o_wstrb,
  output logic                                o_wlast,
  output logic                                o_wvalid,
  input  logic                                i_wready,
  input  logic [AXI_ID_W-1:0]                 i_bid,
  input  logic [1:0]                          i_bresp,
  input  logic                                i_bvalid,
  output logic                                o_bready,

  // interrupt
  output logic                                o_irq
);

  // ---------------------------------------------------------------------------
  // Build sizes
  // ---------------------------------------------------------------------------
  localparam int PIX_PER_BANK = NUM_PIXELS / NUM_BANKS;
  localparam int PIX_PER_PORT = NUM_PIXELS / NUM_PORTS;
  localparam int NUM_DEC      = 2 * NUM_PORTS + 2 * NUM_BANKS;
  localparam int NUM_ERR_SRC  = NUM_PORTS + 4;

  // ---------------------------------------------------------------------------
  // Configuration and statistics
  // ---------------------------------------------------------------------------
  row_cfg_t [1:0]                               row_cfg;
  logic [1:0][NUM_PIXELS-1:0][CAL_W-1:0]        cal;
  logic [1:0][WALK_ENTRIES-1:0][WALK_W-1:0]     walk;
  glb_cfg_t                                     glb_cfg;
  logic                                         run_start;
  logic                                         run_interleave;
  logic                                         run_stop;
  logic                                         stats_clear;
  port_stats_t [NUM_PORTS-1:0]                  port_stats;
  block_stats_t                                 stats;
  irq_events_t                                  irq_event;

  // ---------------------------------------------------------------------------
  // Sequencer and pass control
  // ---------------------------------------------------------------------------
  shot_entry_t [NUM_TAGS-1:0]                   shot_table;
  logic                                         retire;
  logic [TAG_W-1:0]                             retire_tag;
  logic                                         retire_valid_shot;
  pass_ctx_t                                    retire_ctx;
  logic                                         pass_start;
  pass_info_t                                   pass_start_info;
  logic                                         pass_end;
  pass_info_t                                   pass_end_info;
  logic                                         row_start;
  logic [15:0]                                  row_number;
  logic                                         row_parity;
  logic                                         run_busy;
  logic [1:0][SHOTS_W-1:0]                      valid_shots;
  logic [1:0]                                   half_clear;
  logic                                         zoom_done;
  logic                                         row_closed;
  logic                                         row_closed_parity;
  logic                                         run_interleaved;
  logic [1:0]                                   live_halves;
  logic [1:0]                                   live_parities;

  logic [NUM_PORTS-1:0]                         inflight_inc;
  logic [NUM_PORTS-1:0]                         inflight_inc_half;
  logic [NUM_DEC-1:0]                           inflight_dec;
  logic [NUM_DEC-1:0]                           inflight_dec_half;
  logic [NUM_BANKS-1:0][1:0]                    bank_busy;
  logic [1:0][mlh_event_pkg::INFLIGHT_REJECT_W-1:0] reject_dec;

  // ---------------------------------------------------------------------------
  // Event path
  // ---------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]                         rx_valid;
  event_t [NUM_PORTS-1:0]                       rx_event;
  logic [NUM_PORTS-1:0]                         port_down;
  logic [NUM_PORTS-1:0]                         link_err;
  logic [NUM_PORTS-1:0][PIXEL_W-1:0]            link_err_pixel;
  logic [NUM_PORTS-1:0]                         early;
  logic [NUM_PORTS-1:0][TAG_W-1:0]              early_tag;
  logic [NUM_PORTS-1:0]                         late_event;
  logic [NUM_PORTS-1:0]                         invalid_event;
  logic [NUM_PORTS-1:0]                         cev_valid;
  cevent_t [NUM_PORTS-1:0]                      cev;

  logic [NUM_BANKS-1:0]                         bq_valid;
  logic [NUM_BANKS-1:0]                         bq_ready;
  bevent_t [NUM_BANKS-1:0]                      bq;
  logic [1:0][NUM_PIXELS-1:0][SHOTS_W-1:0]      discards;
  logic [1:0][NUM_PIXELS-1:0]                   pix_overrun;
  logic [1:0][NUM_PIXELS-1:0]                   pix_link;
  logic [1:0][NUM_PIXELS-1:0][PIX_TOTAL_W-1:0]  reject;

  logic [NUM_BANKS-1:0]                         upd_valid;
  logic [NUM_BANKS-1:0]                         upd_ready;
  hupdate_t [NUM_BANKS-1:0]                     upd;
  logic [NUM_BANKS-1:0][1:0][PIX_PER_BANK-1:0]  pix_saturated;
  logic [NUM_BANKS-1:0][1:0][PIX_PER_BANK-1:0][MAX_WINDOWS-1:0][TOTSUM_W-1:0] tot_sum;

  // ---------------------------------------------------------------------------
  // Readout path
  // ---------------------------------------------------------------------------
  logic                                         rd_valid;
  logic                                         rd_clear;
  logic                                         rd_half;
  logic [WORD_ADDR_W-1:0]                       rd_addr;
  lane_item_t                                   rd_meta;
  logic [NUM_BANKS-1:0]                         item_valid;
  lane_item_t [NUM_BANKS-1:0]                   item;
  pix_ctx_t [NUM_BANKS-1:0]                     item_ctx;
  logic                                         lanes_ready;
  logic [NUM_BANKS-1:0]                         pileup_ready;
  logic                                         dma_ready;
  logic                                         readout_busy;

  logic [NUM_BANKS-1:0]                         cb_valid;
  logic [NUM_BANKS-1:0]                         cb_ready;
  cbin_item_t [NUM_BANKS-1:0]                   cb;
  pix_ctx_t [NUM_BANKS-1:0]                     cb_ctx;

  logic [NUM_BANKS-1:0]                         cand_valid;
  logic [NUM_BANKS-1:0]                         cand_ready;
  coarse_result_t [NUM_BANKS-1:0]               cand;
  logic                                         zoom_in_valid;
  zoom_result_t                                 zoom_in;
  logic [NUM_BANKS-1:0]                         meas_valid;
  logic [NUM_BANKS-1:0]                         meas_ready;
  echo_meas_t [NUM_BANKS-1:0]                   meas;

  zoom_pixel_t [1:0][NUM_BANKS-1:0][PIX_PER_BANK-1:0] zoom_table;

  logic                                         echo_valid;
  logic                                         echo_ready;
  range_out_t                                   echo;

  logic [NUM_ERR_SRC-1:0]                       err_valid;
  err_event_t [NUM_ERR_SRC-1:0]                 err;
  logic [1:0][ERR_LOST_W-1:0]                   err_lost;
  logic [1:0][ERR_LOST_W-1:0]                   seq_err_lost;
  logic [NUM_PORTS-1:0][1:0]                    rx_err_lost;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  mlh_regs #(
    .NUM_PIXELS     (NUM_PIXELS),
    .NUM_PORTS      (NUM_PORTS),
    .NUM_ECHOES     (NUM_ECHOES),
    .COINC_HOLD_MAX (COINC_HOLD_MAX)
  ) u_regs (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .i_pstrb        (i_pstrb),
    .i_pprot        (i_pprot),
    .o_prdata       (o_prdata),
    .o_pready       (o_pready),
    .o_pslverr      (o_pslverr),
    .o_row_cfg      (row_cfg),
    .o_cal          (cal),
    .o_walk         (walk),
    .o_glb_cfg      (glb_cfg),
    .o_run_start    (run_start),
    .o_run_interleave (run_interleave),
    .o_run_stop     (run_stop),
    .o_stats_clear  (stats_clear),
    .i_row_start    (row_start),
    .i_row_parity   (row_parity),
    .i_row_number   (row_number),
    .i_run_busy     (run_busy),
    .i_run_interleaved (run_interleaved),
    .i_port_down    (port_down),
    .i_port_stats   (port_stats),
    .i_stats        (stats),
    .i_irq_event    (irq_event),
    .o_irq          (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Shot sequencer
  // ---------------------------------------------------------------------------
  mlh_shot_seq #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_DEC   (NUM_DEC)
  ) u_shot_seq (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_row_cfg           (row_cfg),
    .i_glb_cfg           (glb_cfg),
    .i_run_start         (run_start),
    .i_run_interleave    (run_interleave),
    .i_run_stop          (run_stop),
    .i_stats_clear       (stats_clear),
    .o_fire              (o_fire),
    .o_fire_dither       (o_fire_dither),
    .o_fire_row          (o_fire_row),
    .i_ref_valid         (i_ref_valid),
    .i_ref_time          (i_ref_time),
    .o_shot_table        (shot_table),
    .i_early             (early),
    .i_early_tag         (early_tag),
    .o_retire            (retire),
    .o_retire_tag        (retire_tag),
    .o_retire_valid_shot (retire_valid_shot),
    .o_retire_ctx        (retire_ctx),
    .o_valid_shots       (valid_shots),
    .i_inflight_inc      (inflight_inc),
    .i_inflight_inc_half (inflight_inc_half),
    .i_inflight_dec      (inflight_dec),
    .i_inflight_dec_half (inflight_dec_half),
    .i_reject_dec        (reject_dec),
    .i_bank_busy         (bank_busy),
    .o_pass_start        (pass_start),
    .o_pass_start_info   (pass_start_info),
    .o_pass_end          (pass_end),
    .o_pass_end_info     (pass_end_info),
    .i_half_clear        (half_clear),
    .i_zoom_done         (zoom_done),
    .i_row_closed        (row_closed),
    .i_row_closed_parity (row_closed_parity),
    .o_row_start         (row_start),
    .o_row_number        (row_number),
    .o_row_parity        (row_parity),
    .o_run_busy          (run_busy),
    .o_run_interleaved   (run_interleaved),
    .o_live_halves       (live_halves),
    .o_live_parities     (live_parities),
    .o_stat_shots        (stats.shots),
    .o_stat_invalid      (stats.invalid_shots),
    .o_stat_stray        (stats.stray_strobes),
    .o_stat_pass_wait    (stats.pass_wait),
    .o_irq_row_done      (irq_event.row_done),
    .o_irq_run_done      (irq_event.run_done),
    .o_err_valid         (err_valid[NUM_PORTS]),
    .o_err               (err[NUM_PORTS]),
    .o_err_lost          (seq_err_lost)
  );

  // ---------------------------------------------------------------------------
  // Event receivers and port-side time correction
  // ---------------------------------------------------------------------------
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    mlh_event_rx #(
      .PORT         (port),
      .PIX_PER_PORT (PIX_PER_PORT)
    ) u_event_rx (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (i_ev_valid[port]),
      .i_seg             (i_ev_seg[port]),
      .i_data            (i_ev_data[port]),
      .i_parity          (i_ev_parity[port]),
      .i_glb_cfg         (glb_cfg),
      .i_stats_clear     (stats_clear),
      .i_err_parities    (live_parities),
      .o_valid           (rx_valid[port]),
      .o_event           (rx_event[port]),
      .o_port_down       (port_down[port]),
      .o_link_err        (link_err[port]),
      .o_link_err_pixel  (link_err_pixel[port]),
      .o_cnt_single      (port_stats[port].single),
      .o_cnt_multi       (port_stats[port].multi),
      .o_cnt_slip        (port_stats[port].slip),
      .o_cnt_down        (port_stats[port].down),
      .o_cnt_prbs_single (port_stats[port].prbs_single),
      .o_cnt_prbs_multi  (port_stats[port].prbs_multi),
      .o_err_valid       (err_valid[port]),
      .o_err             (err[port]),
      .o_err_lost        (rx_err_lost[port])
    );

    mlh_time_corr u_time_corr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (rx_valid[port]),
      .i_event         (rx_event[port]),
      .i_shot_table    (shot_table),
      .o_valid         (cev_valid[port]),
      .o_event         (cev[port]),
      .o_inflight_inc  (inflight_inc[port]),
      .o_inflight_half (inflight_inc_half[port]),
      .o_early         (early[port]),
      .o_early_tag     (early_tag[port]),
      .o_late          (late_event[port]),
      .o_invalid       (invalid_event[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Router, admission and bank queues
  // ---------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][STATS_W-1:0] cnt_overrun;
  logic [NUM_PORTS-1:0][STATS_W-1:0] cnt_down_shots;

  mlh_router #(
    .NUM_PIXELS (NUM_PIXELS),
    .NUM_PORTS  (NUM_PORTS),
    .LINE_DEPTH (COINC_HOLD_MAX / 2)
  ) u_router (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_row_cfg           (row_cfg),
    .i_stats_clear       (stats_clear),
    .i_shot_table        (shot_table),
    .i_valid             (cev_valid),
    .i_event             (cev),
    .i_port_down         (port_down),
    .i_link_err          (link_err),
    .i_link_err_pixel    (link_err_pixel),
    .i_link_halves       (live_halves),
    .i_cal               (cal),
    .i_coinc_hold        (glb_cfg.coinc_hold),
    .i_retire            (retire),
    .i_retire_tag        (retire_tag),
    .i_retire_valid_shot (retire_valid_shot),
    .i_retire_ctx        (retire_ctx),
    .i_pass_start        (pass_start),
    .i_pass_start_info   (pass_start_info),
    .o_bq_valid          (bq_valid),
    .o_bq                (bq),
    .i_bq_ready          (bq_ready),
    .o_discards          (discards),
    .o_pix_overrun       (pix_overrun),
    .o_pix_link          (pix_link),
    .o_reject            (reject),
    .o_reject_dec        (reject_dec),
    .o_inflight_dec      (inflight_dec[2*NUM_PORTS-1:0]),
    .o_inflight_dec_half (inflight_dec_half[2*NUM_PORTS-1:0]),
    .o_cnt_overrun       (cnt_overrun),
    .o_cnt_down_shots    (cnt_down_shots),
    .o_stat_orphans      (stats.orphans),
    .o_stat_discards     (stats.discards),
    .o_stat_coinc_rejects (stats.coinc_rejects),
    .o_irq_overrun       (irq_event.overrun),
    .o_err_valid         (err_valid[NUM_PORTS+1]),
    .o_err               (err[NUM_PORTS+1])
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_stats
    assign port_stats[port].overrun    = cnt_overrun[port];
    assign port_stats[port].down_shots = cnt_down_shots[port];
  end

  // late and invalid-shot events
  mlh_event_stats #(
    .NUM_PORTS (NUM_PORTS)
  ) u_event_stats (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_stats_clear  (stats_clear),
    .i_late         (late_event),
    .i_invalid      (invalid_event),
    .o_stat_late    (stats.late_events),
    .o_stat_invalid (stats.invalid_events)
  );

  // ---------------------------------------------------------------------------
  // Bank slices: bin mapping and accumulation
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] oow_pulse;
  logic [NUM_BANKS-1:0] binned_pulse;
  logic [NUM_BANKS-1:0][mlh_accum_pkg::SAT_CNT_W-1:0] sat_pulse;
  logic [NUM_BANKS-1:0][1:0][PIX_PER_BANK-1:0][mlh_accum_pkg::OOW_W-1:0] oow_total;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    mlh_bin_map #(
      .BANK         (bank),
      .NUM_PIXELS   (NUM_PIXELS),
      .PIX_PER_BANK (PIX_PER_BANK)
    ) u_bin_map (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_row_cfg       (row_cfg),
      .i_cal           (cal),
      .i_zoom          ({zoom_table[1][bank], zoom_table[0][bank]}),
      .i_pass_start    (pass_start),
      .i_pass_start_info (pass_start_info),
      .i_valid         (bq_valid[bank]),
      .i_event         (bq[bank]),
      .o_ready         (bq_ready[bank]),
      .o_valid         (upd_valid[bank]),
      .o_update        (upd[bank]),
      .i_ready         (upd_ready[bank]),
      .o_oow           (oow_pulse[bank]),
      .o_oow_total     (oow_total[bank]),
      .o_inflight_dec  (inflight_dec[2*NUM_PORTS+bank]),
      .o_inflight_half (inflight_dec_half[2*NUM_PORTS+bank])
    );

    mlh_hist_bank #(
      .PIX_PER_BANK (PIX_PER_BANK)
    ) u_hist_bank (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_pass_start    (pass_start),
      .i_pass_start_info (pass_start_info),
      .i_valid         (upd_valid[bank]),
      .i_update        (upd[bank]),
      .o_ready         (upd_ready[bank]),
      .i_rd_valid      (rd_valid),
      .i_rd_clear      (rd_clear),
      .i_rd_half       (rd_half),
      .i_rd_addr       (rd_addr),
      .i_rd_meta       (rd_meta),
      .o_item_valid    (item_valid[bank]),
      .o_item          (item[bank]),
      .i_item_ready    (lanes_ready),
      .o_saturated     (pix_saturated[bank]),
      .o_tot_sum       (tot_sum[bank]),
      .o_busy          (bank_busy[bank]),
      .o_binned        (binned_pulse[bank]),
      .o_sat           (sat_pulse[bank]),
      .o_inflight_dec  (inflight_dec[2*NUM_PORTS+NUM_BANKS+bank]),
      .o_inflight_half (inflight_dec_half[2*NUM_PORTS+NUM_BANKS+bank])
    );
  end

  mlh_bank_stats u_bank_stats (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_stats_clear  (stats_clear),
    .i_oow          (oow_pulse),
    .i_binned       (binned_pulse),
    .i_sat          (sat_pulse),
    .o_stat_oow     (stats.out_of_window),
    .o_stat_binned  (stats.binned),
    .o_stat_sat     (stats.saturations)
  );

  // ---------------------------------------------------------------------------
  // Readout sequencer, lockstep over all banks
  // ---------------------------------------------------------------------------
  assign lanes_ready = (&pileup_ready) & dma_ready;

  mlh_readout_seq #(
    .NUM_PIXELS   (NUM_PIXELS),
    .PIX_PER_BANK (PIX_PER_BANK)
  ) u_readout_seq (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_row_cfg       (row_cfg),
    .i_pass_end      (pass_end),
    .i_pass_end_info (pass_end_info),
    .i_valid_shots   (valid_shots),
    .i_discards      (discards),
    .i_pix_overrun   (pix_overrun),
    .i_pix_link      (pix_link),
    .i_saturated     (pix_saturated),
    .i_oow_total     (oow_total),
    .i_reject        (reject),
    .i_zoom          (zoom_table),
    .o_rd_valid      (rd_valid),
    .o_rd_clear      (rd_clear),
    .o_rd_half       (rd_half),
    .o_rd_addr       (rd_addr),
    .o_rd_meta       (rd_meta),
    .i_item_valid    (item_valid),
    .i_item          (item),
    .i_lanes_ready   (lanes_ready),
    .o_item_ctx      (item_ctx),
    .o_half_clear    (half_clear),
    .o_busy          (readout_busy)
  );

  // ---------------------------------------------------------------------------
  // Lanes: pile-up correction and peak detection
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] lane_err_valid;
  err_event_t [NUM_BANKS-1:0] lane_err;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_lane
    mlh_pileup #(
      .PIX_PER_BANK (PIX_PER_BANK),
      .BANK         (bank)
    ) u_pileup (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_row_cfg  (row_cfg),
      .i_zoom     ({zoom_table[1][bank], zoom_table[0][bank]}),
      .i_valid    (item_valid[bank] & lanes_ready),
      .i_item     (item[bank]),
      .i_ctx      (item_ctx[bank]),
      .o_ready    (pileup_ready[bank]),
      .o_valid    (cb_valid[bank]),
      .o_item     (cb[bank]),
      .o_ctx      (cb_ctx[bank]),
      .i_ready    (cb_ready[bank]),
      .o_err_valid (lane_err_valid[bank]),
      .o_err       (lane_err[bank])
    );

    mlh_peak #(
      .PIX_PER_BANK (PIX_PER_BANK)
    ) u_peak (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_row_cfg    (row_cfg),
      .i_zoom       ({zoom_table[1][bank], zoom_table[0][bank]}),
      .i_tot_sum    (tot_sum[bank]),
      .i_valid      (cb_valid[bank]),
      .i_item       (cb[bank]),
      .i_ctx        (cb_ctx[bank]),
      .o_ready      (cb_ready[bank]),
      .o_cand_valid (cand_valid[bank]),
      .o_cand       (cand[bank]),
      .i_cand_ready (cand_ready[bank]),
      .o_meas_valid (meas_valid[bank]),
      .o_meas       (meas[bank]),
      .i_meas_ready (meas_ready[bank])
    );
  end

  mlh_lane_err u_lane_err (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_err_valid (lane_err_valid),
    .i_err       (lane_err),
    .o_err_valid (err_valid[NUM_PORTS+3]),
    .o_err       (err[NUM_PORTS+3])
  );

  // ---------------------------------------------------------------------------
  // Ghost stage and zoom controller
  // ---------------------------------------------------------------------------
  mlh_ghost #(
    .NUM_PIXELS   (NUM_PIXELS),
    .PIX_PER_BANK (PIX_PER_BANK)
  ) u_ghost (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_row_cfg     (row_cfg),
    .i_cand_valid  (cand_valid),
    .i_cand        (cand),
    .o_cand_ready  (cand_ready),
    .o_valid       (zoom_in_valid),
    .o_result      (zoom_in),
    .i_stats_clear (stats_clear),
    .o_stat_ghosts (stats.ghosts)
  );

  mlh_zoom #(
    .NUM_PIXELS   (NUM_PIXELS),
    .PIX_PER_BANK (PIX_PER_BANK),
    .NUM_ECHOES   (NUM_ECHOES)
  ) u_zoom (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_row_cfg    (row_cfg),
    .i_valid      (zoom_in_valid),
    .i_result     (zoom_in),
    .o_zoom_table (zoom_table),
    .o_zoom_done  (zoom_done)
  );

  // ---------------------------------------------------------------------------
  // Range estimator
  // ---------------------------------------------------------------------------
  mlh_range #(
    .NUM_ECHOES (NUM_ECHOES)
  ) u_range (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_row_cfg    (row_cfg),
    .i_walk       (walk),
    .i_valid      (meas_valid),
    .i_meas       (meas),
    .o_ready      (meas_ready),
    .o_valid      (echo_valid),
    .o_echo       (echo),
    .i_ready      (echo_ready),
    .i_stats_clear (stats_clear),
    .o_stat_echoes (stats.echoes)
  );

  // ---------------------------------------------------------------------------
  // Output formatter
  // ---------------------------------------------------------------------------
  // error events lost before the queues
  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      err_lost[parity] = seq_err_lost[parity];
      for (int port = 0; port < NUM_PORTS; port++) begin
        err_lost[parity] = err_lost[parity] + ERR_LOST_W'(rx_err_lost[port][parity]);
      end
    end
  end

  mlh_out_fmt #(
    .NUM_PIXELS  (NUM_PIXELS),
    .NUM_ECHOES  (NUM_ECHOES),
    .NUM_ERR_SRC (NUM_ERR_SRC)
  ) u_out_fmt (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_row_cfg           (row_cfg),
    .i_stats_clear       (stats_clear),
    .i_pass_end          (pass_end),
    .i_pass_end_info     (pass_end_info),
    .i_valid             (echo_valid),
    .i_echo              (echo),
    .o_ready             (echo_ready),
    .i_err_valid         (err_valid),
    .i_err               (err),
    .i_err_lost          (err_lost),
    .o_tvalid            (o_tvalid),
    .i_tready            (i_tready),
    .o_tdata             (o_tdata),
    .o_tlast             (o_tlast),
    .o_row_closed        (row_closed),
    .o_row_closed_parity (row_closed_parity),
    .o_stat_err_dropped  (stats.err_dropped),
    .o_stat_rows         (stats.rows),
    .o_irq_err_overflow  (irq_event.err_overflow)
  );

  // ---------------------------------------------------------------------------
  // Histogram DMA
  // ---------------------------------------------------------------------------
  mlh_hist_dma #(
    .PIX_PER_BANK (PIX_PER_BANK)
  ) u_hist_dma (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_row_cfg      (row_cfg),
    .i_glb_cfg      (glb_cfg),
    .i_stats_clear  (stats_clear),
    .i_row_start    (row_start),
    .i_row_number   (row_number),
    .i_item_valid   (item_valid & {NUM_BANKS{lanes_ready}}),
    .i_item         (item),
    .o_ready        (dma_ready),
    .o_awid         (o_awid),
    .o_awaddr       (o_awaddr),
    .o_awlen        (o_awlen),
    .o_awsize       (o_awsize),
    .o_awburst      (o_awburst),
    .o_awcache      (o_awcache),
    .o_awprot       (o_awprot),
    .o_awvalid      (o_awvalid),
    .i_awready      (i_awready),
    .o_wdata        (o_wdata),
    .o_wstrb        (o_wstrb),
    .o_wlast        (o_wlast),
    .o_wvalid       (o_wvalid),
    .i_wready       (i_wready),
    .i_bid          (i_bid),
    .i_bresp        (i_bresp),
    .i_bvalid       (i_bvalid),
    .o_bready       (o_bready),
    .o_stat_errors  (stats.dma_errors),
    .o_irq_error    (irq_event.dma_error),
    .o_err_valid    (err_valid[NUM_PORTS+2]),
    .o_err          (err[NUM_PORTS+2])
  );

  // ---------------------------------------------------------------------------
  // Build checks
  // ---------------------------------------------------------------------------
  // The hold limit must fit the 10-bit hold field and reach the minimum hold.
  // Each marker counts the rejects of one cycle in REJECT_DEC_W bits, which
  // also bounds its line of COINC_HOLD_MAX / 2 copies.
  if ((COINC_HOLD_MAX < COINC_HOLD_MIN) || (COINC_HOLD_MAX >= (1 << COINC_HOLD_W))) begin : g_hold_field
    $error("COINC_HOLD_MAX %0d outside %0d to %0d", COINC_HOLD_MAX, COINC_HOLD_MIN,
           (1 << COINC_HOLD_W) - 1);
  end
  if ((COINC_HOLD_MAX / 2) >= (1 << mlh_coinc_pkg::REJECT_DEC_W)) begin : g_hold_line
    $error("COINC_HOLD_MAX %0d gives a marker line too deep for its reject count",
           COINC_HOLD_MAX);
  end

endmodule
