// =============================================================================
// M36.sv : RAM wrapper flops against fault M36 under the read contract
// =============================================================================

// Both copies see the same commands. Read data are compared only in the cycle
// after a read, because the wrapper leaves them undefined after a write or an
// idle cycle. The memories start equal and take the same writes.
module equiv_m36 #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 3
) (
    input logic                     i_clk,
    input logic                     i_en,
    input logic                     i_we,
    input logic [$clog2(DEPTH)-1:0] i_addr,
    input logic [        WIDTH-1:0] i_wdata
);

  logic [WIDTH-1:0] product_rdata;
  logic [WIDTH-1:0] fault_rdata;

  mlh_sp_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_product (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(product_rdata)
  );

  mlh_sp_ram_fault #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fault (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(fault_rdata)
  );

  logic started_r = 1'b0;
  logic read_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    read_r    <= i_en && !i_we;
  end

  f_same_start :
  assume property (@(posedge i_clk) started_r || (u_product.g_flops.mem_r == u_fault.g_flops.mem_r));
  f_same_memory :
  assert property (@(posedge i_clk) !started_r || (u_product.g_flops.mem_r == u_fault.g_flops.mem_r));
  f_same_read :
  assert property (@(posedge i_clk) !read_r || (product_rdata == fault_rdata));

endmodule
