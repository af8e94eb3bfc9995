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
  // Port FIFOs with a registered head
  // ---------------------------------------------------------------------------
  // The oldest event of each port waits in a head register with its bank
  // decoded, so the bank queues decide their takes from registers alone. An
  // event that finds the port empty goes straight to the head, so it can be
  // taken in the cycle after its push, as from a plain FIFO.
  //
  // The FIFO behind the head is given PORT_FIFO_DEPTH entries to keep its
  // pointers a power of two, and is called full at one less, so the port
  // still holds PORT_FIFO_DEPTH events with the head.
  localparam int FIFO_LEVEL_W = $clog2(PORT_FIFO_DEPTH + 1);

  logic    [NUM_PORTS-1:0]                head_valid_r;
  bevent_t [NUM_PORTS-1:0]                head_r;
  logic    [NUM_PORTS-1:0][NUM_BANKS-1:0] head_bank_r;
  logic    [NUM_PORTS-1:0]                head_pop;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic                       fifo_empty;
    logic    [FIFO_LEVEL_W-1:0] fifo_level;
    logic                       fifo_push;
    logic                       fifo_pop;
    bevent_t                    fifo_head;
    logic                       head_free;
    logic                       load_fifo;
    logic                       load_push;
    bevent_t                    load_event;

    assign head_free  = !head_valid_r[port] || head_pop[port];
    assign load_fifo  = head_free && !fifo_empty;
    assign load_push  = head_free && fifo_empty && i_push[port];
    assign fifo_push  = i_push[port] && !load_push;
    assign fifo_pop   = load_fifo;
    assign load_event = load_fifo ? fifo_head : i_push_event[port];

    mlh_fifo #(
        .WIDTH($bits(bevent_t)),
        .DEPTH(PORT_FIFO_DEPTH)
    ) u_port_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (fifo_push),
        .i_data (i_push_event[port]),
        .o_full (),
        .i_pop  (fifo_pop),
        .o_data (fifo_head),
        .o_empty(fifo_empty),
        .o_level(fifo_level)
    );

    assign o_fifo_full[port] = (fifo_level == FIFO_LEVEL_W'(PORT_FIFO_DEPTH - 1));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_valid_r[port] <= 1'b0;
      end else if (head_free) begin
        head_valid_r[port] <= load_fifo || load_push;
      end
    end

    // head data is not reset
    always_ff @(posedge i_clk) begin
      if (load_fifo || load_push) begin
        head_r[port] <= load_event;
        head_bank_r[port] <= NUM_BANKS'(1) << load_event.pixel[BANK_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank queues
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] take;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] head_here;

  // bank-major copy of the decoded heads
  always_comb begin
    for (int target = 0; target < NUM_BANKS; target++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        head_here[target][port] = head_bank_r[port][target];
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    mlh_bank_queue #(
        .BANK     (bank),
        .NUM_PORTS(NUM_PORTS),
        .DEPTH    (QUEUE_DEPTH)
    ) u_bank_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_head_valid(head_valid_r),
        .i_head_here (head_here[bank]),
        .i_head      (head_r),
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
  initial begin
    assert (PORT_FIFO_DEPTH >= 2)
    else $fatal(1, "a port FIFO needs a head and at least one entry behind it");
  end

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (head_pop & ~head_valid_r) == '0)
  else $error("pop of an empty port FIFO");
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_head_check
    a_head_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !g_port[port].fifo_empty |-> head_valid_r[port])
    else $error("port FIFO holds events behind an empty head");
  end

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_push & o_fifo_full) == '0)
  else $error("push into a full port FIFO");
`endif

endmodule
