// =============================================================================
// mlh_recip_step.sv : one Newton-Raphson step of the reciprocal
// =============================================================================

module mlh_recip_step #(
    parameter int XN_W = 16,  // UQ1.(XN_W - 1)
    parameter int Y_IN_W = 10,  // UQ0.Y_IN_W
    parameter int E_W = 18,  // UQ1.(E_W - 1), error and correction factor
    parameter int Y_OUT_W = 18,  // UQ(Y_OUT_INT).(Y_OUT_W - Y_OUT_INT)
    parameter int Y_OUT_INT = 0,
    parameter int SPLIT_W = 0,  // low factor bits of a split last product, 0 for none
    parameter int SIDE_W = 1,
    localparam int LATENCY = (SPLIT_W == 0) ? 3 : 4
) (
    input logic i_clk,
    input logic i_en,

    input logic [  XN_W-1:0] i_xn,
    input logic [Y_IN_W-1:0] i_y,
    input logic [SIDE_W-1:0] i_side,

    output logic [   XN_W-1:0] o_xn,
    output logic [Y_OUT_W-1:0] o_y,
    output logic [ SIDE_W-1:0] o_side
);

  localparam int XN_FRAC = XN_W - 1;
  localparam int E_FRAC = E_W - 1;
  localparam int PROD_W = XN_W + Y_IN_W;
  localparam int E_DROP = XN_FRAC + Y_IN_W - E_FRAC;
  localparam int Y_FULL_W = Y_IN_W + E_W;
  localparam int Y_TOP = Y_IN_W + E_FRAC - 1 + Y_OUT_INT;
  localparam logic [E_W:0] TWO = (E_W + 1)'(1) << E_W;

  // ---------------------------------------------------------------------------
  // Error term, e = xn x y_in
  // ---------------------------------------------------------------------------
  logic [PROD_W-1:0] e_full;
  logic [   E_W-1:0] e_r;
  logic [  XN_W-1:0] e_xn_r;
  logic [Y_IN_W-1:0] e_y_r;
  logic [SIDE_W-1:0] e_side_r;

  assign e_full = i_xn * i_y;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      e_r      <= e_full[PROD_W-1:E_DROP];
      e_xn_r   <= i_xn;
      e_y_r    <= i_y;
      e_side_r <= i_side;
    end
  end

  // ---------------------------------------------------------------------------
  // Correction factor, t = 2 - e
  // ---------------------------------------------------------------------------
  logic [   E_W-1:0] t_r;
  logic [  XN_W-1:0] t_xn_r;
  logic [Y_IN_W-1:0] t_y_r;
  logic [SIDE_W-1:0] t_side_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      t_r      <= E_W'(TWO - (E_W + 1)'(e_r));
      t_xn_r   <= e_xn_r;
      t_y_r    <= e_y_r;
      t_side_r <= e_side_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Product, y_in x t
  // ---------------------------------------------------------------------------
  logic [Y_FULL_W-1:0] y_full;
  logic [ Y_OUT_W-1:0] y_r;
  logic [    XN_W-1:0] y_xn_r;
  logic [  SIDE_W-1:0] y_side_r;

  if (SPLIT_W == 0) begin : g_whole
    assign y_full = t_y_r * t_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        y_r      <= y_full[Y_TOP-:Y_OUT_W];
        y_xn_r   <= t_xn_r;
        y_side_r <= t_side_r;
      end
    end
  end else begin : g_split
    // Two partial products in one stage and their sum in the next, because
    // the whole product does not fit in one cycle.
    logic [    Y_IN_W+SPLIT_W-1:0] low_r;
    logic [Y_IN_W+E_W-SPLIT_W-1:0] high_r;
    logic [              XN_W-1:0] part_xn_r;
    logic [            SIDE_W-1:0] part_side_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        low_r       <= t_y_r * t_r[SPLIT_W-1:0];
        high_r      <= t_y_r * t_r[E_W-1:SPLIT_W];
        part_xn_r   <= t_xn_r;
        part_side_r <= t_side_r;
      end
    end

    assign y_full = Y_FULL_W'(low_r) + {high_r, SPLIT_W'(0)};

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        y_r      <= y_full[Y_TOP-:Y_OUT_W];
        y_xn_r   <= part_xn_r;
        y_side_r <= part_side_r;
      end
    end
  end

  assign o_xn   = y_xn_r;
  assign o_y    = y_r;
  assign o_side = y_side_r;

  // product bits below the kept fields
  logic product_unused;

  assign product_unused = ^{e_full, y_full};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (E_DROP >= 0 && Y_TOP < Y_FULL_W && Y_TOP + 1 >= Y_OUT_W && LATENCY >= 3)
    else $fatal(1, "reciprocal step formats do not fit");
  end
`endif

endmodule
