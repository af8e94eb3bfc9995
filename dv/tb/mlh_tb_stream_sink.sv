// =============================================================================
// mlh_tb_stream_sink.sv : AXI4-Stream sink with programmable backpressure
// =============================================================================

module mlh_tb_stream_sink
  import mlh_tb_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_tvalid,
    output logic                 o_tready,
    input  logic [TB_AXIS_W-1:0] i_tdata,
    input  logic                 i_tlast
);

  timeunit 1ns; timeprecision 1ps;

  // ---------------------------------------------------------------------------
  // Backpressure settings
  // ---------------------------------------------------------------------------
  // stall_percent drops ready on that share of cycles at random; every
  // long_every cycles ready is held low for long_length cycles
  int                stall_percent = 0;
  int                long_every = 0;
  int                long_length = 0;
  longint            seed = 64'h5171_0000_0000_0003;
  mlh_tb_rng         rng = new(seed);

  // ---------------------------------------------------------------------------
  // Record
  // ---------------------------------------------------------------------------
  logic      [127:0] beats                          [$];
  bit                lasts                          [$];
  longint            beat_cycle                     [$];
  int                packet_start                   [$];
  int                packets = 0;
  longint            cycle = 0;
  longint            stall_cycles = 0;
  longint            active_cycles = 0;
  int                protocol_errors = 0;

  int                long_left = 0;
  logic              held_valid = 1'b0;
  logic      [127:0] held_data;
  logic              held_last;
  bit                in_packet = 1'b0;
  bit                reset_seen = 1'b0;

  initial begin
    o_tready = 1'b0;
  end

  function automatic void protocol(string what);
    protocol_errors++;
    $error("stream protocol: %s", what);
  endfunction

  always @(posedge i_clk) begin
    logic ready_nxt;
    cycle <= cycle + 1;

    // handshake of this edge
    if (i_rst_n && i_tvalid && o_tready) begin
      if (!in_packet) packet_start.push_back(beats.size());
      beats.push_back(i_tdata);
      lasts.push_back(i_tlast);
      beat_cycle.push_back(cycle);
      in_packet = !i_tlast;
      if (i_tlast) packets++;
    end

    // valid and payload hold until taken
    if (i_rst_n && held_valid) begin
      if (!i_tvalid) protocol("TVALID dropped before TREADY");
      else if (i_tdata !== held_data || i_tlast !== held_last)
        protocol("TDATA or TLAST changed while stalled");
    end
    // outputs are only defined after the first edge in reset
    if (!i_rst_n && reset_seen && i_tvalid) protocol("TVALID high in reset");
    reset_seen = !i_rst_n;
    held_valid = i_rst_n && i_tvalid && !o_tready;
    held_data  = i_tdata;
    held_last  = i_tlast;

    // ready of the next cycle
    if (long_left > 0) begin
      long_left--;
      ready_nxt = 1'b0;
    end else if (long_every > 0 && cycle % long_every == 0) begin
      long_left = long_length - 1;
      ready_nxt = 1'b0;
    end else begin
      ready_nxt = (stall_percent == 0) || (rng.range(0, 99) >= stall_percent);
    end
    if (i_rst_n) begin
      active_cycles++;
      if (!ready_nxt) stall_cycles++;
    end
    o_tready <= ready_nxt;
    if (!i_rst_n) in_packet = 1'b0;
  end

  function automatic real stall_share();
    return (active_cycles == 0) ? 0.0 : real'(stall_cycles) / real'(active_cycles);
  endfunction

endmodule
