// =============================================================================
// mlh_crossbar.sv : port FIFOs, crossbar and bank queues
// =============================================================================

module mlh_crossbar
  import mlh_pkg::*;
#(
    parameter  int NUM_PORTS       = 8,
    parameter  int PORT_FIFO_DEPTH = 16,
    parameter  int QUEUE_DEPTH     = 96,
    localparam int LEVEL_W         = $clog2(QUEUE_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // admitted events
    input  logic    [NUM_PORTS-1:0] i_push,
    input  bevent_t [NUM_PORTS-1:0] i_push_event,
    output logic    [NUM_PORTS-1:0] o_fifo_full,

    // queue levels, for admission
    output logic [NUM_BANKS-1:0][LEVEL_W-1:0] o_queue_level,

    // to bin mapping
    output logic    [NUM_BANKS-1:0] o_bq_valid,
    output bevent_t [NUM_BANKS-1:0] o_bq,
    input  logic    [NUM_BANKS-1:0] i_bq_ready
);

  // ---------------------------------------------------------------------------
  // Port FIFOs
  // ---------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]    head_valid;
  logic [NUM_PORTS-1:0]    fifo_empty;
  bevent_t [NUM_PORTS-1:0] head;
  logic [NUM_PORTS-1:0]    head_pop;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    mlh_fifo #(
        .WIDTH($bits(bevent_t)),
        .DEPTH(PORT_FIFO_DEPTH)
    ) u_port_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (i_push[port]),
        .i_data (i_push_event[port]),
        .o_full (o_fifo_full[port]),
        .i_pop  (head_pop[port]),
        .o_data (head[port]),
        .o_empty(fifo_empty[port]),
        .o_level()
    );
  end

  assign head_valid = ~fifo_empty;

  // ---------------------------------------------------------------------------
  // Bank queues
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] take;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    mlh_bank_queue #(
        .BANK     (bank),
        .NUM_PORTS(NUM_PORTS),
        .DEPTH    (QUEUE_DEPTH)
    ) u_bank_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_head_valid(head_valid),
        .i_head      (head),
        .o_take      (take[bank]),
        .o_level     (o_queue_level[bank]),
        .o_valid     (o_bq_valid[bank]),
        .o_event     (o_bq[bank]),
        .i_ready     (i_bq_ready[bank])
    );
  end

  // each head targets one bank, so at most one bank takes it
  always_comb begin
    head_pop = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      head_pop = head_pop | take[bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_pop & ~head_valid) == '0)
  else $error("pop of an empty port FIFO");
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_push & o_fifo_full) == '0)
  else $error("push into a full port FIFO");
`endif

endmodule
