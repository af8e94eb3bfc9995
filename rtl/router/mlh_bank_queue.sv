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
    input  logic    [NUM_PORTS-1:0] i_head_here,   // head targets this bank
    input  bevent_t [NUM_PORTS-1:0] i_head,
    output logic    [NUM_PORTS-1:0] o_take,

    // queue level, for admission
    output logic [LEVEL_W-1:0] o_level,

    // to bin mapping
    output logic    o_valid,
    output bevent_t o_event,
    input  logic    i_ready
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(NUM_PORTS + 1);
  localparam int COL_W = $clog2(NUM_PORTS);
  localparam int ROWS = DEPTH / NUM_PORTS;
  localparam int ROW_W = PTR_W - COL_W;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // Every head that targets this bank is taken in the same cycle, so ports
  // that send the same pixel index at once never block each other. Heads are
  // taken only while the queue has room for all ports, judged on the level at
  // the start of the cycle, which keeps i_ready out of the port FIFO pop path.
  logic [NUM_PORTS-1:0] request;
  logic                 room_r;
  logic [  COUNT_W-1:0] take_count;

  logic [  LEVEL_W-1:0] level_r;
  logic [    PTR_W-1:0] wr_ptr_r;
  logic [    PTR_W-1:0] rd_ptr_r;
  logic                 pop;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      request[port] = room_r && i_head_valid[port] && i_head_here[port];
    end
  end

  assign o_take = request;

  // ---------------------------------------------------------------------------
  // Write columns, heads in port order
  // ---------------------------------------------------------------------------
  // The queue is held as rows of NUM_PORTS columns, entry row x NUM_PORTS +
  // column. Heads taken together fill consecutive entries, so each column
  // receives at most one head a cycle. The head of each column is picked by
  // its offset from the write pointer, which replaces a select over every
  // entry by one select per column.
  function automatic logic [PTR_W-1:0] wrap(input logic [PTR_W:0] index);
    return (index >= (PTR_W + 1)'(DEPTH)) ? PTR_W'(index - (PTR_W + 1)'(DEPTH)) : PTR_W'(index);
  endfunction

  logic [NUM_PORTS-1:0][COUNT_W-1:0] ahead;

  always_comb begin
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      ahead[port] = count;
      count       = count + COUNT_W'(request[port]);
    end
    take_count = count;
  end

  logic [COL_W-1:0] wr_col;
  logic [ROW_W-1:0] wr_row;
  logic [ROW_W-1:0] wr_row_next;

  assign wr_col      = wr_ptr_r[COL_W-1:0];
  assign wr_row      = wr_ptr_r[PTR_W-1:COL_W];
  assign wr_row_next = (wr_row == ROW_W'(ROWS - 1)) ? '0 : wr_row + 1'b1;

  logic    [NUM_PORTS-1:0]            col_write;
  bevent_t [NUM_PORTS-1:0]            col_event;
  logic    [NUM_PORTS-1:0][ROW_W-1:0] col_row;

  always_comb begin
    for (int col = 0; col < NUM_PORTS; col++) begin
      logic [COL_W-1:0] offset;
      logic             hit;
      offset         = COL_W'(col) - wr_col;
      col_write[col] = 1'b0;
      col_event[col] = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        hit            = request[port] && (ahead[port] == COUNT_W'(offset));
        col_write[col] = col_write[col] || hit;
        col_event[col] = col_event[col] | (hit ? i_head[port] : '0);
      end
      col_row[col] = (COL_W'(col) < wr_col) ? wr_row_next : wr_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------
  // The columns are written into the array one cycle after the take. The level
  // already counts them, so a head read in that cycle is taken from the stage.
  logic    [NUM_PORTS-1:0]            write_r;
  bevent_t [NUM_PORTS-1:0]            write_event_r;
  logic    [NUM_PORTS-1:0][ROW_W-1:0] write_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= '0;
    end else begin
      write_r <= col_write;
    end
  end

  always_ff @(posedge i_clk) begin
    write_event_r <= col_event;
    write_row_r   <= col_row;
  end

  // ---------------------------------------------------------------------------
  // Queue storage and pointers
  // ---------------------------------------------------------------------------
  bevent_t [    DEPTH-1:0] mem_r;
  logic    [    COL_W-1:0] rd_col;
  logic    [    ROW_W-1:0] rd_row;
  logic                    rd_staged;
  bevent_t [NUM_PORTS-1:0] rd_entry;

  assign rd_col    = rd_ptr_r[COL_W-1:0];
  assign rd_row    = rd_ptr_r[PTR_W-1:COL_W];
  assign rd_staged = write_r[rd_col] && (write_row_r[rd_col] == rd_row);

  // Each column's entry in the read row is picked by a compare with every
  // row that exists, so a row pointer past the last row reads zero rather
  // than an entry past the end of the array.
  always_comb begin
    for (int col = 0; col < NUM_PORTS; col++) begin
      rd_entry[col] = '0;
      for (int row = 0; row < ROWS; row++) begin
        rd_entry[col] = rd_entry[col] | ((rd_row == ROW_W'(row)) ? mem_r[row*NUM_PORTS+col] : '0);
      end
    end
  end

  assign pop       = o_valid && i_ready;
  assign o_valid   = (level_r != '0);
  assign o_event   = rd_staged ? write_event_r[rd_col] : rd_entry[rd_col];
  assign o_level   = level_r;

  // The next write pointer and level are formed for every number of taken
  // heads from the registers alone, and the count of this cycle selects one.
  // Counts above NUM_PORTS cannot occur and repeat the last entry.
  localparam int STEPS = 1 << COUNT_W;

  logic [STEPS-1:0][  PTR_W-1:0] wr_ptr_step;
  logic [STEPS-1:0][LEVEL_W-1:0] level_step;
  logic [STEPS-1:0]              room_step;

  always_comb begin
    for (int count = 0; count < STEPS; count++) begin
      logic [COUNT_W-1:0] taken;
      taken              = (count > NUM_PORTS) ? COUNT_W'(NUM_PORTS) : COUNT_W'(count);
      wr_ptr_step[count] = wrap((PTR_W + 1)'(wr_ptr_r) + (PTR_W + 1)'(taken));
      level_step[count]  = level_r + LEVEL_W'(taken) - LEVEL_W'(pop);
      room_step[count]   = (level_step[count] <= LEVEL_W'(DEPTH - NUM_PORTS));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
      room_r   <= 1'b1;
    end else begin
      wr_ptr_r <= wr_ptr_step[take_count];
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      level_r <= level_step[take_count];
      room_r  <= room_step[take_count];
    end
  end

  // data array is not reset
  always_ff @(posedge i_clk) begin
    for (int row = 0; row < ROWS; row++) begin
      for (int col = 0; col < NUM_PORTS; col++) begin
        if (write_r[col] && (write_row_r[col] == ROW_W'(row))) begin
          mem_r[row*NUM_PORTS+col] <= write_event_r[col];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (NUM_PORTS >= 2 && NUM_PORTS == (1 << COL_W) && DEPTH % NUM_PORTS == 0)
    else $fatal(1, "ports must be a power of two that divides the queue depth");
  end

  // A reset released at a clock edge leaves the attempt of that edge enabled,
  // so the antecedent takes i_rst_n to keep the state from before reset out.
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_event
  ))
  else $error("bank queue head changed before it was taken");
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    room_r == (level_r <= LEVEL_W'(DEPTH - NUM_PORTS)))
  else $error("bank queue room flag disagrees with its level");
  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_W'(DEPTH))
  else $error("bank queue level past its depth");
  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(rd_ptr_r) < DEPTH) && (int'(wr_ptr_r) < DEPTH))
  else $error("bank queue pointer past its last entry");
  a_column_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      col_write
  ) == int'(take_count))
  else $error("taken heads and written columns differ");
  a_stage_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(write_r) <= int'(level_r))
  else $error("write stage holds more entries than the queue level");
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_take_check
    a_take_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_take[port] |-> (i_head[port].pixel[BANK_W-1:0] == BANK_W'(BANK)))
    else $error("head of another bank taken");
  end
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_take & ~i_head_valid) == '0)
  else $error("empty head taken");
`endif

endmodule
