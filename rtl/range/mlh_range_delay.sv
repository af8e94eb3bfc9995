// =============================================================================
// mlh_range_delay.sv : data delay line for the ranging pipeline
// =============================================================================

module mlh_range_delay #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 1
) (
  input  logic             i_clk,
  input  logic [WIDTH-1:0] i_data,
  output logic [WIDTH-1:0] o_data
);

  // data only, valid travels in the caller's own reset chain
  logic [DEPTH-1:0][WIDTH-1:0] line_r;

  always_ff @(posedge i_clk) begin
    line_r[0] <= i_data;
    for (int idx = 1; idx < DEPTH; idx++) begin
      line_r[idx] <= line_r[idx-1];
    end
  end

  assign o_data = line_r[DEPTH-1];

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1)
    else $error("delay line needs at least one stage");
  end
`endif

endmodule
