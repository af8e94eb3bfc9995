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
    input  logic    [NUM_PORTS-1:0] i_head_valid,
    input  bevent_t [NUM_PORTS-1:0] i_head,
    output logic    [NUM_PORTS-1:0] o_take,

    // queue level, for admission
    output logic [LEVEL_W-1:0] o_level,

    // to bin mapping
    output logic    o_valid,
    output bevent_t o_event,
    input  logic    i_ready
);

  localparam int PTR_W   = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(NUM_PORTS + 1);

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // Every head that targets this bank is taken in the same cycle, so ports
  // that send the same pixel index at once never block each other. Heads are
  // taken only while the queue has room for all ports, judged on the level at
  // the start of the cycle, which keeps i_ready out of the port FIFO pop path.
  logic [NUM_PORTS-1:0] request;
  logic                 room;
  logic [  COUNT_W-1:0] take_count;

  logic [  LEVEL_W-1:0] level_r;
  logic [    PTR_W-1:0] wr_ptr_r;
  logic [    PTR_W-1:0] rd_ptr_r;
  logic                 pop;

  assign room = (level_r <= LEVEL_W'(DEPTH - NUM_PORTS));

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      request[port] = room && i_head_valid[port]
                      && (i_head[port].pixel[BANK_W-1:0] == BANK_W'(BANK));
    end
  end

  assign o_take = request;

  // ---------------------------------------------------------------------------
  // Write slots, heads in port order
  // ---------------------------------------------------------------------------
  function automatic logic [PTR_W-1:0] wrap(input logic [PTR_W:0] index);
    return (index >= (PTR_W + 1)'(DEPTH)) ? PTR_W'(index - (PTR_W + 1)'(DEPTH)) : PTR_W'(index);
  endfunction

  logic [NUM_PORTS-1:0][PTR_W-1:0] slot;

  always_comb begin
    logic [COUNT_W-1:0] ahead;
    ahead = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      slot[port] = wrap((PTR_W + 1)'(wr_ptr_r) + (PTR_W + 1)'(ahead));
      ahead      = ahead + COUNT_W'(request[port]);
    end
    take_count = ahead;
  end

  // ---------------------------------------------------------------------------
  // Queue storage and pointers
  // ---------------------------------------------------------------------------
  bevent_t [DEPTH-1:0] mem_r;

  assign pop     = o_valid && i_ready;
  assign o_valid = (level_r != '0);
  assign o_event = mem_r[rd_ptr_r];
  assign o_level = level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
    end else begin
      wr_ptr_r <= wrap((PTR_W + 1)'(wr_ptr_r) + (PTR_W + 1)'(take_count));
      if (pop) begin
        rd_ptr_r <= wrap((PTR_W + 1)'(rd_ptr_r) + 1'b1);
      end
      level_r <= level_r + LEVEL_W'(take_count) - LEVEL_W'(pop);
    end
  end

  // data array is not reset
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (request[port]) begin
        mem_r[slot[port]] <= i_head[port];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_event))
  else $error("bank queue head changed before it was taken");
  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_W'(DEPTH))
  else $error("bank queue level past its depth");
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_take & ~i_head_valid) == '0)
  else $error("empty head taken");
`endif

endmodule
