// =============================================================================
// mlh_tb_sensor.sv : SPAD and TDC die model with event link
// =============================================================================

module mlh_tb_sensor
  import mlh_tb_pkg::*;
#(
    parameter int NUM_PIXELS = 128,
    parameter int NUM_PORTS  = 8
) (
    input     logic                                 i_clk,
    input     logic                                 i_rst_n,
    input     logic                                 i_shot_valid,
    input var shot_t                                i_shot,
    output    logic  [NUM_PORTS-1:0]                o_ev_valid,
    output    logic  [NUM_PORTS-1:0]                o_ev_seg,
    output    logic  [NUM_PORTS-1:0][TB_HALF_W-1:0] o_ev_data,
    output    logic  [NUM_PORTS-1:0]                o_ev_parity
);

  timeunit 1ns; timeprecision 1ps;

  // ---------------------------------------------------------------------------
  // Settings and record
  // ---------------------------------------------------------------------------
  longint             seed = 64'h5eed_5a11_0000_0001;
  mlh_tb_scene        scene = new(NUM_PIXELS);
  mlh_tb_scene        row_scene                      [    int];
  mlh_tb_rng          rng = new(seed);
  bit                 enable = 1'b1;
  bit                 prbs_mode = 1'b0;
  int                 retire_cycles = 4600;

  // pixel-shots sent without their first flag, so the router counts them as
  // orphans and discards: pixel, first shot and spacing
  int                 strip_pixel = -1;
  int                 strip_from = 0;
  int                 strip_every = 1;

  // further stripped pixels, each with its first shot and spacing
  int                 strip_more_from                [    int];
  int                 strip_more_every               [    int];

  event_t             sent                           [        $];
  longint             cycle = 0;

  // Pixel order of a port within a shot, as a rank by pixel. A port without
  // an order sends its events in the order they become ready.
  int                 pixel_rank                     [NUM_PORTS] [int];

  // per port state
  int                 queue_of                       [NUM_PORTS] [$];
  event_t             events                         [        $];
  bit                 second_pending                 [NUM_PORTS];
  int                 current                        [NUM_PORTS];
  logic        [14:0] prbs_state                     [NUM_PORTS];
  inject_e            inject_q                       [NUM_PORTS] [$];
  int                 down_left                      [NUM_PORTS];
  int                 down_len                       [NUM_PORTS] [$];
  inject_e            half_fault                     [NUM_PORTS];
  int                 halves_sent                    [NUM_PORTS];

  // Placed events, each with its upper half on the port exactly offset cycles
  // after the fire of its shot and its lower half in the next cycle. The
  // scene's events of the port wait for them.
  typedef struct {
    int shot;
    int pixel;
    int stamp;
    int offset;
  } placed_t;

  placed_t placed          [        $];
  int      placed_of       [NUM_PORTS] [$];
  int      placed_late = 0;

  initial begin
    foreach (prbs_state[p]) prbs_state[p] = 15'h7fff;
  end

  // ---------------------------------------------------------------------------
  // Fault and mode control
  // ---------------------------------------------------------------------------
  // a fault applies to the next event the port sends; a down fault holds the
  // port in bad parity for the given number of cycles
  function automatic void inject(int port, inject_e kind, int cycles = 0);
    inject_q[port].push_back(kind);
    if (kind == INJ_DOWN) down_len[port].push_back(cycles);
  endfunction

  function automatic void strip(int pixel, int from, int every);
    strip_more_from[pixel]  = from;
    strip_more_every[pixel] = (every < 1) ? 1 : every;
  endfunction

  function automatic bit stripped(int pixel, int shot);
    if (pixel == strip_pixel && shot >= strip_from && (shot - strip_from) % strip_every == 0)
      return 1'b1;
    return strip_more_from.exists(pixel) && shot >= strip_more_from[pixel]
        && (shot - strip_more_from[pixel]) % strip_more_every[pixel] == 0;
  endfunction

  function automatic void place(int shot, int pixel, int stamp, int offset);
    placed.push_back('{shot, pixel, stamp, offset});
  endfunction

  function automatic void reseed(longint value);
    rng = new(value);
  endfunction

  // The listed pixels go first, in list order, and the rest of the port
  // follows in pixel order. A shot's events then wait for those ahead of them,
  // so the port backlog of a shot must stay inside the sensor contract.
  function automatic void order_pixels(int port, int pixels[$]);
    pixel_rank[port].delete();
    foreach (pixels[i]) pixel_rank[port][pixels[i]] = i;
  endfunction

  function automatic void send_first(int port, int pixel);
    int order[$];
    order.push_back(pixel);
    order_pixels(port, order);
  endfunction

  function automatic void send_last(int port, int pixel);
    int order[$];
    for (int p = port * TB_PIX_PER_PORT; p < (port + 1) * TB_PIX_PER_PORT; p++)
    if (p != pixel) order.push_back(p);
    order.push_back(pixel);
    order_pixels(port, order);
  endfunction

  function automatic void clear_order();
    foreach (pixel_rank[p]) pixel_rank[p].delete();
  endfunction

  function automatic int rank_of(int port, int pixel);
    return pixel_rank[port].exists(pixel) ? pixel_rank[port][pixel] : TB_PIX_PER_PORT + pixel;
  endfunction

  // queue order of an ordered port: shot, then pixel rank, then readiness
  function automatic bit goes_after(event_t a, event_t e);
    int ra;
    int re;
    if (a.shot != e.shot) return a.shot > e.shot;
    ra = rank_of(e.port, a.pixel);
    re = rank_of(e.port, e.pixel);
    if (ra != re) return ra > re;
    return a.ready_cycle > e.ready_cycle;
  endfunction

  function automatic int events_of_pixel(int pixel, int shot);
    int n;
    n = 0;
    foreach (sent[i]) if (sent[i].pixel == pixel && sent[i].shot == shot) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Shot generation
  // ---------------------------------------------------------------------------
  function automatic void add_event(event_t e);
    int port;
    int idx;
    int pos;
    port = e.port;
    idx  = events.size();
    events.push_back(e);
    pos = queue_of[port].size();
    if (pixel_rank[port].size() == 0)
      while (pos > 0 && events[queue_of[port][pos-1]].ready_cycle > e.ready_cycle) pos--;
    else while (pos > 0 && goes_after(events[queue_of[port][pos-1]], e)) pos--;
    queue_of[port].insert(pos, idx);
  endfunction

  // a row without a scene of its own takes the common one
  function automatic mlh_tb_scene scene_of(int row);
    return row_scene.exists(row) ? row_scene[row] : scene;
  endfunction

  function automatic void generate_shot(shot_t s);
    int          stamps[$];
    int          kinds [$];
    mlh_tb_scene shot_scene;
    shot_scene = scene_of(s.row);
    for (int p = 0; p < NUM_PIXELS; p++) begin
      shot_scene.shoot_pixel(rng, p, s.index, s.dither + s.ref_delay, stamps, kinds);
      foreach (stamps[i]) begin
        event_t e;
        e.shot = s.index;
        e.tag = s.tag;
        e.pixel = p;
        e.port = p / TB_PIX_PER_PORT;
        e.stamp = stamps[i];
        e.tot = shot_scene.tot_of(rng, kinds[i]);
        e.first = (i == 0) && !stripped(p, s.index);
        e.kind = kinds[i];
        e.ready_cycle = s.fire_cycle + longint'($ceil(real'(stamps[i]) / STEPS_PER_CYCLE)) +
            shot_scene.link_latency;
        if (e.ready_cycle <= s.strobe_cycle) e.ready_cycle = s.strobe_cycle + 1;
        e.sent_cycle = -1;
        e.fault      = INJ_NONE;
        e.lost       = 1'b0;
        add_event(e);
      end
    end

    // placed events, sent from the cycle before they are due on the port
    foreach (placed[i]) begin
      event_t e;
      int     pos;
      if (placed[i].shot != s.index) continue;
      e.shot        = s.index;
      e.tag         = s.tag;
      e.pixel       = placed[i].pixel;
      e.port        = placed[i].pixel / TB_PIX_PER_PORT;
      e.stamp       = placed[i].stamp;
      e.tot         = shot_scene.tot_of(rng, KIND_SIGNAL);
      e.first       = 1'b1;
      e.kind        = KIND_SIGNAL;
      e.ready_cycle = s.fire_cycle + placed[i].offset - 1;
      e.sent_cycle  = -1;
      e.fault       = INJ_NONE;
      e.lost        = 1'b0;
      events.push_back(e);
      pos = placed_of[e.port].size();
      while (pos > 0 && events[placed_of[e.port][pos-1]].ready_cycle > e.ready_cycle) pos--;
      placed_of[e.port].insert(pos, events.size() - 1);
    end
  endfunction

  function automatic bit placed_due(int port, longint at);
    return placed_of[port].size() > 0 && events[placed_of[port][0]].ready_cycle <= at;
  endfunction

  // a scene event starts only if its lower half leaves the next cycle free
  function automatic bit queued_due(int port);
    if (queue_of[port].size() == 0 || events[queue_of[port][0]].ready_cycle > cycle) return 1'b0;
    return !placed_due(port, cycle + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Link
  // ---------------------------------------------------------------------------
  function automatic logic [TB_HALF_W-1:0] flip(logic [TB_HALF_W-1:0] data, int bits);
    logic [TB_HALF_W-1:0] d;
    int                   first_bit;
    d         = data;
    first_bit = rng.range(0, TB_HALF_W - 1);
    for (int i = 0; i < bits; i++) d[(first_bit+5*i)%TB_HALF_W] ^= 1'b1;
    return d;
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;

    if (!i_rst_n) begin
      events.delete();
      foreach (queue_of[p]) queue_of[p].delete();
      foreach (placed_of[p]) placed_of[p].delete();
      second_pending = '{default: 1'b0};
      down_left      = '{default: 0};
      half_fault     = '{default: INJ_NONE};
      o_ev_valid  <= '0;
      o_ev_seg    <= '0;
      o_ev_data   <= '0;
      o_ev_parity <= '0;
    end else begin
      if (i_shot_valid && enable) generate_shot(i_shot);

      for (int port = 0; port < NUM_PORTS; port++) begin
        logic [TB_HALF_W-1:0] data;
        logic                 seg;
        logic                 valid;
        logic [TB_HALF_W-1:0] clean;
        logic                 bad;
        valid = 1'b0;
        seg   = 1'b0;
        data  = '0;
        clean = '0;
        bad   = 1'b0;

        // start of a down interval
        if (down_left[port] == 0 && !second_pending[port] && inject_q[port].size() > 0
            && inject_q[port][0] == INJ_DOWN) begin
          void'(inject_q[port].pop_front());
          down_left[port] = down_len[port].pop_front();
        end

        if (down_left[port] > 0) begin
          // lost lock, garbage with bad parity; events due meanwhile are lost
          down_left[port]--;
          valid = 1'b1;
          seg   = rng.range(0, 1);
          data  = TB_HALF_W'(rng.next());
          clean = data;
          bad   = 1'b1;
          while (queue_of[port].size() > 0 && events[queue_of[port][0]].ready_cycle <= cycle) begin
            int idx;
            idx                    = queue_of[port].pop_front();
            events[idx].fault      = INJ_DOWN;
            events[idx].lost       = 1'b1;
            events[idx].sent_cycle = cycle;
            sent.push_back(events[idx]);
          end
        end else if (prbs_mode) begin
          logic [15:0] bits;
          prbs_state[port] = prbs15_next(prbs_state[port], bits);
          valid = 1'b1;
          seg = halves_sent[port][0];
          data = bits;
          clean = bits;
          if (inject_q[port].size() > 0) begin
            inject_e k;
            k = inject_q[port].pop_front();
            if (k == INJ_SINGLE_HI || k == INJ_SINGLE_LO) data = flip(data, 1);
            else if (k == INJ_MULTI) data = flip(data, 2);
            else if (k == INJ_SLIP) seg = ~seg;
          end
        end else if (second_pending[port]) begin
          event_t        e;
          logic   [31:0] w;
          e     = events[current[port]];
          w     = event_word(e.pixel, e.stamp, e.tot, e.tag, e.first);
          valid = 1'b1;
          seg   = 1'b1;
          data  = w[15:0];
          clean = data;
          if (half_fault[port] == INJ_SINGLE_LO) data = flip(data, 1);
          second_pending[port] = 1'b0;
          half_fault[port]     = INJ_NONE;
        end else if (placed_due(port, cycle) || queued_due(port)) begin
          int             idx;
          event_t         e;
          logic    [31:0] w;
          inject_e        k;
          if (placed_due(port, cycle)) begin
            idx = placed_of[port].pop_front();
            if (events[idx].ready_cycle < cycle) placed_late++;
          end else idx = queue_of[port].pop_front();
          e = events[idx];
          w = event_word(e.pixel, e.stamp, e.tot, e.tag, e.first);
          k = INJ_NONE;
          if (inject_q[port].size() > 0 && inject_q[port][0] != INJ_DOWN)
            k = inject_q[port].pop_front();
          e.fault      = k;
          e.lost       = (k != INJ_NONE);
          e.sent_cycle = cycle;
          valid        = 1'b1;
          clean        = (k == INJ_SLIP) ? w[15:0] : w[31:16];
          case (k)
            INJ_SINGLE_HI: begin
              seg = 1'b0;
              data = flip(w[31:16], 1);
              second_pending[port] = 1'b1;
            end
            INJ_MULTI: begin
              // three flips, so parity still catches it outside PRBS mode
              seg = 1'b0;
              data = flip(w[31:16], 3);
              second_pending[port] = 1'b1;
            end
            INJ_SLIP: begin
              // the upper half is never sent
              seg  = 1'b1;
              data = w[15:0];
            end
            INJ_SLIP_HI: begin
              // the lower half is never sent, so the next upper half slips
              seg  = 1'b0;
              data = w[31:16];
            end
            default: begin
              seg = 1'b0;
              data = w[31:16];
              second_pending[port] = 1'b1;
            end
          endcase
          half_fault[port] = k;
          current[port]    = idx;
          events[idx]      = e;
          sent.push_back(e);
        end

        halves_sent[port] += valid;
        o_ev_valid[port]  <= valid;
        o_ev_seg[port]    <= seg;
        o_ev_data[port]   <= data;
        o_ev_parity[port] <= valid ? (even_parity(clean) ^ bad) : 1'b0;
      end
    end
  end

endmodule
