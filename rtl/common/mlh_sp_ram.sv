// =============================================================================
// mlh_sp_ram.sv : single-port RAM wrapper, tiled macros or flops
// =============================================================================

module mlh_sp_ram #(
    parameter  int DEPTH  = 2048,
    parameter  int WIDTH  = 24,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata   // one cycle after a read
);

  // ---------------------------------------------------------------------------
  // Macro set
  // ---------------------------------------------------------------------------
  localparam int FLOP_BITS_MAX = 4096;
  localparam int NUM_SHAPES = 2;
  localparam int SHAPE_256X32 = 0;
  localparam int SHAPE_2048X39 = 1;

  function automatic int shape_depth(input int shape);
    return (shape == SHAPE_2048X39) ? 2048 : 256;
  endfunction

  function automatic int shape_width(input int shape);
    return (shape == SHAPE_2048X39) ? 39 : 32;
  endfunction

  // macro area in thousandths of a square micron
  function automatic longint shape_area(input int shape);
    return (shape == SHAPE_2048X39) ? 64'd3353857 : 64'd343985;
  endfunction

  function automatic int tile_rows(input int shape);
    return (DEPTH + shape_depth(shape) - 1) / shape_depth(shape);
  endfunction

  function automatic int tile_cols(input int shape);
    return (WIDTH + shape_width(shape) - 1) / shape_width(shape);
  endfunction

  // smallest total area, the first shape on a tie
  function automatic int pick_shape();
    int     best;
    longint best_area;
    longint area;
    best      = 0;
    best_area = longint'(tile_rows(0) * tile_cols(0)) * shape_area(0);
    for (int shape = 1; shape < NUM_SHAPES; shape++) begin
      area = longint'(tile_rows(shape) * tile_cols(shape)) * shape_area(shape);
      if (area < best_area) begin
        best      = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_BITS_MAX;

  if (USE_MACRO) begin : g_macro
    localparam int SHAPE = pick_shape();
    localparam int MACRO_DEPTH = shape_depth(SHAPE);
    localparam int MACRO_WIDTH = shape_width(SHAPE);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = tile_rows(SHAPE);
    localparam int COLS = tile_cols(SHAPE);
    localparam int ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_W = COLS * MACRO_WIDTH;

    logic [       PAD_W-1:0]            pad_wdata;
    logic [        ROWS-1:0][PAD_W-1:0] tile_rdata;
    logic [        ROWS-1:0]            tile_en;
    logic [MACRO_ADDR_W-1:0]            macro_addr;

    // spare bits are kept for ECC and written as zero
    assign pad_wdata  = PAD_W'(i_wdata);
    assign macro_addr = MACRO_ADDR_W'(i_addr);

    if (ROWS > 1) begin : g_row_sel
      logic [ROW_SEL_W-1:0] tile_row;
      logic [     ROWS-1:0] rd_tile_r;
      logic [    WIDTH-1:0] rd_mux;

      assign tile_row = ROW_SEL_W'(i_addr >> MACRO_ADDR_W);

      always_comb begin
        for (int row = 0; row < ROWS; row++) begin
          tile_en[row] = i_en && (tile_row == ROW_SEL_W'(row));
        end
      end

      // tile of the last read, one-hot, selects the read data
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          rd_tile_r <= tile_en;
        end
      end

      always_comb begin
        rd_mux = '0;
        for (int row = 0; row < ROWS; row++) begin
          rd_mux = rd_mux | ({WIDTH{rd_tile_r[row]}} & tile_rdata[row][WIDTH-1:0]);
        end
      end

      assign o_rdata = rd_mux;
    end else begin : g_one_row
      assign tile_en = i_en;
      assign o_rdata = tile_rdata[0][WIDTH-1:0];
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (SHAPE == SHAPE_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_en[row]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (tile_en[row]),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (pad_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  end else begin : g_flops
    logic [DEPTH-1:0][WIDTH-1:0] mem_r;
    logic [WIDTH-1:0]            rdata_r;
    logic                        addr_ok;

    // an address past the last entry is ignored when the depth is no power of two
    assign addr_ok = (DEPTH == (1 << ADDR_W)) || (int'(i_addr) < DEPTH);

    always_ff @(posedge i_clk) begin
      if (i_en && i_we && addr_ok) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we && addr_ok) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
