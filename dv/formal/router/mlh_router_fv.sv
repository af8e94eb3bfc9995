// =============================================================================
// mlh_router_fv.sv : router crossbar delivery checker, proof and simulator
// =============================================================================

module mlh_router_fv
  import mlh_pkg::*;
#(
    parameter int NUM_PIXELS      = 32,
    parameter int NUM_PORTS       = 2,
    parameter int PORT_FIFO_DEPTH = 2,
    parameter int QUEUE_DEPTH     = 2,
    parameter int QUIET           = 8,
    parameter int CNT_W           = 4
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_watch,
    input logic    [NUM_PORTS-1:0] i_push,
    input bevent_t [NUM_PORTS-1:0] i_push_event,
    input logic    [NUM_BANKS-1:0] i_bq_ready
);

  localparam int PIX_PER_PORT = NUM_PIXELS / NUM_PORTS;
  localparam int LOCAL_W = $clog2(PIX_PER_PORT);
  localparam int PORT_W = PIXEL_W - LOCAL_W;
  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Port FIFOs, crossbar and bank queues of the router
  // ---------------------------------------------------------------------------
  logic    [NUM_PORTS-1:0]              fifo_full;
  logic    [NUM_BANKS-1:0][LEVEL_W-1:0] queue_level;
  logic    [NUM_BANKS-1:0]              bq_valid;
  bevent_t [NUM_BANKS-1:0]              bq;

  mlh_crossbar #(
      .NUM_PORTS      (NUM_PORTS),
      .PORT_FIFO_DEPTH(PORT_FIFO_DEPTH),
      .QUEUE_DEPTH    (QUEUE_DEPTH)
  ) u_crossbar (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_push & ~fifo_full),
      .i_push_event (i_push_event),
      .o_fifo_full  (fifo_full),
      .o_queue_level(queue_level),
      .o_bq_valid   (bq_valid),
      .o_bq         (bq),
      .i_bq_ready   (i_bq_ready)
  );

  // ---------------------------------------------------------------------------
  // Admitted events, as admission pushes them
  // ---------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]    admitted;
  bevent_t [NUM_PORTS-1:0] event_q;

  assign admitted = i_push & ~fifo_full;
  assign event_q  = i_push_event;

  // ---------------------------------------------------------------------------
  // Sequence numbers, carried in the corrected time of every push
  // ---------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][    CNT_W-1:0]            push_seq_r;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][CNT_W-1:0] last_seq_r;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]            last_valid_r;
  logic [NUM_PORTS-1:0][    CNT_W-1:0]            in_total_r;
  logic [NUM_PORTS-1:0][    CNT_W-1:0]            out_total_r;
  logic [NUM_BANKS-1:0]                           out_fire;
  logic [NUM_BANKS-1:0][   PORT_W-1:0]            out_port;
  logic [NUM_BANKS-1:0][    CNT_W-1:0]            out_seq;
  logic [NUM_PORTS-1:0][    CNT_W-1:0]            out_add;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      out_fire[bank] = bq_valid[bank] && i_bq_ready[bank];
      out_port[bank] = bq[bank].pixel[PIXEL_W-1:LOCAL_W];
      out_seq[bank]  = bq[bank].ctime[CNT_W-1:0];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      out_add[port] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (out_fire[bank] && (out_port[bank] == PORT_W'(port))) begin
          out_add[port] = out_add[port] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_seq_r   <= '0;
      last_seq_r   <= '0;
      last_valid_r <= '0;
      in_total_r   <= '0;
      out_total_r  <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (admitted[port]) begin
          push_seq_r[port] <= push_seq_r[port] + 1'b1;
        end
        out_total_r[port] <= out_total_r[port] + out_add[port];
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (out_fire[bank] && (out_port[bank] == PORT_W'(port))) begin
            last_seq_r[port][bank]   <= out_seq[bank];
            last_valid_r[port][bank] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watched event, any one admitted event chosen by i_watch
  // ---------------------------------------------------------------------------
  logic                 armed_r;
  logic    [PORT_W-1:0] watch_port_r;
  logic    [BANK_W-1:0] watch_bank_r;
  bevent_t              watch_event_r;
  logic                 watch_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r       <= 1'b0;
      watch_port_r  <= '0;
      watch_bank_r  <= '0;
      watch_event_r <= '0;
    end else if (!armed_r && i_watch) begin
      for (int port = NUM_PORTS - 1; port >= 0; port--) begin
        if (admitted[port]) begin
          armed_r       <= 1'b1;
          watch_port_r  <= PORT_W'(port);
          watch_bank_r  <= event_q[port].pixel[BANK_W-1:0];
          watch_event_r <= event_q[port];
        end
      end
    end
  end

  logic             watch_fire;
  logic [CNT_W-1:0] watch_seq;
  logic             watch_out;
  logic             watch_passed;
  logic             watch_match;

  assign watch_seq = watch_event_r.ctime[CNT_W-1:0];
  assign watch_fire = armed_r && out_fire[watch_bank_r] && (out_port[watch_bank_r] == watch_port_r);
  assign watch_out = watch_fire && (out_seq[watch_bank_r] == watch_seq);
  assign watch_passed = watch_fire && (out_seq[watch_bank_r] > watch_seq) && !watch_seen_r;
  assign watch_match = bq[watch_bank_r] == watch_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_seen_r <= 1'b0;
    end else if (watch_out) begin
      watch_seen_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Order and drain bound
  // ---------------------------------------------------------------------------
  logic [7:0] quiet_r;
  logic       balanced;
  logic       in_order;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_push != '0) || (i_bq_ready != '1)) begin
      quiet_r <= '0;
    end else if (quiet_r != 8'hff) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  always_comb begin
    balanced = 1'b1;
    in_order = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (push_seq_r[port] != out_total_r[port]) begin
        balanced = 1'b0;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (out_fire[bank] && (out_port[bank] == PORT_W'(port))) begin
          if (out_seq[bank] >= push_seq_r[port]) begin
            in_order = 1'b0;
          end
          if (last_valid_r[port][bank] && (out_seq[bank] <= last_seq_r[port][bank])) begin
            in_order = 1'b0;
          end
        end
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (out_fire[bank] && (32'(out_port[bank]) >= NUM_PORTS)) begin
        in_order = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The proof takes one group of properties per task, which keeps each
  // solver run small.
  // p_order      : per port and bank, events leave in push order, each one
  //                pushed before and none twice
  // p_watch      : the watched event leaves unchanged
  // p_watch_lost : no later event of its port and bank leaves before it
  // p_drain      : with no push and every bank ready, all pushed events
  //                have left within QUIET cycles
`ifdef FORMAL
  logic past_valid_r = 1'b0;
  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
  end

  // Reset is held in the first cycle only. Events use two pixels in each of
  // banks 0 and 1 per port, with narrow payloads. The other banks take the
  // same paths.
  always_comb begin
    if (!past_valid_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      assume (i_push_event[port].pixel[PIXEL_W-1:LOCAL_W] == PORT_W'(port));
      assume (i_push_event[port].pixel[2:1] == 2'b00);
      assume (i_push_event[port].ctime == CTIME_W'(push_seq_r[port]));
      assume (i_push_event[port].tot == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (past_valid_r && i_rst_n) begin
`ifdef PROVE_ORDER
      p_order : assert (in_order);
`endif
`ifdef PROVE_WATCH
      p_watch : assert (!watch_out || watch_match);
      p_watch_lost : assert (!watch_passed);
`endif
`ifdef PROVE_DRAIN
      p_drain : assert ((quiet_r < QUIET) || balanced);
`endif
    end
  end
`else
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_order)
  else $error("event out of order, repeated or never pushed");
  a_watch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_out |-> watch_match)
  else $error("watched event changed");
  a_watch_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !watch_passed)
  else $error("watched event lost");
  a_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (quiet_r >= QUIET) |-> balanced)
  else $error("admitted events still inside after the drain bound");
`endif

endmodule
