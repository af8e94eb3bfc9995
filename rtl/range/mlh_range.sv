// =============================================================================
// mlh_range.sv : echo interpolation, walk, range, intensity, confidence
// =============================================================================

module mlh_range
  import mlh_pkg::*;
#(
  parameter int NUM_ECHOES = 4
) (
  input  logic                                     i_clk,
  input  logic                                     i_rst_n,
  input  row_cfg_t [1:0]                           i_row_cfg,
  input  logic [1:0][WALK_ENTRIES-1:0][WALK_W-1:0] i_walk,

  input  logic [NUM_BANKS-1:0]                     i_valid,
  input  echo_meas_t [NUM_BANKS-1:0]               i_meas,
  output logic [NUM_BANKS-1:0]                     o_ready,

  output logic                                     o_valid,
  output range_out_t                               o_echo,
  input  logic                                     i_ready,

  input  logic                                     i_stats_clear,
  output logic [31:0]                              o_stat_echoes
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int Y_W = FILT_W + 1;  // signed filtered value
  localparam int CURV_W = Y_W + 2;  // signed 2 y_peak - y_prev - y_next
  localparam int OFF_NUM_W = Y_W + 1 + 7;  // |y_next - y_prev| x 128
  localparam int OFF_DEN_W = Y_W + 1;  // positive curvature or cen_den
  localparam int CURV_LOW_W = CURV_W / 2;
  localparam int SLOPE_LOW_W = (Y_W + 1) / 2;
  localparam int OFF_Q_W = 8;  // 1/256 bin
  localparam int OFF_W = OFF_Q_W + 1;  // signed, -128 to 128
  localparam int TOT_Q_W = TOT_W;
  localparam int INT_DEN_W = SHOTS_W + 2;
  localparam int SUM_W = CSUM_W + 1;  // cen_den + noise
  localparam int ROOT_W = (SUM_W - 8 + 1) / 2;
  localparam int BASE_W = 15;  // peak bin and offset, 1/256 bin
  localparam int TIME_W = 26;  // signed, 1/256 step
  localparam int TPOS_W = TIME_W - 1;
  localparam int TLO_W = 8;
  localparam int TMID_W = 8;
  localparam int THI_LSB = TLO_W + TMID_W;
  localparam int K_W = 20;
  localparam int PROD_W = TPOS_W + K_W;
  localparam int RANGE_MAX = (1 << RANGE_W) - 1;

  // 9.3685 mm a step in UQ4.16
  localparam logic [K_W-1:0] MM_PER_STEP = K_W'(613974);

  // ---------------------------------------------------------------------------
  // Pipeline positions, in register stages after the input register
  // ---------------------------------------------------------------------------
  localparam int IDX_PREP = 1;
  localparam int IDX_OPER = 3;
  localparam int IDX_TOT = IDX_PREP + 1 + TOT_Q_W;
  localparam int IDX_WALK = IDX_TOT + 1;
  localparam int IDX_WSW = IDX_WALK + 1;
  localparam int IDX_OFFQ = IDX_OPER + 1 + OFF_Q_W;
  localparam int IDX_OFF = IDX_OFFQ + 1;
  localparam int IDX_BASE = IDX_OFF + 1;
  localparam int IDX_TIME = IDX_BASE + 1;
  localparam int IDX_CLAMP = IDX_TIME + 1;
  localparam int IDX_PROD = IDX_CLAMP + 1;
  localparam int IDX_SUM = IDX_PROD + 1;
  localparam int IDX_RANGE = IDX_SUM + 1;
  localparam int IDX_INT = IDX_PREP + 1 + INTENSITY_W;
  localparam int SQRT_LAT = (ROOT_W + 1) / 2;
  localparam int IDX_ROOT = IDX_PREP + SQRT_LAT;
  localparam int IDX_CONF = IDX_ROOT + 1 + CONF_W;

  // A result is presented 26 cycles after its measurement was taken, six
  // cycles after its last field is ready, to keep the specified latency.
  localparam int RESULT_LAT = 26;
  localparam int IDX_LAST = RESULT_LAT - 2;

  // results wait in the buffer, and a measurement is taken only with a place
  localparam int FIFO_DEPTH = 32;
  localparam int PEND_W = $clog2(FIFO_DEPTH + 1);
  localparam int PTR_W = $clog2(FIFO_DEPTH);

  // pixels finished by a lane, compared modulo four
  localparam int PIX_DONE_W = 2;
  localparam logic [PIX_DONE_W-1:0] PIX_DONE_BEHIND = 2'd3;  // -1
  localparam logic [PIX_DONE_W-1:0] PIX_DONE_TWO_BEHIND = 2'd2;  // -2

  // ---------------------------------------------------------------------------
  // Lane arbitration and credit
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] grant;
  logic [NUM_BANKS-1:0] may_go_r;
  logic                 room;
  logic                 take;
  logic                 pop;
  logic [PEND_W-1:0]    pending_r;
  logic [1:0]           pending_step;
  logic [BANK_W-1:0]    take_bank;
  echo_meas_t           take_meas;

  // no lane is taken while in reset
  assign room = i_rst_n && (pending_r < PEND_W'(FIFO_DEPTH));

  mlh_rr_arb #(
    .N(NUM_BANKS)
  ) u_arb (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_req     (i_valid & may_go_r & {NUM_BANKS{room}}),
    .i_advance (take),
    .o_grant   (grant)
  );

  assign o_ready = grant;
  assign take    = |grant;

  always_comb begin
    take_bank = '0;
    take_meas = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (grant[bank]) begin
        take_bank = BANK_W'(bank);
        take_meas = i_meas[bank];
      end
    end
  end

  assign pending_step = {take, pop};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      case (pending_step)
        2'b10:   pending_r <= pending_r + 1'b1;
        2'b01:   pending_r <= pending_r - 1'b1;
        default: pending_r <= pending_r;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Pixel order across lanes
  // ---------------------------------------------------------------------------
  // The formatter keeps one slot a bank, so an item of pixel p + 8 must not be
  // taken before the last item of pixel p. Each lane counts the pixels whose
  // last item was taken. The counts of two lanes never differ by more than
  // two, so two bits compare them across the wrap. The decision is registered
  // and made from last cycle's counts, and a lane whose last item of a pixel
  // was just taken sits out one cycle because its own count has moved.
  logic [NUM_BANKS-1:0][PIX_DONE_W-1:0] pix_done_r;
  logic [NUM_BANKS-1:0]                 pix_finish;
  logic [NUM_BANKS-1:0]                 row_start;
  logic [NUM_BANKS-1:0]                 may_go;

  assign pix_finish = grant & {NUM_BANKS{take_meas.pix_last}};

  always_comb begin
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      // an idle lane is judged as if its next item started a row
      row_start[lane] = !i_valid[lane] || (i_meas[lane].lpix == '0);
      may_go[lane]    = 1'b1;
      for (int other = 0; other < NUM_BANKS; other++) begin
        logic [PIX_DONE_W-1:0] ahead;
        ahead = pix_done_r[other] - pix_done_r[lane];
        if (other < lane) begin
          // a lower lane must have finished as many pixels
          if (ahead == PIX_DONE_BEHIND) begin
            may_go[lane] = 1'b0;
          end
        end else if (other > lane) begin
          // a higher lane one fewer, or as many when this item starts a row
          if ((ahead == PIX_DONE_TWO_BEHIND)
              || (row_start[lane] && (ahead == PIX_DONE_BEHIND))) begin
            may_go[lane] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pix_done_r <= '0;
      may_go_r   <= '1;
    end else begin
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        pix_done_r[lane] <= pix_done_r[lane] + PIX_DONE_W'(pix_finish[lane]);
      end
      may_go_r <= may_go & ~pix_finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Valid chain
  // ---------------------------------------------------------------------------
  logic [IDX_LAST:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[IDX_LAST-1:0], take};
    end
  end

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  echo_meas_t        meas_r;
  logic [BANK_W-1:0] bank_r;

  always_ff @(posedge i_clk) begin
    meas_r <= take_meas;
    bank_r <= take_bank;
  end

  // ---------------------------------------------------------------------------
  // Operand preparation
  // ---------------------------------------------------------------------------
  logic signed [CURV_W-1:0]  curv_r;      // 2 y_peak - y_prev - y_next
  logic signed [Y_W:0]       slope_r;     // y_next - y_prev
  logic [CNUM_W-1:0]         cen_mag_r;
  logic                      cen_neg_r;
  logic [CSUM_W-1:0]         cen_den_r;
  logic                      parabola_r;
  logic                      parity_r;
  logic [TOTSUM_W-1:0]       tot_sum_r;
  logic [BIN_W+6-1:0]        tot_count_r;
  logic [INT_DEN_W-1:0]      int_den_r;
  logic [2*ROOT_W-1:0]       root_arg_r;

  logic signed [Y_W-1:0]     y_prev;
  logic signed [Y_W-1:0]     y_peak;
  logic signed [Y_W-1:0]     y_next;
  logic signed [CNUM_W-1:0]  cen_num;
  logic [SUM_W-1:0]          signal_noise;

  assign y_prev       = meas_r.y_prev;
  assign y_peak       = meas_r.y_peak;
  assign y_next       = meas_r.y_next;
  assign cen_num      = meas_r.cen_num;
  assign signal_noise = SUM_W'(meas_r.cen_den) + SUM_W'(meas_r.noise);

  // Curvature and slope are added over two stages, the lower half first. The
  // curvature is 2 y_peak + ~y_prev + ~y_next + 2, reduced to two operands by
  // one carry-save row whose free low bit and the carry input add the 2.
  logic [CURV_W-1:0] curv_a;
  logic [CURV_W-1:0] curv_b;
  logic [CURV_W-1:0] curv_c;
  logic [CURV_W-1:0] curv_save;
  logic [CURV_W-1:0] curv_carry;
  logic [   Y_W:0]   slope_a;
  logic [   Y_W:0]   slope_b;

  assign curv_a     = CURV_W'(y_peak) <<< 1;
  assign curv_b     = ~CURV_W'(y_prev);
  assign curv_c     = ~CURV_W'(y_next);
  assign curv_save  = curv_a ^ curv_b ^ curv_c;
  assign curv_carry = {(curv_a[CURV_W-2:0] & curv_b[CURV_W-2:0])
                       | (curv_a[CURV_W-2:0] & curv_c[CURV_W-2:0])
                       | (curv_b[CURV_W-2:0] & curv_c[CURV_W-2:0]), 1'b1};
  assign slope_a    = (Y_W + 1)'(y_next);
  assign slope_b    = ~(Y_W + 1)'(y_prev);

  logic [       CURV_LOW_W:0] curv_low_r;
  logic [CURV_W-CURV_LOW_W-1:0] curv_save_high_r;
  logic [CURV_W-CURV_LOW_W-1:0] curv_carry_high_r;
  logic [      SLOPE_LOW_W:0] slope_low_r;
  logic [ Y_W-SLOPE_LOW_W:0]  slope_a_high_r;
  logic [ Y_W-SLOPE_LOW_W:0]  slope_b_high_r;

  always_ff @(posedge i_clk) begin
    curv_low_r        <= {1'b0, curv_save[CURV_LOW_W-1:0]} + {1'b0, curv_carry[CURV_LOW_W-1:0]}
                         + (CURV_LOW_W + 1)'(1);
    curv_save_high_r  <= curv_save[CURV_W-1:CURV_LOW_W];
    curv_carry_high_r <= curv_carry[CURV_W-1:CURV_LOW_W];
    slope_low_r       <= {1'b0, slope_a[SLOPE_LOW_W-1:0]} + {1'b0, slope_b[SLOPE_LOW_W-1:0]}
                         + (SLOPE_LOW_W + 1)'(1);
    slope_a_high_r    <= slope_a[Y_W:SLOPE_LOW_W];
    slope_b_high_r    <= slope_b[Y_W:SLOPE_LOW_W];
  end

  // upper halves and the stage-two copies of the centroid operands
  logic [CNUM_W-1:0] cen_mag_hold_r;
  logic              cen_neg_hold_r;
  logic [CSUM_W-1:0] cen_den_hold_r;
  logic              parabola_hold_r;

  always_ff @(posedge i_clk) begin
    curv_r          <= {curv_save_high_r + curv_carry_high_r
                        + (CURV_W - CURV_LOW_W)'(curv_low_r[CURV_LOW_W]),
                        curv_low_r[CURV_LOW_W-1:0]};
    slope_r         <= {slope_a_high_r + slope_b_high_r + (Y_W + 1 - SLOPE_LOW_W)'(slope_low_r[SLOPE_LOW_W]),
                        slope_low_r[SLOPE_LOW_W-1:0]};
    cen_mag_hold_r  <= cen_mag_r;
    cen_neg_hold_r  <= cen_neg_r;
    cen_den_hold_r  <= cen_den_r;
    parabola_hold_r <= parabola_r;
  end

  always_ff @(posedge i_clk) begin
    cen_mag_r   <= cen_num[CNUM_W-1] ? CNUM_W'(-cen_num) : CNUM_W'(cen_num);
    cen_neg_r   <= cen_num[CNUM_W-1];
    cen_den_r   <= meas_r.cen_den;
    parabola_r  <= i_row_cfg[meas_r.parity].interp_parabola;
    parity_r    <= meas_r.parity;
    tot_sum_r   <= meas_r.tot_sum;
    tot_count_r <= meas_r.tot_count;
    int_den_r   <= {meas_r.denom, 2'b00};
    root_arg_r  <= (2 * ROOT_W)'(signal_noise >> 8);
  end

  // parabola only for a true maximum, otherwise the centroid
  logic                  use_parabola;
  logic [Y_W:0]          slope_mag;
  logic [OFF_NUM_W-1:0]  off_num_r;
  logic [OFF_DEN_W-1:0]  off_den_r;
  logic                  off_neg_r;

  assign use_parabola = parabola_hold_r && !curv_r[CURV_W-1] && (curv_r != '0);
  assign slope_mag    = slope_r[Y_W] ? (Y_W + 1)'(-slope_r) : (Y_W + 1)'(slope_r);

  always_ff @(posedge i_clk) begin
    if (use_parabola) begin
      off_num_r <= OFF_NUM_W'({slope_mag, 7'd0});
      off_den_r <= OFF_DEN_W'(curv_r);
      off_neg_r <= slope_r[Y_W];
    end else begin
      off_num_r <= OFF_NUM_W'({cen_mag_hold_r, 8'd0});
      off_den_r <= OFF_DEN_W'(cen_den_hold_r);
      off_neg_r <= cen_neg_hold_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Mean time over threshold and walk
  // ---------------------------------------------------------------------------
  logic               tot_valid;
  logic               walk_parity;
  logic [TOT_Q_W-1:0] tot_mean;
  logic               tot_sat;
  logic               tot_zero;

  mlh_div #(
    .NUM_W (TOTSUM_W),
    .DEN_W (BIN_W + 6),
    .QUO_W (TOT_Q_W),
    .TAG_W (1)
  ) u_div_tot (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (valid_r[IDX_PREP]),
    .i_num   (tot_sum_r),
    .i_den   (tot_count_r),
    .i_tag   (parity_r),
    .o_valid (tot_valid),
    .o_quo   (tot_mean),
    .o_sat   (tot_sat),
    .o_zero  (tot_zero),
    .o_tag   (walk_parity)
  );

  logic [STAMP_W-1:0]       walk_start;
  logic signed [WALK_W-1:0] walk_r;
  logic [TOT_Q_W-1:0]       walk_index;

  mlh_range_delay #(
    .WIDTH (STAMP_W),
    .DEPTH (IDX_WALK)
  ) u_dly_start (
    .i_clk  (i_clk),
    .i_data (meas_r.win_start),
    .o_data (walk_start)
  );

  // a mean above 63 takes entry 63; saturated bins undercount the events
  // behind the ToT sum, so it occurs in real rows
  assign walk_index = tot_zero ? '0 : tot_mean;

  always_ff @(posedge i_clk) begin
    walk_r <= i_walk[walk_parity][walk_index];
  end

  // window start less walk, 1/256 step
  logic signed [TIME_W-1:0] start_walk_r;
  logic signed [TIME_W-1:0] start_walk;

  always_ff @(posedge i_clk) begin
    start_walk_r <= $signed(TIME_W'({walk_start, 8'd0})) - (TIME_W'(walk_r) <<< 4);
  end

  mlh_range_delay #(
    .WIDTH (TIME_W),
    .DEPTH (IDX_BASE - IDX_WSW)
  ) u_dly_start_walk (
    .i_clk  (i_clk),
    .i_data (start_walk_r),
    .o_data (start_walk)
  );

  // ---------------------------------------------------------------------------
  // Sub-bin offset
  // ---------------------------------------------------------------------------
  logic               offq_valid;
  logic [OFF_Q_W-1:0] offq;
  logic               offq_sat;
  logic               offq_zero;
  logic               offq_neg;

  mlh_div #(
    .NUM_W (OFF_NUM_W),
    .DEN_W (OFF_DEN_W),
    .QUO_W (OFF_Q_W),
    .TAG_W (1)
  ) u_div_off (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (valid_r[IDX_OPER]),
    .i_num   (off_num_r),
    .i_den   (off_den_r),
    .i_tag   (off_neg_r),
    .o_valid (offq_valid),
    .o_quo   (offq),
    .o_sat   (offq_sat),
    .o_zero  (offq_zero),
    .o_tag   (offq_neg)
  );

  // clamp to half a bin, zero for an empty centroid
  logic [OFF_Q_W-1:0]      off_mag;
  logic signed [OFF_W-1:0] off_r;

  always_comb begin
    if (offq_zero) begin
      off_mag = '0;
    end else if (offq_sat || (offq > OFF_Q_W'(128))) begin
      off_mag = OFF_Q_W'(128);
    end else begin
      off_mag = offq;
    end
  end

  always_ff @(posedge i_clk) begin
    off_r <= offq_neg ? -$signed({1'b0, off_mag}) : $signed({1'b0, off_mag});
  end

  // ---------------------------------------------------------------------------
  // Echo time
  // ---------------------------------------------------------------------------
  logic [5:0]               peak_bin;
  logic [1:0]               fine_width;
  logic [BASE_W-1:0]        base_r;
  logic signed [TIME_W-1:0] time_r;

  mlh_range_delay #(
    .WIDTH (6),
    .DEPTH (IDX_OFF)
  ) u_dly_peak (
    .i_clk  (i_clk),
    .i_data (meas_r.peak_bin),
    .o_data (peak_bin)
  );

  mlh_range_delay #(
    .WIDTH (2),
    .DEPTH (IDX_BASE)
  ) u_dly_width (
    .i_clk  (i_clk),
    .i_data (meas_r.fine_width),
    .o_data (fine_width)
  );

  // peak bin centre plus offset is never below zero
  always_ff @(posedge i_clk) begin
    base_r <= BASE_W'($signed({1'b0, peak_bin, 8'd128}) + BASE_W'(off_r));
  end

  always_ff @(posedge i_clk) begin
    time_r <= start_walk + $signed(TIME_W'(base_r) << fine_width);
  end

  // clamp below zero
  logic [TPOS_W-1:0] time_pos_r;
  logic              clamp_r;

  always_ff @(posedge i_clk) begin
    time_pos_r <= time_r[TIME_W-1] ? '0 : time_r[TPOS_W-1:0];
    clamp_r    <= time_r[TIME_W-1];
  end

  // ---------------------------------------------------------------------------
  // Millimetres, split multiply
  // ---------------------------------------------------------------------------
  logic [TLO_W+K_W-1:0]          prod_lo_r;
  logic [TMID_W+K_W-1:0]         prod_mid_r;
  logic [TPOS_W-THI_LSB+K_W-1:0] prod_hi_r;
  logic [PROD_W:0]               prod_sum_r;
  logic                          prod_clamp_r;
  logic                          sum_clamp_r;
  logic [RANGE_W-1:0]            range_r;
  logic                          range_sat_r;
  logic                          range_clamp_r;
  logic [PROD_W-24:0]            range_full;

  always_ff @(posedge i_clk) begin
    prod_lo_r    <= time_pos_r[TLO_W-1:0] * MM_PER_STEP;
    prod_mid_r   <= time_pos_r[THI_LSB-1:TLO_W] * MM_PER_STEP;
    prod_hi_r    <= time_pos_r[TPOS_W-1:THI_LSB] * MM_PER_STEP;
    prod_clamp_r <= clamp_r;
  end

  always_ff @(posedge i_clk) begin
    prod_sum_r  <= (PROD_W + 1)'(prod_lo_r) + ((PROD_W + 1)'(prod_mid_r) << TLO_W)
                 + ((PROD_W + 1)'(prod_hi_r) << THI_LSB)
                 + (PROD_W + 1)'(1 << 23);
    sum_clamp_r <= prod_clamp_r;
  end

  assign range_full = prod_sum_r[PROD_W:24];

  always_ff @(posedge i_clk) begin
    range_sat_r   <= (range_full > (PROD_W - 23)'(RANGE_MAX));
    range_r       <= (range_full > (PROD_W - 23)'(RANGE_MAX)) ?
                     RANGE_W'(RANGE_MAX) : range_full[RANGE_W-1:0];
    range_clamp_r <= sum_clamp_r;
  end

  // ---------------------------------------------------------------------------
  // Intensity
  // ---------------------------------------------------------------------------
  logic                   int_valid;
  logic [INTENSITY_W-1:0] int_quo;
  logic                   int_sat;
  logic                   int_zero;
  logic [INTENSITY_W-1:0] intensity;
  logic                   intensity_sat;

  mlh_div #(
    .NUM_W (CSUM_W),
    .DEN_W (INT_DEN_W),
    .QUO_W (INTENSITY_W),
    .TAG_W (1)
  ) u_div_int (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (valid_r[IDX_PREP]),
    .i_num   (cen_den_r),
    .i_den   (int_den_r),
    .i_tag   (1'b0),
    .o_valid (int_valid),
    .o_quo   (int_quo),
    .o_sat   (int_sat),
    .o_zero  (int_zero),
    .o_tag   ()
  );

  assign intensity     = int_zero ? '0 : int_quo;
  assign intensity_sat = int_sat && !int_zero;

  // ---------------------------------------------------------------------------
  // Confidence
  // ---------------------------------------------------------------------------
  logic              root_valid;
  logic [ROOT_W-1:0] root;
  logic [CSUM_W-1:0] conf_signal;
  logic              conf_valid;
  logic [CONF_W-1:0] conf_quo;
  logic              conf_sat;
  logic              conf_zero;
  logic [CONF_W-1:0] confidence;

  // the signal rides along with the root as its tag
  mlh_isqrt #(
    .ROOT_W (ROOT_W),
    .TAG_W  (CSUM_W),
    .LATENCY(SQRT_LAT)
  ) u_sqrt (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (valid_r[IDX_PREP]),
    .i_value (root_arg_r),
    .i_tag   (cen_den_r),
    .o_valid (root_valid),
    .o_root  (root),
    .o_tag   (conf_signal)
  );

  mlh_div #(
    .NUM_W (CSUM_W),
    .DEN_W (ROOT_W + 4),
    .QUO_W (CONF_W),
    .TAG_W (1)
  ) u_div_conf (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (root_valid),
    .i_num   (conf_signal),
    .i_den   ({root, 4'd0}),
    .i_tag   (1'b0),
    .o_valid (conf_valid),
    .o_quo   (conf_quo),
    .o_sat   (conf_sat),
    .o_zero  (conf_zero),
    .o_tag   ()
  );

  assign confidence = conf_zero ? '0 : conf_quo;

  // ---------------------------------------------------------------------------
  // Result buffer
  // ---------------------------------------------------------------------------
  // Each group of fields is written into the place that the credit of its
  // measurement reserved, in the cycle in which it is ready, so no field waits
  // in a delay line. A place is presented once the last group is due.
  typedef struct packed {
    logic [PIXEL_W-1:0]   pixel;
    logic [WIN_W-1:0]     window;
    logic                 parity;
    logic                 pix_last;
    logic                 found;
    logic [PWIDTH_W-1:0]  pulse_width;
    logic                 at_edge;
    logic [AMBIENT_W-1:0] ambient;
    pix_flags_t           flags;
    pix_totals_t          totals;
    logic                 retro;
    logic [GHOST_CNT_W-1:0] ghosts;
  } item_t;

  typedef struct packed {
    logic [RANGE_W-1:0] range_mm;
    logic               sat;
    logic               clamp;
  } range_field_t;

  typedef struct packed {
    logic [INTENSITY_W-1:0] intensity;
    logic                   sat;
  } int_field_t;

  item_t        [FIFO_DEPTH-1:0]             item_mem_r;
  range_field_t [FIFO_DEPTH-1:0]             range_mem_r;
  int_field_t   [FIFO_DEPTH-1:0]             int_mem_r;
  logic         [FIFO_DEPTH-1:0][CONF_W-1:0] conf_mem_r;

  logic [PTR_W-1:0]  item_ptr_r;
  logic [PTR_W-1:0]  range_ptr_r;
  logic [PTR_W-1:0]  int_ptr_r;
  logic [PTR_W-1:0]  conf_ptr_r;
  logic [PTR_W-1:0]  read_ptr_r;
  logic [PEND_W-1:0] done_r;
  item_t             item_in;

  assign item_in = '{
      pixel: {meas_r.lpix, bank_r},
      window: meas_r.window,
      parity: meas_r.parity,
      pix_last: meas_r.pix_last,
      found: meas_r.found,
      pulse_width: (meas_r.width > 7'd63) ? PWIDTH_W'(63) : meas_r.width[PWIDTH_W-1:0],
      at_edge: meas_r.at_edge,
      ambient: meas_r.ambient,
      flags: meas_r.flags,
      totals: meas_r.totals,
      retro: meas_r.retro,
      ghosts: meas_r.ghosts
    };

  // pointers wrap at the power-of-two depth
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_ptr_r  <= '0;
      range_ptr_r <= '0;
      int_ptr_r   <= '0;
      conf_ptr_r  <= '0;
      read_ptr_r  <= '0;
      done_r      <= '0;
    end else begin
      if (valid_r[0])         item_ptr_r  <= item_ptr_r + 1'b1;
      if (valid_r[IDX_RANGE]) range_ptr_r <= range_ptr_r + 1'b1;
      if (int_valid)          int_ptr_r   <= int_ptr_r + 1'b1;
      if (conf_valid)         conf_ptr_r  <= conf_ptr_r + 1'b1;
      if (pop)                read_ptr_r  <= read_ptr_r + 1'b1;
      done_r <= done_r + PEND_W'(valid_r[IDX_LAST]) - PEND_W'(pop);
    end
  end

  // places are not reset, each is written before it is presented
  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      item_mem_r[item_ptr_r] <= item_in;
    end
    if (valid_r[IDX_RANGE]) begin
      range_mem_r[range_ptr_r] <= '{range_mm: range_r, sat: range_sat_r, clamp: range_clamp_r};
    end
    if (int_valid) begin
      int_mem_r[int_ptr_r] <= '{intensity: intensity, sat: intensity_sat};
    end
    if (conf_valid) begin
      conf_mem_r[conf_ptr_r] <= confidence;
    end
  end

  // ---------------------------------------------------------------------------
  // Output item
  // ---------------------------------------------------------------------------
  item_t        head_item;
  range_field_t head_range;
  int_field_t   head_int;

  assign head_item  = item_mem_r[read_ptr_r];
  assign head_range = range_mem_r[read_ptr_r];
  assign head_int   = int_mem_r[read_ptr_r];

  always_comb begin
    o_echo          = '0;
    o_echo.pixel    = head_item.pixel;
    o_echo.window   = head_item.window;
    o_echo.parity   = head_item.parity;
    o_echo.pix_last = head_item.pix_last;
    o_echo.found    = head_item.found;
    o_echo.ambient  = head_item.ambient;
    o_echo.flags    = head_item.flags;
    o_echo.totals   = head_item.totals;
    o_echo.retro    = head_item.retro;
    o_echo.ghosts   = head_item.ghosts;
    if (head_item.found) begin
      o_echo.echo.range_mm    = head_range.range_mm;
      o_echo.echo.intensity   = head_int.intensity;
      o_echo.echo.pulse_width = head_item.pulse_width;
      o_echo.echo.confidence  = conf_mem_r[read_ptr_r];
      o_echo.echo.at_edge     = head_item.at_edge;
      o_echo.echo.clamped     = head_range.clamp;
      o_echo.echo.saturated   = head_range.sat || head_int.sat;
    end
  end

  assign o_valid = (done_r != '0);
  assign pop     = o_valid && i_ready;

  // ---------------------------------------------------------------------------
  // Statistics
  // ---------------------------------------------------------------------------
  // The count is taken one cycle after the output handshake, and an item
  // accepted in the cycle of a clear is dropped as it was before.
  logic echo_found_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      echo_found_r <= 1'b0;
    end else begin
      echo_found_r <= pop && o_echo.found && !i_stats_clear;
    end
  end

  mlh_sat_counter #(
    .WIDTH (32),
    .INC_W (1)
  ) u_stat_echoes (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_clear (i_stats_clear),
    .i_inc   (echo_found_r),
    .o_count (o_stat_echoes)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (IDX_WSW < IDX_BASE && IDX_RANGE <= IDX_LAST && IDX_INT <= IDX_LAST
            && IDX_CONF <= IDX_LAST && FIFO_DEPTH > IDX_LAST + 1
            && FIFO_DEPTH == (1 << PTR_W))
    else $error("pipeline positions out of order");
  end

  a_ready_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ready));
  a_no_take_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_ready == '0);
  a_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ready & ~i_valid) == '0);
  // a lane holds its measurement until it is taken
  for (genvar lane = 0; lane < NUM_BANKS; lane++) begin : g_lane_check
    echo_meas_t last_r;

    always_ff @(posedge i_clk) begin
      last_r <= i_meas[lane];
    end

    // A reset released at a clock edge leaves the attempt of that edge enabled,
    // so the antecedent takes i_rst_n to keep the state from before reset out.
    a_hold_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_valid[lane] && !o_ready[lane] |=> i_valid[lane]);
    a_hold_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_valid[lane] && !o_ready[lane] |=> i_meas[lane] == last_r);
  end

  // Shadow counts of finished pixels check the taking order itself, away from
  // the two-bit compare.
  int unsigned shadow_done[NUM_BANKS];
  logic        order_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < NUM_BANKS; lane++) shadow_done[lane] <= 0;
    end else begin
      for (int lane = 0; lane < NUM_BANKS; lane++) begin
        if (pix_finish[lane]) shadow_done[lane] <= shadow_done[lane] + 1;
      end
    end
  end

  always_comb begin
    order_ok = 1'b1;
    for (int lane = 0; lane < NUM_BANKS; lane++) begin
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (grant[lane] && (other != lane)) begin
          if (((other < lane) || (i_meas[lane].lpix == '0))
              && (shadow_done[other] < shadow_done[lane])) begin
            order_ok = 1'b0;
          end
          if (shadow_done[other] + 1 < shadow_done[lane]) begin
            order_ok = 1'b0;
          end
        end
      end
    end
  end

  a_pixel_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> order_ok)
  else $error("lane %0d taken out of pixel order", take_bank);
  a_window_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> 32'(take_meas.window) < NUM_ECHOES);
  a_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(done_r) <= 32'(pending_r));
  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pending_r) <= FIFO_DEPTH);
  a_tot_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tot_valid == valid_r[IDX_TOT]);
  a_off_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offq_valid == valid_r[IDX_OFFQ]);
  a_int_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int_valid == valid_r[IDX_INT]);
  a_conf_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) conf_valid == valid_r[IDX_CONF]);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_echo
  ));
  a_tot_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tot_valid && tot_sat && !tot_zero |-> walk_index == '1);
  a_conf_sat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    conf_valid && conf_sat |-> conf_quo == '1);
`endif

endmodule
