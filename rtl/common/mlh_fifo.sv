// =============================================================================
// mlh_fifo.sv : synchronous flop FIFO with level
// =============================================================================

module mlh_fifo #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,

  input  logic               i_push,
  input  logic [WIDTH-1:0]   i_data,
  output logic               o_full,

  input  logic               i_pop,
  output logic [WIDTH-1:0]   o_data,
  output logic               o_empty,

  output logic [LEVEL_W-1:0] o_level
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // ---------------------------------------------------------------------------
  // Storage and pointers
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PTR_W-1:0]            wr_ptr_r;
  logic [PTR_W-1:0]            rd_ptr_r;
  logic [LEVEL_W-1:0]          level_r;

  logic                        do_push;
  logic                        do_pop;

  assign do_push = i_push && !o_full;
  assign do_pop  = i_pop && !o_empty;

  assign o_full  = (level_r == LEVEL_W'(DEPTH));
  assign o_empty = (level_r == '0);
  assign o_level = level_r;
  assign o_data  = mem_r[rd_ptr_r];

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
    end else begin
      if (do_push) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (do_pop) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      case ({do_push, do_pop})
        2'b10:   level_r <= level_r + 1'b1;
        2'b01:   level_r <= level_r - 1'b1;
        default: level_r <= level_r;
      endcase
    end
  end

  // data array is not reset
  always_ff @(posedge i_clk) begin
    if (do_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // a push into a full FIFO is dropped even when a pop frees an entry in the
  // same cycle, so callers gate the push with the full flag
  a_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> !o_full)
    else $error("push into a full FIFO");
  a_no_underflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop |-> !o_empty)
    else $error("pop from an empty FIFO");
  a_level_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    level_r <= LEVEL_W'(DEPTH));
`endif

endmodule
