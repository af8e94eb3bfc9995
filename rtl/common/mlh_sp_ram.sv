// =============================================================================
// mlh_sp_ram.sv : single-port RAM wrapper, macro or flops by size
// =============================================================================

module mlh_sp_ram #(
  parameter int DEPTH = 2048,
  parameter int WIDTH = 24,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata   // one cycle after a read
);

  localparam int MACRO_DEPTH  = 2048;
  localparam int MACRO_WIDTH  = 39;
  localparam int MACRO_ADDR_W = 11;
  localparam bit USE_MACRO    = (DEPTH * WIDTH) > 4096;

  if (USE_MACRO) begin : g_macro
    logic [MACRO_WIDTH-1:0]  macro_wdata;
    logic [MACRO_WIDTH-1:0]  macro_rdata;
    logic [MACRO_ADDR_W-1:0] macro_addr;

    // spare bits are kept for ECC and written as zero
    assign macro_wdata = MACRO_WIDTH'(i_wdata);
    assign macro_addr  = MACRO_ADDR_W'(i_addr);
    assign o_rdata     = macro_rdata[WIDTH-1:0];

    fakeram7_2048x39 u_macro (
      .clk     (i_clk),
      .ce_in   (i_en),
      .we_in   (i_we),
      .addr_in (macro_addr),
      .wd_in   (macro_wdata),
      .rd_out  (macro_rdata)
    );
  end else begin : g_flops
    logic [DEPTH-1:0][WIDTH-1:0] mem_r;
    logic [WIDTH-1:0]            rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH <= MACRO_DEPTH && WIDTH <= MACRO_WIDTH)
      else $fatal(1, "array does not fit the macro");
  end
`endif

endmodule
