// =============================================================================
// mlh_bank_queue.sv : crossbar column and elastic queue of one bank
// =============================================================================

module mlh_bank_queue
  import mlh_pkg::*;
#(
    parameter  int BANK      = 0,
    parameter  int NUM_PORTS = 8,
    parameter  int DEPTH     = 96,
    localparam int LEVEL_W   = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // port FIFO heads
    input  logic [NUM_PORTS-1:0]    i_head_valid,
    input  bevent_t [NUM_PORTS-1:0] i_head,
    output logic [NUM_PORTS-1:0]    o_take,

    // queue level, for admission
    output logic [LEVEL_W-1:0] o_level,

    // to bin mapping
    output logic    o_valid,
    output bevent_t o_event,
    input  logic    i_ready
);

  // ---------------------------------------------------------------------------
  // Requests and round-robin grant
  // ---------------------------------------------------------------------------
  // The grant looks only at the level at the start of the cycle, so a full
  // queue takes nothing even when it is popped. This keeps i_ready out of the
  // port FIFO pop path.
  logic    [NUM_PORTS-1:0] request;
  logic    [NUM_PORTS-1:0] grant;
  logic                    full;
  logic                    empty;
  logic                    push;
  bevent_t                 push_event;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      request[port] = i_head_valid[port] && !full
                      && (i_head[port].pixel[BANK_W-1:0] == BANK_W'(BANK));
    end
  end

  mlh_rr_arb #(
      .N(NUM_PORTS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (request),
      .i_advance(push),
      .o_grant  (grant)
  );

  assign push   = |grant;
  assign o_take = grant;

  always_comb begin
    push_event = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      push_event = push_event | (grant[port] ? i_head[port] : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  mlh_fifo #(
      .WIDTH($bits(bevent_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (push_event),
      .o_full (full),
      .i_pop  (o_valid && i_ready),
      .o_data (o_event),
      .o_empty(empty),
      .o_level(o_level)
  );

  assign o_valid = !empty;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_event
  ))
  else $error("bank queue head changed before it was taken");
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !full)
  else $error("push into a full bank queue");
  a_take_own_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> push_event.pixel[BANK_W-1:0] == BANK_W'(BANK))
  else $error("event taken into the wrong bank");
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
  else $error("two ports taken in one cycle");
`endif

endmodule
