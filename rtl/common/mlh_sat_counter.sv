// =============================================================================
// mlh_sat_counter.sv : saturating event counter with clear
// =============================================================================

module mlh_sat_counter #(
  parameter int WIDTH  = 32,
  parameter int INC_W  = 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_clear,
  input  logic [INC_W-1:0] i_inc,
  output logic [WIDTH-1:0] o_count
);

  logic [WIDTH-1:0] count_r;
  logic [WIDTH:0]   sum;

  assign sum     = {1'b0, count_r} + (WIDTH + 1)'(i_inc);
  assign o_count = count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
    end else if (sum[WIDTH]) begin
      count_r <= '1;
    end else begin
      count_r <= sum[WIDTH-1:0];
    end
  end

`ifndef SYNTHESIS
  a_no_wrap : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    count_r >= $past(count_r) || $past(i_clear) || !$past(i_rst_n));
`endif

endmodule
