// =============================================================================
// mlh_err_queue.sv : error event queue of one row parity
// =============================================================================

module mlh_err_queue
  import mlh_pkg::*;
#(
    parameter  int   NUM_SRC = 12,
    parameter  int   DEPTH   = 16,
    parameter  logic PARITY  = 1'b0,
    localparam int   LEVEL_W = $clog2(DEPTH + 1),
    localparam int   INC_W   = $clog2(NUM_SRC + 1),
    localparam int   NOW_W   = $clog2(NUM_SRC + (1 << ERR_LOST_W)),
    localparam int   LOST_W  = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       [   NUM_SRC-1:0] i_err_valid,
    input err_event_t [   NUM_SRC-1:0] i_err,
    input logic       [ERR_LOST_W-1:0] i_lost,       // lost before the queue

    input  logic                     i_pop,
    output err_event_t               o_head,
    output logic       [LEVEL_W-1:0] o_level,

    // lost count restarts at the snapshot edge
    input  logic              i_snapshot,
    output logic [LOST_W-1:0] o_lost,
    output logic [ NOW_W-1:0] o_lost_now
);

  localparam int PTR_W = $clog2(DEPTH);

  // ---------------------------------------------------------------------------
  // Storage and pointers
  // ---------------------------------------------------------------------------
  err_event_t [  DEPTH-1:0]            mem_r;
  logic       [  PTR_W-1:0]            wr_ptr_r;
  logic       [  PTR_W-1:0]            rd_ptr_r;
  logic       [LEVEL_W-1:0]            level_r;
  logic       [ LOST_W-1:0]            lost_r;

  // ---------------------------------------------------------------------------
  // Slot of each event of this parity
  // ---------------------------------------------------------------------------
  logic       [NUM_SRC-1:0]            mine;
  logic       [NUM_SRC-1:0][INC_W-1:0] rank;
  logic       [NUM_SRC-1:0]            write_ok;
  logic       [LEVEL_W-1:0]            free_slots;
  logic       [  INC_W-1:0]            num_written;
  logic       [  INC_W-1:0]            num_lost;

  assign free_slots = LEVEL_W'(DEPTH) - level_r;

  always_comb begin
    logic [INC_W-1:0] seen;
    seen        = '0;
    num_written = '0;
    num_lost    = '0;
    for (int src = 0; src < NUM_SRC; src++) begin
      mine[src]     = i_err_valid[src] && (i_err[src].parity == PARITY);
      rank[src]     = seen;
      write_ok[src] = mine[src] && (LEVEL_W'(seen) < free_slots);
      if (mine[src]) begin
        seen = seen + 1'b1;
      end
      if (write_ok[src]) begin
        num_written = num_written + 1'b1;
      end else if (mine[src]) begin
        num_lost = num_lost + 1'b1;
      end
    end
  end

  // entry selects the event whose rank equals its distance from the write pointer
  logic       [DEPTH-1:0] entry_we;
  err_event_t [DEPTH-1:0] entry_data;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic [PTR_W-1:0] distance;
      distance          = PTR_W'(entry) - wr_ptr_r;
      entry_we[entry]   = 1'b0;
      entry_data[entry] = '0;
      for (int src = 0; src < NUM_SRC; src++) begin
        if (write_ok[src] && (int'(rank[src]) == int'(distance))) begin
          entry_we[entry]   = 1'b1;
          entry_data[entry] = entry_data[entry] | i_err[src];
        end
      end
    end
  end

  // data array is not reset
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (entry_we[entry]) begin
        mem_r[entry] <= entry_data[entry];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers, level and lost count
  // ---------------------------------------------------------------------------
  logic              do_pop;
  logic [ NOW_W-1:0] lost_now;
  logic [  LOST_W:0] lost_sum;
  logic [LOST_W-1:0] lost_base;

  assign do_pop    = i_pop && (level_r != '0);
  assign lost_now  = NOW_W'(num_lost) + NOW_W'(i_lost);
  assign lost_base = i_snapshot ? '0 : lost_r;
  assign lost_sum  = {1'b0, lost_base} + (LOST_W + 1)'(lost_now);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
      lost_r   <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(num_written);
      if (do_pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      level_r <= level_r + LEVEL_W'(num_written) - LEVEL_W'(do_pop);
      lost_r  <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
    end
  end

  assign o_head     = mem_r[rd_ptr_r];
  assign o_level    = level_r;
  assign o_lost     = lost_r;
  assign o_lost_now = lost_now;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> level_r != '0)
  else $error("error queue popped while empty");
  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_W'(DEPTH))
  else $error("error queue level out of range");
  a_no_overfill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) LEVEL_W'(num_written) <= free_slots)
  else $error("error queue written past its depth");
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $fatal(1, "error queue depth must be a power of two");
  end
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      write_ok
  ) == int'(num_written))
  else $error("error queue write count mismatch");
`endif

endmodule
