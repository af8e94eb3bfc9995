// =============================================================================
// mlh_event_rx.sv : event port receiver, link checks and lock
// =============================================================================

module mlh_event_rx
  import mlh_pkg::*;
  import mlh_event_pkg::*;
#(
  parameter int PORT         = 0,
  parameter int PIX_PER_PORT = 16
) (
  input logic i_clk,
  input logic i_rst_n,

  // port
  input logic              i_valid,
  input logic              i_seg,
  input logic [HALF_W-1:0] i_data,
  input logic              i_parity,

  // control
  input glb_cfg_t i_glb_cfg,
  input logic     i_stats_clear,
  input logic [1:0] i_err_parities,

  // events
  output logic   o_valid,
  output event_t o_event,

  // link state
  output logic               o_port_down,
  output logic               o_link_err,
  output logic [PIXEL_W-1:0] o_link_err_pixel,

  // statistics
  output logic [31:0] o_cnt_single,
  output logic [31:0] o_cnt_multi,
  output logic [31:0] o_cnt_slip,
  output logic [31:0] o_cnt_down,
  output logic [31:0] o_cnt_prbs_single,
  output logic [31:0] o_cnt_prbs_multi,

  // error events
  output logic       o_err_valid,
  output err_event_t o_err,
  output logic [1:0] o_err_lost
);

  localparam int PORT_SHIFT = $clog2(PIX_PER_PORT);
  localparam int PORT_IDX_W = PIXEL_W - PORT_SHIFT;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic              in_valid_r;
  logic              in_seg_r;
  logic [HALF_W-1:0] in_data_r;
  logic              in_parity_r;
  logic              prbs_r;
  logic              prbs_prev_r;
  logic              restart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r  <= 1'b0;
      prbs_r      <= 1'b0;
      prbs_prev_r <= 1'b0;
    end else begin
      in_valid_r  <= i_valid;
      prbs_r      <= i_glb_cfg.prbs_mode;
      prbs_prev_r <= prbs_r;
    end
  end

  always_ff @(posedge i_clk) begin
    in_seg_r    <= i_seg;
    in_data_r   <= i_data;
    in_parity_r <= i_parity;
  end

  assign restart = prbs_r != prbs_prev_r;

  logic unused_cfg;
  assign unused_cfg = ^{i_glb_cfg.row_count, i_glb_cfg.dma_base, i_glb_cfg.coinc_hold};

  // ---------------------------------------------------------------------------
  // Segment state machine
  // ---------------------------------------------------------------------------
  seg_state_e               seg_state_r;
  seg_state_e               seg_state;
  seg_state_e               seg_state_nxt;
  logic       [ HALF_W-1:0] held_r;
  logic                     event_half;
  logic                     good_half;
  logic                     hold_half;
  logic                     complete;
  logic                     ev_single;
  logic                     ev_slip;
  logic                     ev_multi;
  logic                     ev_good;
  logic                     held_lost;
  logic       [PIXEL_W-1:0] held_pixel;
  logic                     held_own;

  assign seg_state  = restart ? SEG_EXPECT_UPPER : seg_state_r;
  assign event_half = in_valid_r && !prbs_r;
  assign good_half  = ~^{in_data_r, in_parity_r};
  assign held_pixel = held_r[HALF_W-1-:PIXEL_W];
  assign held_own   = held_pixel[PIXEL_W-1-:PORT_IDX_W] == PORT_IDX_W'(PORT);

  always_comb begin
    seg_state_nxt = seg_state;
    hold_half     = 1'b0;
    complete      = 1'b0;
    ev_single     = 1'b0;
    ev_slip       = 1'b0;
    held_lost     = 1'b0;

    if (event_half) begin
      unique case (seg_state)
        SEG_EXPECT_LOWER: begin
          held_lost = !(in_seg_r && good_half);
          if (!good_half) begin
            ev_single     = 1'b1;
            seg_state_nxt = in_seg_r ? SEG_EXPECT_UPPER : SEG_DROP_LOWER;
          end else if (in_seg_r) begin
            complete      = 1'b1;
            seg_state_nxt = SEG_EXPECT_UPPER;
          end else begin
            ev_slip   = 1'b1;
            hold_half = 1'b1;
          end
        end

        SEG_DROP_LOWER: begin
          if (in_seg_r) begin
            seg_state_nxt = SEG_EXPECT_UPPER;
          end else if (good_half) begin
            hold_half     = 1'b1;
            seg_state_nxt = SEG_EXPECT_LOWER;
          end else begin
            ev_single = 1'b1;
          end
        end

        default: begin
          if (!good_half) begin
            ev_single     = 1'b1;
            seg_state_nxt = in_seg_r ? SEG_EXPECT_UPPER : SEG_DROP_LOWER;
          end else if (in_seg_r) begin
            ev_slip = 1'b1;
          end else begin
            hold_half     = 1'b1;
            seg_state_nxt = SEG_EXPECT_LOWER;
          end
        end
      endcase
    end
  end

  // a foreign pixel with good parity is taken as an even-bit error
  assign ev_good  = complete && held_own;
  assign ev_multi = complete && !held_own;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seg_state_r <= SEG_EXPECT_UPPER;
    else seg_state_r <= seg_state_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (hold_half) held_r <= in_data_r;
  end

  // ---------------------------------------------------------------------------
  // PRBS checker
  // ---------------------------------------------------------------------------
  logic prbs_good;
  logic prbs_single;
  logic prbs_multi;

  mlh_prbs_check u_prbs_check (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_restart(restart),
    .i_valid  (in_valid_r && prbs_r),
    .i_data   (in_data_r),
    .i_parity (in_parity_r),
    .o_good   (prbs_good),
    .o_single (prbs_single),
    .o_multi  (prbs_multi)
  );

  // ---------------------------------------------------------------------------
  // Lock state
  // ---------------------------------------------------------------------------
  logic                  down_r;
  logic [LINK_RUN_W-1:0] err_run_r;
  logic [LINK_RUN_W-1:0] good_run_r;
  logic                  link_error;
  logic                  link_good;
  logic [  LINK_RUN_W:0] err_run_inc;
  logic [  LINK_RUN_W:0] good_run_inc;
  logic [LINK_RUN_W-1:0] recover;
  logic                  go_down;
  logic                  relock;

  assign link_error = ev_single || ev_slip || ev_multi || prbs_single || prbs_multi;
  assign link_good = ev_good || prbs_good;
  assign err_run_inc = {1'b0, err_run_r} + 1'b1;
  assign good_run_inc = {1'b0, good_run_r} + 1'b1;
  assign recover = (i_glb_cfg.link_recover == '0) ? LINK_RUN_W'(1) : i_glb_cfg.link_recover;

  assign go_down = !down_r && link_error && (i_glb_cfg.link_err_limit != '0)
                && (err_run_inc >= {1'b0, i_glb_cfg.link_err_limit});
  assign relock = down_r && link_good && (good_run_inc >= {1'b0, recover});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      down_r     <= 1'b0;
      err_run_r  <= '0;
      good_run_r <= '0;
    end else if (go_down) begin
      down_r     <= 1'b1;
      err_run_r  <= '0;
      good_run_r <= '0;
    end else if (relock) begin
      down_r     <= 1'b0;
      err_run_r  <= '0;
      good_run_r <= '0;
    end else if (!down_r) begin
      if (link_error && !err_run_inc[LINK_RUN_W]) err_run_r <= err_run_inc[LINK_RUN_W-1:0];
      else if (link_good) err_run_r <= '0;
    end else begin
      if (link_error) good_run_r <= '0;
      else if (link_good && !good_run_inc[LINK_RUN_W]) good_run_r <= good_run_inc[LINK_RUN_W-1:0];
    end
  end

  assign o_port_down = down_r;

  // ---------------------------------------------------------------------------
  // Event and link error outputs
  // ---------------------------------------------------------------------------
  logic                 valid_r;
  event_t               event_r;
  logic                 link_err_r;
  logic   [PIXEL_W-1:0] link_err_pixel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= 1'b0;
      link_err_r <= 1'b0;
    end else begin
      valid_r    <= ev_good && !down_r;
      link_err_r <= held_lost && held_own;
    end
  end

  always_ff @(posedge i_clk) begin
    if (complete) event_r <= event_t'({held_r, in_data_r});
    if (held_lost) link_err_pixel_r <= held_pixel;
  end

  assign o_valid          = valid_r;
  assign o_event          = event_r;
  assign o_link_err       = link_err_r;
  assign o_link_err_pixel = link_err_pixel_r;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic inc_single_r;
  logic inc_multi_r;
  logic inc_slip_r;
  logic inc_down_r;
  logic inc_prbs_single_r;
  logic inc_prbs_multi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_single_r      <= 1'b0;
      inc_multi_r       <= 1'b0;
      inc_slip_r        <= 1'b0;
      inc_down_r        <= 1'b0;
      inc_prbs_single_r <= 1'b0;
      inc_prbs_multi_r  <= 1'b0;
    end else begin
      inc_single_r      <= ev_single || prbs_single;
      inc_multi_r       <= ev_multi || prbs_multi;
      inc_slip_r        <= ev_slip;
      inc_down_r        <= go_down;
      inc_prbs_single_r <= prbs_single;
      inc_prbs_multi_r  <= prbs_multi;
    end
  end

  mlh_sat_counter u_cnt_single (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (inc_single_r),
    .o_count(o_cnt_single)
  );

  mlh_sat_counter u_cnt_multi (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (inc_multi_r),
    .o_count(o_cnt_multi)
  );

  mlh_sat_counter u_cnt_slip (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (inc_slip_r),
    .o_count(o_cnt_slip)
  );

  mlh_sat_counter u_cnt_down (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (inc_down_r),
    .o_count(o_cnt_down)
  );

  mlh_sat_counter u_cnt_prbs_single (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (inc_prbs_single_r),
    .o_count(o_cnt_prbs_single)
  );

  mlh_sat_counter u_cnt_prbs_multi (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_stats_clear),
    .i_inc  (inc_prbs_multi_r),
    .o_count(o_cnt_prbs_multi)
  );

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  // A change writes the place of every parity in i_err_parities, and parity 0
  // is presented first. A change may follow the previous one in the next
  // cycle (PRBS words, or a slip and a lower half at limits of 1), so a place
  // can still hold the copy of the earlier change. The new event of that
  // parity is then lost and reported on o_err_lost.
  logic [1:0] place_valid_r;
  logic [1:0] place_relock_r;
  logic [1:0] place_free;
  logic [1:0] place_write;
  logic [1:0] place_lost;
  logic [1:0] lost_r;
  logic       change;
  logic       present_parity;

  assign change         = go_down || relock;
  assign present_parity = !place_valid_r[0];
  assign place_free[0]  = place_valid_r[0];
  assign place_free[1]  = place_valid_r[1] && !place_valid_r[0];

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      place_write[parity] = change && i_err_parities[parity]
                            && (!place_valid_r[parity] || place_free[parity]);
      place_lost[parity]  = change && i_err_parities[parity] && place_valid_r[parity]
                            && !place_free[parity];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_valid_r  <= '0;
      place_relock_r <= '0;
      lost_r         <= '0;
    end else begin
      place_valid_r <= place_write | (place_valid_r & ~place_free);
      lost_r        <= place_lost;
      for (int parity = 0; parity < 2; parity++) begin
        if (place_write[parity]) place_relock_r[parity] <= relock;
      end
    end
  end

  always_comb begin
    o_err        = '0;
    o_err.source = ERR_SRC_RX;
    o_err.code   = place_relock_r[present_parity] ? RX_ERR_RELOCK : RX_ERR_PORT_DOWN;
    o_err.parity = present_parity;
    o_err.unit   = 8'(PORT);
  end

  assign o_err_valid = |place_valid_r;
  assign o_err_lost  = lost_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {ev_single, ev_slip, ev_multi, ev_good, prbs_single, prbs_multi, prbs_good}
  ));

  a_no_event_in_prbs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prbs_r |-> !ev_good);

  a_no_forward_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> !$past(down_r));

  a_parity_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) change |-> i_err_parities != '0)
  else $error("port change with no parity to report it to");

  // parity 0 leaves the cycle after its change, so only a parity 1 copy can wait
  a_parity0_never_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !place_lost[0])
  else $error("parity 0 error event lost");

  // A reset released at a clock edge leaves the attempt of that edge enabled,
  // so the antecedent takes i_rst_n to keep the state from before reset out.
  // verilog_format: off
  a_one_parity_next_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && change && $onehot(i_err_parities) && !place_valid_r[1] |=> o_err_valid
      && (o_err.parity == $past(i_err_parities[1])) && $onehot(place_valid_r))
  else $error("single parity error event not presented in the next cycle");
  // verilog_format: on

  c_copy_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) place_lost[1]);

  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seg_state_r inside {SEG_EXPECT_UPPER, SEG_EXPECT_LOWER, SEG_DROP_LOWER});
`endif

endmodule
