// =============================================================================
// tb_sp_ram.sv : RAM wrapper shapes against an array model
// =============================================================================

module tb_sp_ram;

  timeunit 1ns; timeprecision 1ps;

  localparam int CYCLES = 20000;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  int errors = 0;
  int reads = 0;

  // ---------------------------------------------------------------------------
  // One wrapper, its driver and its model
  // ---------------------------------------------------------------------------
  // Shapes: a large-build sub-bank, a small-build sub-bank, a deep one that
  // fits the 2048x39 macro best, a wide one tiled in width, and flops.
  localparam int NUM_DUTS = 5;
  localparam int DEPTHS[NUM_DUTS] = '{1024, 256, 2048, 300, 128};
  localparam int WIDTHS[NUM_DUTS] = '{24, 24, 36, 70, 32};

  for (genvar dut = 0; dut < NUM_DUTS; dut++) begin : g_dut
    localparam int DEPTH = DEPTHS[dut];
    localparam int WIDTH = WIDTHS[dut];
    localparam int ADDR_W = $clog2(DEPTH);

    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] rdata;

    mlh_sp_ram #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    logic [WIDTH-1:0] model          [DEPTH];
    bit               known          [DEPTH];
    bit               check_r = 1'b0;
    logic [WIDTH-1:0] expect_r;

    initial begin
      en    = 1'b0;
      we    = 1'b0;
      addr  = '0;
      wdata = '0;
    end

    always @(posedge clk) begin
      if (check_r) begin
        reads++;
        if (rdata !== expect_r) begin
          $error("shape %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expect_r);
          errors++;
        end
      end
      check_r = 1'b0;
      if (en && we) begin
        model[addr] = wdata;
        known[addr] = 1'b1;
      end else if (en && known[addr]) begin
        check_r  = 1'b1;
        expect_r = model[addr];
      end
      // hot addresses at the tile edges, otherwise anywhere
      en <= ($urandom_range(3) != 0);
      we <= ($urandom_range(1) == 0);
      case ($urandom_range(
          3
      ))
        0: addr <= ADDR_W'($urandom_range(DEPTH - 1));
        1: addr <= ADDR_W'((($urandom_range(7) * 256) + 255) % DEPTH);
        2: addr <= ADDR_W'(($urandom_range(7) * 256) % DEPTH);
        default: addr <= ADDR_W'($urandom_range(DEPTH - 1));
      endcase
      wdata <= WIDTH'({$urandom, $urandom, $urandom});
    end
  end

  // ---------------------------------------------------------------------------
  // Macro choice of each shape
  // ---------------------------------------------------------------------------
  task automatic expect_tiles(input string label, input int shape, input int rows, input int cols,
                              input int shape_seen, input int rows_seen, input int cols_seen);
    if (shape != shape_seen || rows != rows_seen || cols != cols_seen) begin
      $error("%s: macro %0d in %0d x %0d tiles, expected macro %0d in %0d x %0d", label,
             shape_seen, rows_seen, cols_seen, shape, rows, cols);
      errors++;
    end
  endtask

  initial begin
    // tile counts and areas from the macros' timing libraries: 256x32 is
    // 343.985 um2, 2048x39 is 3,353.857 um2
    expect_tiles("1024x24", 0, 4, 1, g_dut[0].u_ram.g_macro.SHAPE, g_dut[0].u_ram.g_macro.ROWS,
                 g_dut[0].u_ram.g_macro.COLS);
    expect_tiles("256x24", 0, 1, 1, g_dut[1].u_ram.g_macro.SHAPE, g_dut[1].u_ram.g_macro.ROWS,
                 g_dut[1].u_ram.g_macro.COLS);
    expect_tiles("2048x36", 1, 1, 1, g_dut[2].u_ram.g_macro.SHAPE, g_dut[2].u_ram.g_macro.ROWS,
                 g_dut[2].u_ram.g_macro.COLS);
    expect_tiles("300x70", 0, 2, 3, g_dut[3].u_ram.g_macro.SHAPE, g_dut[3].u_ram.g_macro.ROWS,
                 g_dut[3].u_ram.g_macro.COLS);
    repeat (CYCLES) @(posedge clk);
    $display("%0d reads checked", reads);
    if (errors == 0 && reads > 5000) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
