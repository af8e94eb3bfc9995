// =============================================================================
// tb_regs_tests.svh : test sequences of the register block testbench
// =============================================================================

// ---------------------------------------------------------------------------
// Global settings and interrupt enable model
// ---------------------------------------------------------------------------
localparam logic [11:0] GLB_ADDR[4] = '{A_LINK, A_ROWS, A_DMA, A_COINC};
localparam logic [31:0] GLB_MASK[4] = '{32'h00FFFF01, 32'h0000FFFF, 32'hFFFFFFF0, 32'h000003FF};
localparam logic [31:0] GLB_RST[4] = '{32'h00200800, 32'h00000000, 32'h00000000, 32'h000001D8};

logic [31:0] glb_model[4] = GLB_RST;
logic [31:0] ien_model = '0;

function automatic logic [31:0] merge(input logic [31:0] old_word, input logic [31:0] new_word,
                                      input logic [3:0] strb);
  logic [31:0] word;
  for (int b = 0; b < 4; b++) word[8*b+:8] = strb[b] ? new_word[8*b+:8] : old_word[8*b+:8];
  return word;
endfunction

// GLB_COINC takes a write only if the hold it leaves lies from the minimum to
// the build limit, counting the present value in the bytes not strobed
function automatic bit hold_accepts(input logic [31:0] value, input logic [3:0] strb);
  logic [31:0] held;
  held = merge(glb_model[3], value, strb) & GLB_MASK[3];
  return held >= HOLD_MIN && held <= HOLD_MAX;
endfunction

task automatic check_glb_port();
  check(
      glb_cfg.prbs_mode == glb_model[0][0] &&
          glb_cfg.link_err_limit == glb_model[0][15:8] &&
          glb_cfg.link_recover == glb_model[0][23:16] &&
          glb_cfg.row_count == glb_model[1][15:0] &&
          glb_cfg.dma_base == glb_model[2] &&
          glb_cfg.coinc_hold == run_hold_model,
      "global settings port differs from the model");
endtask

// Every readable register and table entry against the model
task automatic compare_all(input string what);
  for (int i = 0; i < NROW; i++) rd_expect(A_ROW + 12'(4 * i), sh_row[i], {what, " row"});
  for (int i = 0; i < 4; i++) rd_expect(GLB_ADDR[i], glb_model[i], {what, " global"});
  rd_expect(A_IEN, ien_model, {what, " irq enable"});
  for (int i = 0; i < WALK_ENTRIES; i++)
    rd_expect(A_WALK + 12'(4 * i), 32'(sh_walk[i]), {what, " walk"});
  for (int i = 0; i < NP; i++) rd_expect(A_CAL + 12'(4 * i), 32'(sh_cal[i]), {what, " cal"});
  check_glb_port();
endtask

// ---------------------------------------------------------------------------
// APB protocol
// ---------------------------------------------------------------------------
task automatic test_apb();
  logic [31:0] data;
  logic [31:0] value;
  logic [11:0] bad   [$];
  logic [11:0] ro    [$];
  logic [ 3:0] strb;
  bit          err;
  int          kind;
  int          idx;

  // setup phase in the first cycle after reset
  @(negedge clk);
  rst_n = 1'b0;
  cycles(3);
  model_reset();
  rst_n   = 1'b1;
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = 1'b0;
  paddr   = A_ID;
  @(negedge clk);
  penable = 1'b1;
  check(!pready, "PREADY without a wait state after reset");
  @(negedge clk);
  check(pready && !pslverr && prdata == 32'h4D4C4801, "first read after reset");
  apb_idle();

  // setup phase in the last reset cycle, access phase in the first one after
  @(negedge clk);
  rst_n = 1'b0;
  cycles(3);
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = 1'b1;
  paddr   = A_ROWS;
  pwdata  = 32'h0000_1234;
  pstrb   = 4'hF;
  @(negedge clk);
  model_reset();
  rst_n   = 1'b1;
  penable = 1'b1;
  check(!pready, "PREADY in the first access cycle after reset");
  @(negedge clk);
  check(pready && !pslverr, "write with setup in reset not completed");
  apb_idle();
  glb_model[1] = 32'h1234;
  rd_expect(A_ROWS, 32'h1234, "write with setup in reset");

  // access phase held through reset
  @(negedge clk);
  rst_n   = 1'b0;
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = 1'b0;
  paddr   = A_BUILD;
  @(negedge clk);
  penable = 1'b1;
  cycles(6);
  model_reset();
  glb_model = GLB_RST;
  ien_model = '0;
  rst_n     = 1'b1;
  @(negedge clk);
  check(pready && prdata == ((NE << 12) | (NPORT << 8) | NP | (96 << 16)),
        "transfer held through reset");
  apb_idle();

  // reset in the first access cycle of a write
  @(negedge clk);
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = 1'b1;
  paddr   = A_ROWS;
  pwdata  = 32'h5555;
  pstrb   = 4'hF;
  @(negedge clk);
  penable = 1'b1;
  rst_n   = 1'b0;
  @(negedge clk);
  psel    = 1'b0;
  penable = 1'b0;
  cycles(3);
  rst_n = 1'b1;
  rd_expect(A_ROWS, 32'h0, "write cut by reset in its first access cycle");

  // reset at the completing edge of a write
  @(negedge clk);
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = 1'b1;
  paddr   = A_ROWS;
  pwdata  = 32'h6666;
  pstrb   = 4'hF;
  @(negedge clk);
  penable = 1'b1;
  @(negedge clk);
  check(pready, "no PREADY before the reset");
  rst_n = 1'b0;
  @(negedge clk);
  psel    = 1'b0;
  penable = 1'b0;
  cycles(2);
  rst_n = 1'b1;
  rd_expect(A_ROWS, 32'h0, "write cut by reset at its completing edge");

  // refused transfers have no effect
  bad = '{
      12'h030,
      12'h03C,
      12'h074,
      12'h078,
      12'h07C,
      12'h080,
      12'h0FC,
      12'h100,
      12'h3FC,
      12'h500,
      12'h5FC,
      12'h780,
      12'h7FC,
      12'hA00,
      12'hC00,
      12'hFFC,
      12'h041,
      12'h042,
      12'h043,
      12'h001,
      12'h402,
      12'h601,
      12'h803,
      12'h019,
      12'h00A
  };
  if (NP < 128) begin
    bad.push_back(A_CAL + 12'(4 * NP));
    bad.push_back(12'h9FC);
  end
  foreach (bad[i]) begin
    rd(bad[i], data, err);
    check(err && data == 0, $sformatf("read of %h not refused", bad[i]));
    wr(bad[i], 32'hFFFF_FFFF, 4'hF, err);
    check(err, $sformatf("write of %h not refused", bad[i]));
  end
  ro = '{A_ID, A_BUILD, A_STATUS, A_RULES, A_CROW, A_STATS, A_STATS + 12'(4 * 95)};
  foreach (ro[i]) begin
    rd(ro[i], value, err);
    wr(ro[i], ~value, 4'hF, err);
    check(err, $sformatf("write of read-only %h not refused", ro[i]));
    rd(ro[i], data, err);
    check(!err && data == value, $sformatf("read-only %h changed", ro[i]));
  end
  check(run_start == 0 && stats_clear == 0, "misaligned CTRL write acted");
  compare_all("after refused transfers");

  // byte strobes
  for (int s = 0; s < 16; s++) begin
    strb  = 4'(s);
    value = $urandom;
    wr(A_ROW + 12'(4 * R_TIMING), value, strb, err);
    check(!err, "strobed row write refused");
    sh_row[R_TIMING] = merge(sh_row[R_TIMING], value, strb) & ROW_MASK[R_TIMING];
    rd_expect(A_ROW + 12'(4 * R_TIMING), sh_row[R_TIMING], $sformatf("strobe %h row", strb));
    value = $urandom;
    wr(A_DMA, value, strb, err);
    glb_model[2] = merge(glb_model[2], value, strb) & GLB_MASK[2];
    rd_expect(A_DMA, glb_model[2], $sformatf("strobe %h dma base", strb));
    check_glb_port();
    value = $urandom;
    wr(A_WALK + 12'(4 * 5), value, strb, err);
    sh_walk[5] = sext(merge(32'(sh_walk[5]), value, strb), 16);
    rd_expect(A_WALK + 12'(4 * 5), 32'(sh_walk[5]), $sformatf("strobe %h walk", strb));
    value = $urandom;
    wr(A_CAL + 12'(4 * 3), value, strb, err);
    sh_cal[3] = sext(merge(32'(sh_cal[3]), value, strb), 12);
    rd_expect(A_CAL + 12'(4 * 3), 32'(sh_cal[3]), $sformatf("strobe %h cal", strb));
    value = $urandom;
    wr(A_IEN, value, strb, err);
    ien_model = merge(ien_model, value, strb) & 32'hFF;
    rd_expect(A_IEN, ien_model, $sformatf("strobe %h irq enable", strb));
  end
  wr(A_IEN, 32'h0, 4'hF, err);
  ien_model = '0;

  // back-to-back random traffic
  for (int n = 0; n < 400; n++) begin
    kind  = $urandom_range(0, 6);
    value = $urandom;
    strb  = 4'($urandom);
    case (kind)
      0: begin
        idx = $urandom_range(0, NROW - 1);
        apb_xfer(1'b1, A_ROW + 12'(4 * idx), value, strb, data, err);
        check(!err, "b2b row write refused");
        sh_row[idx] = merge(sh_row[idx], value, strb) & ROW_MASK[idx];
      end
      1: begin
        idx = $urandom_range(0, NROW - 1);
        apb_xfer(1'b0, A_ROW + 12'(4 * idx), 0, 0, data, err);
        check(!err && data == sh_row[idx], $sformatf(
              "b2b row %0d read %h, model %h", idx, data, sh_row[idx]));
      end
      2: begin
        idx = $urandom_range(0, WALK_ENTRIES - 1);
        apb_xfer(1'b1, A_WALK + 12'(4 * idx), value, strb, data, err);
        sh_walk[idx] = sext(merge(32'(sh_walk[idx]), value, strb), 16);
      end
      3: begin
        idx = $urandom_range(0, NP - 1);
        apb_xfer(1'b1, A_CAL + 12'(4 * idx), value, strb, data, err);
        sh_cal[idx] = sext(merge(32'(sh_cal[idx]), value, strb), 12);
      end
      4: begin
        idx = $urandom_range(0, NP - 1);
        apb_xfer(1'b0, A_CAL + 12'(4 * idx), 0, 0, data, err);
        check(!err && data == 32'(sh_cal[idx]), "b2b cal read");
      end
      5: begin
        idx = $urandom_range(0, 3);
        if (idx == 3 && $urandom_range(0, 1)) value[9:0] = 10'($urandom_range(440, 500));
        apb_xfer(1'b1, GLB_ADDR[idx], value, strb, data, err);
        if (idx == 3 && !hold_accepts(value, strb)) begin
          check(err, $sformatf("b2b GLB_COINC write %h strobe %h not refused", value, strb));
        end else begin
          check(!err, $sformatf("b2b global write %h refused", GLB_ADDR[idx]));
          glb_model[idx] = merge(glb_model[idx], value, strb) & GLB_MASK[idx];
          if (idx == 3) hold_model = glb_model[3];
        end
      end
      default: begin
        apb_xfer(1'b0, 12'h030 + 12'(4 * $urandom_range(0, 3)), 0, 0, data, err);
        check(err && data == 0, "b2b unmapped read not refused");
      end
    endcase
  end
  apb_idle();
  compare_all("after back-to-back traffic");
endtask

// ---------------------------------------------------------------------------
// Reset values and access types
// ---------------------------------------------------------------------------
typedef enum {
  AC_RO,
  AC_RW,
  AC_HOLD,
  AC_W1P,
  AC_W1C
} access_e;

typedef struct {
  logic [11:0]     addr;
  access_e access;
  logic [31:0]     reset;
  logic [31:0]     mask;
} reg_row_t;

task automatic test_reset_values();
  reg_row_t        table_rows[$];
  logic     [31:0] data;
  logic     [31:0] build;
  bit              err;

  build = (NP == 128) ? 32'h00604880 : 32'h00602220;
  table_rows = '{
      '{A_ID, AC_RO, 32'h4D4C4801, 32'h0},
      '{A_BUILD, AC_RO, build, 32'h0},
      '{A_CTRL, AC_W1P, 32'h0, 32'h0},
      '{A_STATUS, AC_RO, 32'h0, 32'h0},
      '{A_RULES, AC_RO, 32'h0, 32'h0},
      '{A_CROW, AC_RO, 32'h0, 32'h0},
      '{A_ISTAT, AC_W1C, 32'h0, 32'h0},
      '{A_IEN, AC_RW, 32'h0, 32'h000000FF},
      '{A_LINK, AC_RW, 32'h00200800, 32'h00FFFF01},
      '{A_ROWS, AC_RW, 32'h0, 32'h0000FFFF},
      '{A_DMA, AC_RW, 32'h0, 32'hFFFFFFF0},
      '{A_COINC, AC_HOLD, 32'h1D8, 32'h000003FF}
  };
  for (int i = 0; i < NROW; i++) begin
    table_rows.push_back('{A_ROW + 12'(4 * i), AC_RW, row_reset(i), ROW_MASK[i]});
  end
  check(row_reset(R_FINE) == ((NP == 128) ? 32'h00404120 : 32'h00402120), "ROW_FINE reset");

  foreach (table_rows[i]) begin
    rd_expect(table_rows[i].addr, table_rows[i].reset, "reset value");
    case (table_rows[i].access)
      AC_RO: begin
        wr(table_rows[i].addr, 32'hFFFF_FFFF, 4'hF, err);
        check(err, $sformatf("read-only %h write not refused", table_rows[i].addr));
        rd_expect(table_rows[i].addr, table_rows[i].reset, "read-only after write");
      end
      AC_RW: begin
        wr_ok(table_rows[i].addr, 32'hFFFF_FFFF);
        rd_expect(table_rows[i].addr, table_rows[i].mask, "read-write ones");
        wr_ok(table_rows[i].addr, 32'h0);
        rd_expect(table_rows[i].addr, 32'h0, "read-write zeros");
        wr_ok(table_rows[i].addr, table_rows[i].reset);
        rd_expect(table_rows[i].addr, table_rows[i].reset, "read-write restored");
      end
      AC_HOLD: begin
        wr(table_rows[i].addr, 32'hFFFF_FFFF, 4'hF, err);
        check(err, "hold of ones not refused");
        wr(table_rows[i].addr, 32'h0, 4'hF, err);
        check(err, "hold of zeros not refused");
        rd_expect(table_rows[i].addr, table_rows[i].reset, "hold after refused writes");
        wr_ok(table_rows[i].addr, 32'hFFFF_FC00 | 32'(HOLD_MAX));
        rd_expect(table_rows[i].addr, 32'(HOLD_MAX), "hold limit with the upper bits set");
        wr_ok(table_rows[i].addr, 32'(HOLD_MIN));
        rd_expect(table_rows[i].addr, 32'(HOLD_MIN), "hold minimum");
        wr_ok(table_rows[i].addr, table_rows[i].reset);
        rd_expect(table_rows[i].addr, table_rows[i].reset, "hold restored");
      end
      AC_W1P: begin
        wr_ok(table_rows[i].addr, 32'h0);
        rd_expect(table_rows[i].addr, 32'h0, "pulse register reads zero");
      end
      default: begin
        wr_ok(table_rows[i].addr, 32'hFFFF_FFFF);
        rd_expect(table_rows[i].addr, 32'h0, "clear of a clear status");
      end
    endcase
  end

  // tables, signed entries
  for (int i = 0; i < WALK_ENTRIES; i++) rd_expect(A_WALK + 12'(4 * i), 0, "walk reset");
  for (int i = 0; i < NP; i++) rd_expect(A_CAL + 12'(4 * i), 0, "cal reset");
  for (int i = 0; i < NUM_STATS; i++) rd_expect(A_STATS + 12'(4 * i), 0, "stats reset");
  wr_ok(A_WALK + 12'(4 * 63), 32'hFFFF_FFFF);
  rd_expect(A_WALK + 12'(4 * 63), 32'hFFFF_FFFF, "walk ones");
  wr_ok(A_WALK + 12'(4 * 63), 32'h0000_7FFF);
  rd_expect(A_WALK + 12'(4 * 63), 32'h0000_7FFF, "walk largest");
  wr_ok(A_WALK + 12'(4 * 63), 32'h1234_8000);
  rd_expect(A_WALK + 12'(4 * 63), 32'hFFFF_8000, "walk smallest");
  wr_ok(A_CAL + 12'(4 * (NP - 1)), 32'h0000_07FF);
  rd_expect(A_CAL + 12'(4 * (NP - 1)), 32'h0000_07FF, "cal largest");
  wr_ok(A_CAL + 12'(4 * (NP - 1)), 32'hABCD_F800);
  rd_expect(A_CAL + 12'(4 * (NP - 1)), 32'hFFFF_F800, "cal smallest");
  sh_walk[63]  = -32768;
  sh_cal[NP-1] = -2048;

  // active sets and global settings come out of reset with the defaults
  check(
      row_cfg[0].coarse_bins == 256 && row_cfg[0].coarse_width == 1 &&
          row_cfg[1].fine_bins == 32 && row_cfg[1].num_windows == NE &&
          row_cfg[0].shot_period == 1800 && row_cfg[1].taps[1] == 2,
      "default active set");
  check_glb_port();
  check(irq == 0 && run_start == 0 && run_stop == 0 && stats_clear == 0, "outputs after reset");
endtask

// ---------------------------------------------------------------------------
// Commit rules at their boundaries
// ---------------------------------------------------------------------------
logic [31:0] base_row[NROW];

// Shadow back to the base set, writing only what differs
task automatic to_base();
  for (int i = 0; i < NROW; i++) if (sh_row[i] != base_row[i]) row_write(i, base_row[i]);
  for (int i = 0; i < NP; i++) if (sh_cal[i] != 0) cal_write(i, 0);
endtask

// One commit, refused or taken at a row start, with its interrupt
task automatic try_commit(input string name, input bit expect_refused, input int expect_bit);
  bit err;
  logic [NRULES-1:0] rules;
  logic [31:0] data;
  rules = model_rules();
  check(rules != 0 == expect_refused, $sformatf(
        "%s: model rules %b disagree with the case", name, rules));
  if (expect_bit >= 0)
    check(rules[expect_bit] == expect_refused, $sformatf(
          "%s: rule %0d not as expected", name, expect_bit));
  commit_request(err);
  commit_result();
  rd(A_ISTAT, data, err);
  check(data[2] == expect_refused, $sformatf("%s: refused interrupt %0d", name, data[2]));
  if (!expect_refused) begin
    row_go(loads % 2, 16'(100 + loads));
    rd(A_ISTAT, data, err);
    check(data[3], $sformatf("%s: no commit done interrupt", name));
    rd_expect(A_CROW, 32'(cm_row), {name, ": commit row"});
  end
  for (int i = 0; i < NROW; i++) rd_expect(A_ROW + 12'(4 * i), sh_row[i], {name, ": shadow"});
  wr_ok(A_ISTAT, 32'hC);
endtask

task automatic sweep(input string name, input int idx, input int lsb, input int width,
                     input int values[$], input bit refused[$], input int rule);
  foreach (values[i]) begin
    to_base();
    row_field(idx, lsb, width, values[i]);
    try_commit($sformatf("%s = %0d", name, values[i]), refused[i], rule);
  end
endtask

task automatic test_rules();
  logic [31:0] data;
  bit err;
  int done;
  int cal_pos[3];

  cal_pos = '{0, NP - 1, $urandom_range(1, NP - 2)};

  // base set: reset values with 1 ns coarse bins
  base_row = sh_row;
  base_row[R_COARSE][13:12] = 2'd0;
  to_base();

  // check time and the writes refused while checking and pending
  commit_request(err);
  check(!err, "base commit refused");
  done = cm_done_cyc;
  while (cyc < done - 3) @(negedge clk);
  rd(A_STATUS, data, err);
  check(last_a1 == done - 1 && data[1] && !data[2], "not checking in the last check cycle");
  rd(A_STATUS, data, err);
  check(!data[1] && data[2] && !data[3], "base commit not pending");
  row_write(R_DUMP, 32'h3);
  walk_write(1, 5);
  cal_write(1, 5);
  commit_request(err);
  check(err, "commit request while pending not refused");
  wr(A_CTRL, 32'h1, 4'h1, err);
  check(!err && run_start, "run start while pending");
  cycles(300);
  rd(A_STATUS, data, err);
  check(data[2], "pending lost without a row start");
  row_go(1'b0, 16'd7);
  rd_expect(A_CROW, 32'd7, "commit row");
  wr_ok(A_ISTAT, 32'hFF);
  loads = 1;

  // a commit during a check is refused too
  commit_request(err);
  cycles(5);
  row_write(R_COARSE, base_row[R_COARSE]);
  commit_request(err);
  check(err, "commit request while checking not refused");
  commit_result();
  row_go(loads % 2, 16'(100 + loads));
  wr_ok(A_ISTAT, 32'hFF);

  sweep("coarse_bins", R_COARSE, 0, 10, '{127, 128, 129, 511, 512, 513}, '{1, 0, 0, 0, 0, 1},
        B_CBINS);
  sweep("coarse_dead_span", R_PILEUP, 16, 10, '{0, 127, 128, 129, 1023}, '{0, 0, 0, 1, 1}, B_DEAD);
  sweep("fine_bins", R_FINE, 0, 7, '{15, 16, 17, 63, 64, 65}, '{1, 0, 0, 0, 0, 1}, B_FBINS);
  sweep("coarse_shots", R_COARSE, 16, 11, '{15, 16, 17, 1023, 1024, 1025}, '{1, 0, 0, 0, 0, 1},
        B_CSHOTS);
  sweep("fine_shots", R_FINE, 16, 11, '{15, 16, 17, 1023, 1024, 1025}, '{1, 0, 0, 0, 0, 1},
        B_FSHOTS);
  sweep("num_windows", R_FINE, 12, 3, '{0, 1, 2, NE - 1, NE, NE + 1}, '{1, 0, 0, 0, 0, 1}, B_WIN);
  sweep("num_taps", R_PEAK, 0, 4, '{0, 1, 2, 7, 8, 9}, '{1, 0, 0, 0, 0, 1}, B_TAPS);
  sweep("coarse_spads", R_PILEUP, 0, 3, '{3, 4, 5, 7}, '{0, 0, 1, 1}, B_SPADS);
  sweep("fine_spads", R_PILEUP, 4, 3, '{3, 4, 5, 7}, '{0, 0, 1, 1}, B_SPADS);

  // range sum, 255 bins of 8 ns with 64 fine bins of 125 ps
  base_row[R_COARSE] = (32'd64 << 16) | (32'd3 << 12) | 32'd255;
  base_row[R_FINE]   = (32'd64 << 16) | (32'(NE) << 12) | (32'd1 << 8) | 32'd64;
  base_row[R_SHOT]   = 32'h0000_2000;
  base_row[R_REF]    = 32'h0000_0040;
  sweep("ref_limit", R_REF, 16, 15, '{127, 128, 129}, '{0, 0, 1}, B_RANGE);
  sweep("dither_mask", R_SHOT, 0, 8, '{127, 128, 129}, '{0, 0, 1}, B_RANGE);
  base_row[R_REF] = (32'd100 << 16) | 32'h40;
  foreach (cal_pos[k]) begin
    for (int v = 27; v <= 29; v++) begin
      to_base();
      cal_write(5, -2048);
      cal_write(cal_pos[(k+1)%3], v - 1);
      cal_write(cal_pos[k], v);
      try_commit($sformatf("calibration %0d at pixel %0d", v, cal_pos[k]), v == 29, B_RANGE);
    end
  end
  to_base();
  for (int i = 0; i < NP; i += 7) cal_write(i, -1 - i);
  row_field(R_COARSE, 0, 10, 256);
  row_field(R_REF, 16, 15, 0);
  try_commit("256 bins of 8 ns, negative calibration", 0, B_RANGE);
  cal_write(NP - 1, 1);
  try_commit("256 bins of 8 ns, one step of calibration", 1, B_RANGE);

  // range with the reset dither and reference limit
  base_row = sh_row;
  for (int i = 0; i < NROW; i++) base_row[i] = row_reset(i);
  base_row[R_FINE][6:0] = 7'd64;
  sweep("512 bins at 2 ns", R_COARSE, 0, 14, '{(1 << 12) | 512}, '{0}, B_RANGE);
  sweep("512 bins at 4 ns", R_COARSE, 0, 14, '{(2 << 12) | 512}, '{1}, B_RANGE);
  sweep("bins at 8 ns", R_COARSE, 0, 14, '{(3 << 12) | 246, (3 << 12) | 247, (3 << 12) | 255},
        '{0, 1, 1}, B_RANGE);

  // reference timeout against the period, retire time against the timeout
  base_row = sh_row;
  for (int i = 0; i < NROW; i++) base_row[i] = row_reset(i);
  base_row[R_TIMING] = (32'd4000 << 16) | 32'd1800;
  sweep("ref_timeout", R_REF, 0, 16, '{1799, 1800, 1801}, '{0, 1, 1}, B_REFTO);
  base_row[R_TIMING] = row_reset(R_TIMING);
  sweep("retire_time", R_TIMING, 16, 16, '{63, 64, 65}, '{1, 1, 0}, B_RETIRE);

  // fine window span against one coarse bin
  base_row[R_COARSE] = (32'd64 << 16) | (32'd2 << 12) | 32'd256;
  sweep("fine span at 4 ns", R_FINE, 0, 10, '{63, 64, (1 << 8) | 33}, '{1, 0, 0}, B_SPAN);
  base_row[R_COARSE] = (32'd64 << 16) | (32'd3 << 12) | 32'd200;
  sweep("64 fine bins of 62.5 ps at 8 ns", R_FINE, 0, 10, '{64, (1 << 8) | 64}, '{1, 0}, B_SPAN);

  // several rules at once
  base_row[R_COARSE] = (32'd8 << 16) | (32'd3 << 12) | 32'd1023;
  to_base();
  try_commit("several rules", 1, -1);
  rd_expect(A_RULES, 32'((1 << B_CBINS) | (1 << B_CSHOTS) | (1 << B_RANGE) | (1 << B_SPAN)),
            "several rules bits");

  // a new request clears the refusal while it is checked
  commit_request(err);
  rd_expect(A_RULES, 32'h0, "rules while checking again");
  rd(A_STATUS, data, err);
  check(data[3:1] == 3'b001, "status while checking again");
  commit_result();
endtask

// ---------------------------------------------------------------------------
// One commit applies to every later row
// ---------------------------------------------------------------------------
task automatic new_set(input int seed);
  row_field(R_COARSE, 0, 10, 128 + seed);
  row_field(R_FINE, 8, 2, seed % 3);
  row_field(R_PEAK, 16, 16, 16'h0100 + seed);
  row_field(R_TAPS_HI, 0, 32, 32'h0102_0304 + seed);
  row_field(R_DUMP, 0, 2, seed % 4);
  for (int i = 0; i < WALK_ENTRIES; i += 5) walk_write(i, 100 * seed - i);
  for (int i = 0; i < NP; i += 3) cal_write(i, seed - i);
endtask

task automatic check_commit_status(input string what);
  logic [31:0] data;
  bit err;
  rd(A_STATUS, data, err);
  check(data[2] == model_pending(last_a1), {what, ": pending bit differs from the model"});
  rd_expect(A_CROW, 32'(cm_row), {what, ": commit row"});
endtask

task automatic test_rows();
  bit err;
  logic [31:0] data;
  row_cfg_t expect_cfg;
  int row;

  for (row = 0; row < 3; row++) row_go(row % 2, 16'(row));
  new_set(1);
  commit_request(err);
  commit_result();
  cycles(500);
  check(model_pending(cyc), "commit while idle not pending");
  expect_cfg = unpack(sh_row);
  for (row = 3; row < 8; row++) begin
    row_go(row % 2, 16'(row));
    check(row_cfg[row%2] == expect_cfg, $sformatf("row %0d does not use the new set", row));
    rd_expect(A_STATUS, 32'(row) << 16, "status row number");
  end
  rd_expect(A_CROW, 32'd3, "commit row");
  check(loads == 1, "commit loaded more than once");

  // commit during rows, a row start every 120 cycles
  new_set(2);
  expect_cfg = unpack(sh_row);
  fork
    begin
      commit_request(err);
      commit_result();
    end
    begin
      for (int n = 0; n < 6; n++) begin
        cycles(120);
        row_go(row % 2, 16'(row));
        row++;
      end
    end
  join
  check(row_cfg[0] == expect_cfg && row_cfg[1] == expect_cfg, "second commit not in both sets");
  check_commit_status("second commit");
  check(loads == 2, "second commit not loaded once");

  // row start in the last check cycle copies, in the first pending cycle loads
  new_set(3);
  expect_cfg = unpack(sh_row);
  commit_request(err);
  while (cyc < cm_done_cyc - 2) @(negedge clk);
  row_go(row % 2, 16'(row));
  check(row_cfg[row%2] != expect_cfg, "row start in the last check cycle took the commit");
  row++;
  check(model_pending(cyc), "commit not pending after the check");
  row_go(row % 2, 16'(row));
  check(row_cfg[row%2] == expect_cfg, "row start in the first pending cycle missed the commit");
  row++;
  check_commit_status("third commit");
  for (int n = 0; n < 4; n++) begin
    row_go(row % 2, 16'(row));
    check(row_cfg[row%2] == expect_cfg, $sformatf("row %0d lost the commit", row));
    row++;
  end

  // commits taken at rows of each parity
  for (int n = 0; n < 4; n++) begin
    new_set(5 + n);
    commit_request(err);
    commit_result();
    for (int k = 0; k < 2; k++) begin
      row_go(row % 2, 16'(row));
      row++;
      check_commit_status($sformatf("commit %0d, row %0d", 4 + n, row - 1));
    end
  end
  check(loads == 7, "commits not loaded once each");
  rd(A_STATUS, data, err);
  check(!data[1] && !data[2], "commit not idle after loading");
endtask

// ---------------------------------------------------------------------------
// Shadow update landing mid-row
// ---------------------------------------------------------------------------
task automatic test_midrow();
  bit err;
  row_cfg_t set_a;
  row_cfg_t set_b;
  logic [1:0][NP-1:0][CAL_W-1:0] cal_a;
  logic [1:0][WALK_ENTRIES-1:0][WALK_W-1:0] walk_a;

  // row 10 starts with set A
  new_set(4);
  commit_request(err);
  commit_result();
  row_go(1'b0, 16'd10);
  set_a  = row_cfg[0];
  cal_a  = cal;
  walk_a = walk;

  // mid-row: calibration, fine width, walk table and template, then commit
  cycles(200);
  for (int i = 0; i < NP; i++) cal_write(i, 300 - 3 * i);
  row_field(R_FINE, 8, 2, 3);
  row_field(R_FINE, 0, 7, 16);
  for (int i = 0; i < WALK_ENTRIES; i++) walk_write(i, -7 * i);
  row_field(R_TAPS_LO, 0, 32, 32'h0A0B_0C0D);
  row_field(R_PEAK, 0, 4, 8);
  commit_request(err);
  commit_result();
  set_b = unpack(sh_row);
  cycles(400);
  check(row_cfg[0] == set_a && cal[0] == cal_a[0] && walk[0] == walk_a[0],
        "row in flight saw the mid-row update");

  // row 11 takes set B, row 10 keeps set A until row 12 starts
  row_go(1'b1, 16'd11);
  check(row_cfg[1] == set_b && row_cfg[0] == set_a && cal[0] == cal_a[0],
        "row 11 set or row 10 set wrong");
  cycles(300);
  check(row_cfg[0] == set_a, "row 10 set changed during row 11");
  row_go(1'b0, 16'd12);
  check(row_cfg[0] == set_b, "row 12 does not use set B");
  row_go(1'b1, 16'd13);

  // shadow write and row start at one edge, no commit pending
  fork
    row_write(R_AMBIENT, 32'h155);
    begin
      @(negedge clk iff (psel && penable && pready));
      row_start = 1'b1;
      row_parity = 1'b0;
      row_number = 16'd14;
      act_row[0] = act_row[latest_parity];
      act_walk[0] = act_walk[latest_parity];
      act_cal[0] = act_cal[latest_parity];
      latest_parity = 0;
      @(negedge clk);
      row_start = 1'b0;
    end
  join
  check(row_cfg[0].ambient_min_bins != 10'h155, "shadow write reached the active set");
  cycles(10);
endtask

// ---------------------------------------------------------------------------
// Interrupts
// ---------------------------------------------------------------------------
task automatic pulse_irq(input int bit_index);
  @(negedge clk);
  irq_pulse[bit_index] = 1'b1;
  @(negedge clk);
  irq_pulse[bit_index] = 1'b0;
endtask

task automatic test_irq();
  bit err;
  logic [31:0] data;
  logic [31:0] expect_status;

  // the commit and port-down sources are raised by their own events below
  for (int b = 0; b < NUM_IRQ; b++) begin
    if (b inside {IRQ_COMMIT_REFUSED, IRQ_COMMIT_DONE, IRQ_PORT_DOWN}) continue;
    pulse_irq(b);
    check(irq == 0, "interrupt while disabled");
    rd_expect(A_ISTAT, 32'(1 << b), "status of one source");
    wr_ok(A_IEN, 32'(1 << b));
    @(negedge clk);
    check(irq == 1, $sformatf("enabled bit %0d gives no interrupt", b));
    wr_ok(A_IEN, 32'((1 << b) ^ 32'hFF));
    @(negedge clk);
    check(irq == 0, $sformatf("masked bit %0d still interrupts", b));
    wr(A_ISTAT, 32'hFF, 4'h0, err);
    rd_expect(A_ISTAT, 32'(1 << b), "clear without strobe");
    wr_ok(A_ISTAT, 32'((1 << b) ^ 32'hFF));
    rd_expect(A_ISTAT, 32'(1 << b), "clear of other bits");
    wr_ok(A_IEN, 32'hFF);
    wr_ok(A_ISTAT, 32'(1 << b));
    @(negedge clk);
    check(irq == 0, $sformatf("bit %0d not cleared", b));
    rd_expect(A_ISTAT, 0, "status after clear");
    wr_ok(A_IEN, 32'h0);
  end

  // timing: status and interrupt in the cycle after the event
  wr_ok(A_IEN, 32'hFF);
  @(negedge clk);
  irq_pulse[6] = 1'b1;
  check(irq == 0, "interrupt before the event");
  @(negedge clk);
  irq_pulse[6] = 1'b0;
  check(irq == 1, "interrupt not in the cycle after the event");
  wr_ok(A_ISTAT, 32'h40);

  // event and clear at one edge, the bit stays set
  fork
    wr_ok(A_ISTAT, 32'h01);
    begin
      @(negedge clk iff (psel && penable && pready));
      irq_pulse[0] = 1'b1;
      @(negedge clk);
      irq_pulse[0] = 1'b0;
    end
  join
  rd_expect(A_ISTAT, 32'h01, "event and clear at one edge");
  wr_ok(A_ISTAT, 32'h01);

  // port-down edges
  expect_status = 0;
  @(negedge clk);
  port_down[0] = 1'b1;
  @(negedge clk);
  check(irq == 1, "port down gives no interrupt");
  rd_expect(A_ISTAT, 32'h10, "port down status");
  rd(A_STATUS, data, err);
  check(data[15:8] == 8'(port_down), "port-down status bits");
  wr_ok(A_ISTAT, 32'h10);
  cycles(20);
  rd_expect(A_ISTAT, 32'h0, "port held down set the status again");
  port_down[0] = 1'b0;
  cycles(5);
  rd_expect(A_ISTAT, 32'h0, "port up set the status");
  port_down[NPORT-1] = 1'b1;
  cycles(2);
  rd_expect(A_ISTAT, 32'h10, "second port down");
  wr_ok(A_ISTAT, 32'h10);
  port_down[0] = 1'b1;
  cycles(2);
  rd_expect(A_ISTAT, 32'h10, "port down while another is down");
  wr_ok(A_ISTAT, 32'h10);
  port_down = '0;

  // commit refused and commit done
  row_field(R_COARSE, 0, 10, 100);
  commit_request(err);
  while (cyc < cm_done_cyc - 1) @(negedge clk);
  check(irq == 0, "refused interrupt early");
  @(negedge clk);
  check(irq == 1, "refused interrupt late");
  commit_result();
  rd_expect(A_ISTAT, 32'h04, "refused status");
  wr_ok(A_ISTAT, 32'h04);
  row_field(R_COARSE, 0, 10, 300);
  commit_request(err);
  commit_result();
  check(irq == 0, "done interrupt before the row start");
  row_go(1'b0, 16'd0);
  check(irq == 1, "no done interrupt after the row start");
  rd_expect(A_ISTAT, 32'h08, "done status");
  wr_ok(A_ISTAT, 32'h08);
  check(irq == 0, "interrupt after clearing");
endtask

// ---------------------------------------------------------------------------
// Statistics and control pulses
// ---------------------------------------------------------------------------
int pulse_cycles[3][$];

always @(negedge clk) begin
  if (run_start) pulse_cycles[0].push_back(cyc);
  if (run_stop) pulse_cycles[1].push_back(cyc);
  if (stats_clear) pulse_cycles[2].push_back(cyc);
end

task automatic test_stats();
  logic [31:0] data;
  logic [31:0] values[NUM_STATS];
  bit err;

  for (int s = 0; s < NUM_STATS; s++) begin
    values[s] = $urandom;
    stats[s]  = values[s];
  end
  for (int s = 0; s < NUM_STATS; s++) begin
    rd_expect(A_STATS + 12'(4 * s), stat_driven(s) ? values[s] : 32'h0, "statistic");
  end
  for (int s = NUM_STATS; s < 128; s++) begin
    rd(A_STATS + 12'(4 * s), data, err);
    check(err && data == 0, "read past the statistics not refused");
  end
  wr(A_STATS + 12'(4 * STAT_SHOTS), 32'h0, 4'hF, err);
  check(err, "statistics write not refused");

  // value of the first access cycle
  fork
    begin
      for (int n = 0; n < 400; n++) begin
        @(negedge clk);
        stats[STAT_BINNED] = cyc * 7919;
      end
    end
    begin
      for (int n = 0; n < 50; n++) begin
        rd(A_STATS + 12'(4 * STAT_BINNED), data, err);
        check(data == last_a1 * 7919, "statistic not taken in the first access cycle");
      end
    end
  join

  // control pulses
  foreach (pulse_cycles[i]) pulse_cycles[i].delete();
  wr_ok(A_CTRL, 32'h1);
  cycles(2);
  check(pulse_cycles[0].size() == 1 && pulse_cycles[0][0] == last_done + 1, "run start pulse");
  wr_ok(A_CTRL, 32'h2);
  cycles(2);
  check(pulse_cycles[1].size() == 1 && pulse_cycles[1][0] == last_done + 1, "run stop pulse");
  wr_ok(A_CTRL, 32'h8);
  cycles(2);
  check(pulse_cycles[2].size() == 1 && pulse_cycles[2][0] == last_done + 1, "stats clear pulse");
  wr_ok(A_CTRL, 32'hB);
  cycles(2);
  check(
      pulse_cycles[0].size() == 2 && pulse_cycles[1].size() == 2 &&
          pulse_cycles[2].size() == 2 && pulse_cycles[2][1] == last_done + 1,
      "three pulses");
  wr(A_CTRL, 32'hF, 4'hE, err);
  cycles(3);
  check(!err && pulse_cycles[0].size() == 2 && pulse_cycles[2].size() == 2 && !model_pending(cyc),
        "pulses without the byte strobe");
  rd(A_STATUS, data, err);
  check(data[2:1] == 0, "commit without the byte strobe");

  // status inputs
  run_busy  = 1'b1;
  port_down = NPORT'(2);
  row_go(1'b1, 16'hBEEF);
  rd_expect(A_STATUS, 32'hBEEF_0201, "status inputs");
  run_busy  = 1'b0;
  port_down = '0;
endtask

// ---------------------------------------------------------------------------
// Interleave bit, status and pass wait statistic
// ---------------------------------------------------------------------------
int interleave_cycles[$];

always @(negedge clk) begin
  if (run_interleave) interleave_cycles.push_back(cyc);
end

task automatic ctrl_pulses(input logic [31:0] value, input logic [3:0] strb, input bit expect_start,
                           input bit expect_interleave, input string what);
  bit err;
  foreach (pulse_cycles[i]) pulse_cycles[i].delete();
  interleave_cycles.delete();
  wr(A_CTRL, value, strb, err);
  cycles(3);
  check(!err, {what, ": CTRL write refused"});
  check(
      pulse_cycles[0].size() == int'(expect_start)
        && (!expect_start || pulse_cycles[0][0] == last_done + 1),
      {what, ": run start pulse"});
  check(
      interleave_cycles.size() == int'(expect_interleave)
        && (!expect_interleave || interleave_cycles[0] == last_done + 1),
      {what, ": interleave pulse"});
endtask

task automatic test_interleave();
  logic [31:0] data;
  logic [31:0] value;
  bit err;

  // CTRL.INTERLEAVE acts only with RUN_START
  ctrl_pulses(32'h11, 4'hF, 1, 1, "start interleaved");
  ctrl_pulses(32'h10, 4'hF, 0, 0, "interleave alone");
  ctrl_pulses(32'h01, 4'hF, 1, 0, "start not interleaved");
  ctrl_pulses(32'h13, 4'hF, 1, 1, "start, stop and interleave");
  ctrl_pulses(32'h1B, 4'h1, 1, 1, "interleave with the low strobe");
  ctrl_pulses(32'h11, 4'hE, 0, 0, "interleave without the low strobe");
  ctrl_pulses(32'hFFFF_FFEA, 4'hF, 0, 0, "every bit but start, commit and interleave");
  rd_expect(A_CTRL, 32'h0, "CTRL reads zero");

  // STATUS.RUN_INTERLEAVED follows its input
  run_interleaved = 1'b1;
  rd(A_STATUS, data, err);
  check(!err && data[4], "run interleaved status bit");
  value = data;
  run_interleaved = 1'b0;
  rd(A_STATUS, data, err);
  check(!err && !data[4] && (data == (value & ~32'h10)), "run interleaved status bit clear");
  run_busy        = 1'b1;
  run_interleaved = 1'b1;
  port_down       = NPORT'(1);
  row_go(1'b0, 16'h1234);
  rd_expect(A_STATUS, 32'h1234_0111, "status with interleaving");
  run_busy        = 1'b0;
  run_interleaved = 1'b0;
  port_down       = '0;

  // slot 78 and the empty slots above it
  for (int n = 0; n < 4; n++) begin
    value                 = $urandom;
    stats[STAT_PASS_WAIT] = value;
    rd_expect(A_STATS + 12'(4 * STAT_PASS_WAIT), value, "pass wait statistic");
  end
  for (int s = STAT_GHOSTS + 1; s < 96; s++) begin
    stats[s] = 32'hFFFF_FFFF;
    rd_expect(A_STATS + 12'(4 * s), 32'h0, $sformatf("empty statistics slot %0d", s));
    wr(A_STATS + 12'(4 * s), 32'h0, 4'hF, err);
    check(err, $sformatf("write of statistics slot %0d not refused", s));
  end
  wr(A_STATS + 12'(4 * STAT_PASS_WAIT), 32'h0, 4'hF, err);
  check(err, "write of the pass wait statistic not refused");
endtask

// ---------------------------------------------------------------------------
// Coincidence settings, hold taken at run start, commit rule 13, slot 79
// ---------------------------------------------------------------------------
int hold_changes[$];
logic [9:0] hold_seen = 10'd472;

always @(negedge clk) begin
  if (rst_n && glb_cfg.coinc_hold !== hold_seen) begin
    hold_changes.push_back(cyc);
    hold_seen = glb_cfg.coinc_hold;
  end
end

// A GLB_COINC write, refused or taken as the hold range gives
task automatic hold_write(input logic [31:0] value, input logic [3:0] strb = 4'hF);
  bit err;
  bit accept;
  accept = hold_accepts(value, strb);
  wr(A_COINC, value, strb, err);
  check(err == !accept, $sformatf(
        "GLB_COINC write %h strobe %h: PSLVERR %0d, expected %0d", value, strb, err, !accept));
  if (accept) begin
    glb_model[3] = merge(glb_model[3], value, strb) & GLB_MASK[3];
    hold_model   = glb_model[3];
  end
  rd_expect(A_COINC, glb_model[3], $sformatf("GLB_COINC after writing %h strobe %h", value, strb));
  check_glb_port();
endtask

// A write whose outcome the case states, checked against the range rule too
task automatic hold_case(input logic [31:0] value, input logic [3:0] strb, input bit refused);
  check(hold_accepts(value, strb) == !refused, $sformatf(
        "GLB_COINC %h strobe %h: range rule disagrees with the case", value, strb));
  hold_write(value, strb);
endtask

// A CTRL write, with the hold taken when its start pulse finds the sequencer
// idle. RUN_BUSY is given for the completing cycle and for the pulse cycle.
task automatic hold_start_busy(input logic [31:0] value, input logic [3:0] strb,
                               input bit busy_done, input bit busy_pulse, input string what);
  logic [31:0] unused;
  bit err;
  bit taken;
  run_busy = busy_done;
  hold_changes.delete();
  apb_xfer(1'b1, A_CTRL, value, strb, unused, err);
  run_busy = busy_done;
  @(negedge clk);
  run_busy = busy_pulse;
  psel     = 1'b0;
  penable  = 1'b0;
  cycles(3);
  check(!err, {what, ": CTRL write refused"});
  taken = value[0] && strb[0] && !busy_pulse;
  if (taken && run_hold_model != hold_model[9:0]) begin
    check(hold_changes.size() == 1 && hold_changes[0] == last_done + 2, {
          what, ": hold not taken at the edge that begins the run"});
  end else begin
    check(hold_changes.size() == 0, {what, ": hold changed"});
  end
  if (taken) run_hold_model = hold_model[9:0];
  check_glb_port();
  run_busy = 1'b0;
endtask

task automatic hold_start(input logic [31:0] value, input logic [3:0] strb, input bit busy,
                          input string what);
  hold_start_busy(value, strb, busy, busy, what);
endtask

task automatic test_coinc();
  logic [31:0] value;
  logic [31:0] data;
  bit err;
  int hold_cases[$];
  bit hold_refused[$];

  // register and the hold of the run
  rd_expect(A_COINC, 32'h1D8, "GLB_COINC reset");
  check(glb_cfg.coinc_hold == 10'd472, "hold of the run after reset");
  hold_case(32'hFFFF_F9D0, 4'hF, 0);
  rd_expect(A_COINC, 32'h1D0, "GLB_COINC written");
  hold_start(32'h1, 4'hF, 1'b1, "start while busy");
  hold_start(32'h1, 4'hE, 1'b0, "start without the low strobe");
  hold_start(32'h2, 4'hF, 1'b0, "stop");
  hold_start(32'h11, 4'hF, 1'b0, "interleaved start");
  hold_case(32'd464, 4'hF, 0);
  hold_start(32'h1, 4'h1, 1'b0, "start");
  hold_case(32'd480, 4'hF, 0);
  hold_start(32'h9, 4'hF, 1'b1, "start with statistics clear while busy");
  hold_start(32'h9, 4'hF, 1'b0, "start with statistics clear");

  // the run ends at the completing edge, so the pulse finds the sequencer idle
  hold_case(32'd470, 4'hF, 0);
  hold_start_busy(32'h1, 4'hF, 1'b1, 1'b0, "start as the run ends");
  hold_case(32'd471, 4'hF, 0);
  hold_start_busy(32'h1, 4'hF, 1'b0, 1'b1, "start as another start begins a run");

  // hold range, whole words
  hold_cases   = '{0, 100, 463, 464, 465, 472, 479, 480, 481, 511, 1023, 464, 480};
  hold_refused = '{1, 1, 1, 0, 0, 0, 0, 0, 1, 1, 1, 0, 0};
  foreach (hold_cases[i]) hold_case(32'(hold_cases[i]), 4'hF, hold_refused[i]);
  hold_case(32'h0000_05D8, 4'hF, 0);
  rd_expect(A_COINC, 32'h1D8, "bits above the hold ignored");
  hold_case(32'hFFFF_FE00, 4'hF, 1);
  hold_case(32'h0000_0000, 4'h0, 0);
  hold_case(32'h0000_0000, 4'hC, 0);
  rd_expect(A_COINC, 32'h1D8, "write without the hold bytes");

  // one byte strobe, merged with the present hold of 0x1D8
  hold_case(32'h0000_0000, 4'h1, 1);
  hold_case(32'hFFFF_FFE1, 4'h1, 1);
  hold_case(32'h0000_02E0, 4'h1, 0);
  rd_expect(A_COINC, 32'h1E0, "low byte alone");
  hold_case(32'h0000_0200, 4'h2, 1);
  hold_case(32'h0000_0000, 4'h2, 1);
  hold_case(32'h0000_FDD0, 4'h2, 0);
  rd_expect(A_COINC, 32'h1E0, "high byte alone");
  hold_case(32'h0000_01D0, 4'h1, 0);
  rd_expect(A_COINC, 32'h1D0, "low byte to the minimum");

  // a refused write, then an access in the first cycle after it
  hold_case(32'd472, 4'hF, 0);
  apb_xfer(1'b1, A_COINC, 32'd463, 4'hF, data, err);
  check(err, "GLB_COINC write of 463 not refused");
  apb_xfer(1'b0, A_COINC, '0, '0, data, err);
  check(!err && data == 32'd472, $sformatf("read after a refused write gave %h", data));
  apb_xfer(1'b1, A_COINC, 32'h0000_0300, 4'h2, data, err);
  check(err, "GLB_COINC high byte of 3 not refused");
  apb_xfer(1'b1, A_COINC, 32'h0000_00E0, 4'h1, data, err);
  check(!err, "GLB_COINC low byte after a refused write refused");
  apb_xfer(1'b0, A_COINC, '0, '0, data, err);
  check(!err && data == 32'd480, $sformatf("low byte after a refused write gave %h", data));
  apb_xfer(1'b1, A_COINC, 32'd1023, 4'hF, data, err);
  check(err, "GLB_COINC write of 1023 not refused");
  apb_xfer(1'b1, A_ROWS, 32'h0000_0123, 4'hF, data, err);
  check(!err, "GLB_ROWS write after a refused write refused");
  apb_idle();
  glb_model[1] = 32'h0000_0123;
  glb_model[3] = 32'd480;
  hold_model   = 32'd480;
  rd_expect(A_ROWS, 32'h0000_0123, "GLB_ROWS after a refused write");
  rd_expect(A_COINC, 32'd480, "GLB_COINC after the sequence");
  check_glb_port();

  // row fields go to the active set through a commit
  for (int i = 0; i < NROW; i++) base_row[i] = row_reset(i);
  base_row[R_PILEUP] = (32'd16 << 16) | (32'd8 << 8);
  to_base();
  row_write(R_COINC, 32'hFFFF_FFFF);
  rd_expect(A_ROW + 12'(4 * R_COINC), 32'h0001_FF31, "ROW_COINC ones");
  row_write(R_COINC, 32'h0001_A521);
  rd_expect(A_ROW + 12'(4 * R_COINC), 32'h0001_A521, "ROW_COINC written");
  try_commit("filtered row with a totals beat", 0, B_COINC);
  check(
      row_cfg[(loads - 1) % 2].coinc_en && row_cfg[(loads - 1) % 2].coinc_window == 8'hA5 &&
        row_cfg[(loads - 1) % 2].coinc_min == 2 && row_cfg[(loads - 1) % 2].totals_beat,
      "filter fields in the active set");

  // rule 13 on a filtered row, at both ends of the hold range
  base_row[R_COINC] = 32'h0000_1011;
  sweep("coinc_min", R_COINC, 4, 2, '{0, 1, 2, 3}, '{1, 0, 0, 1}, B_COINC);
  sweep("coarse_dead_span", R_PILEUP, 16, 10, '{0, 1, 128}, '{1, 0, 0}, B_COINC);
  sweep("fine_dead_span", R_PILEUP, 8, 7, '{0, 1, 127}, '{1, 0, 0}, B_COINC);
  sweep("coinc_window", R_COINC, 8, 8, '{0, 255}, '{0, 0}, B_COINC);
  hold_cases = '{464, 472, 480};
  foreach (hold_cases[i]) begin
    to_base();
    hold_case(32'(hold_cases[i]), 4'hF, 0);
    try_commit($sformatf("filtered row, hold %0d", hold_cases[i]), 0, B_COINC);
    row_field(R_COINC, 4, 2, 3);
    try_commit($sformatf("minimum 3, hold %0d", hold_cases[i]), 1, B_COINC);
    rd_expect(A_RULES, 32'(1 << B_COINC), "only rule 13");
  end

  // an illegal hold written after a filtered commit never reaches a run
  to_base();
  hold_case(32'd466, 4'hF, 0);
  commit_request(err);
  check(!err && cm_ok, "filtered commit refused");
  hold_case(32'd300, 4'hF, 1);
  commit_result();
  hold_case(32'd481, 4'hF, 1);
  hold_case(32'h0000_0000, 4'h1, 1);
  hold_case(32'h0000_0300, 4'h2, 1);
  row_go(loads % 2, 16'(100 + loads));
  check(row_cfg[(loads-1)%2].coinc_en, "filtered row not loaded");
  hold_case(32'd1023, 4'hF, 1);
  hold_case(32'd463, 4'hF, 1);
  hold_start(32'h1, 4'hF, 1'b0, "start after refused holds");
  check(glb_cfg.coinc_hold == 10'd466, $sformatf(
        "run took hold %0d, 466 expected", glb_cfg.coinc_hold));
  wr_ok(A_ISTAT, 32'hC);

  // a legal write during a run acts at the next run start only
  hold_case(32'd478, 4'hF, 0);
  check(glb_cfg.coinc_hold == 10'd466, "hold of the run changed by a write");
  hold_start(32'h1, 4'hF, 1'b0, "start with a new hold");
  check(glb_cfg.coinc_hold == 10'd478, "next run did not take the new hold");

  // unfiltered rows ignore the filter fields
  base_row[R_COINC]  = 32'h0001_0030;
  base_row[R_PILEUP] = 32'h0;
  to_base();
  try_commit("unfiltered row, minimum 3, dead spans 0", 0, B_COINC);
  row_field(R_COINC, 0, 1, 1);
  try_commit("the same row filtered", 1, B_COINC);
  rd_expect(A_RULES, 32'(1 << B_COINC), "only rule 13");
  hold_case(32'd472, 4'hF, 0);

  // slot 79
  for (int n = 0; n < 4; n++) begin
    value                     = $urandom;
    stats[STAT_COINC_REJECTS] = value;
    rd_expect(A_STATS + 12'(4 * STAT_COINC_REJECTS), value, "coincidence reject statistic");
  end
  stats[STAT_COINC_REJECTS] = 32'hFFFF_FFFF;
  rd_expect(A_STATS + 12'(4 * STAT_COINC_REJECTS), 32'hFFFF_FFFF, "saturated reject statistic");
endtask

// ---------------------------------------------------------------------------
// Ghost settings, commit rule 14, slot 80
// ---------------------------------------------------------------------------
localparam logic [11:0] A_GHOST = A_ROW + 12'(4 * R_GHOST);

task automatic ghost_check_active(input int parity, input logic [31:0] word, input string what);
  check(
      row_cfg[parity].ghost_en == word[0] && row_cfg[parity].ghost_tol == word[6:4] &&
        row_cfg[parity].ghost_span == word[11:8] && row_cfg[parity].ghost_ratio == word[19:12] &&
        row_cfg[parity].ghost_thresh == word[31:20],
      $sformatf("%s: ghost fields of active set %0d differ from %h", what, parity, word));
endtask

task automatic test_ghost();
  logic [31:0] value;
  logic [31:0] data;
  logic [ 3:0] strb;
  bit          err;
  int          spans [$];
  int          row;

  // reset word, fields and both active sets
  rd_expect(A_GHOST, 32'h4004_0210, "ROW_GHOST reset");
  for (int p = 0; p < 2; p++) begin
    check(
        !row_cfg[p].ghost_en && row_cfg[p].ghost_tol == 1 && row_cfg[p].ghost_span == 2 &&
          row_cfg[p].ghost_ratio == 64 && row_cfg[p].ghost_thresh == 1024,
        $sformatf("ghost fields of active set %0d after reset", p));
  end

  // write and read, the bits between the fields read zero
  row_write(R_GHOST, 32'hFFFF_FFFF);
  rd_expect(A_GHOST, 32'hFFFF_FF71, "ROW_GHOST ones");
  row_write(R_GHOST, 32'h0000_0000);
  rd_expect(A_GHOST, 32'h0000_0000, "ROW_GHOST zeros");
  row_write(R_GHOST, 32'hABC5_6731);
  rd_expect(A_GHOST, 32'hABC5_6731, "ROW_GHOST written");
  for (int n = 0; n < 8; n++) begin
    value = $urandom;
    row_write(R_GHOST, value);
    rd_expect(A_GHOST, value & 32'hFFFF_FF71, "ROW_GHOST random");
  end

  // byte strobes, one field or part of one in each byte
  for (int s = 0; s < 16; s++) begin
    strb  = 4'(s);
    value = $urandom;
    wr(A_GHOST, value, strb, err);
    check(!err, "strobed ROW_GHOST write refused");
    sh_row[R_GHOST] = merge(sh_row[R_GHOST], value, strb) & ROW_MASK[R_GHOST];
    rd_expect(A_GHOST, sh_row[R_GHOST], $sformatf("ROW_GHOST strobe %h", strb));
  end

  // neither the shadow write nor its read reaches the active sets
  for (int p = 0; p < 2; p++) ghost_check_active(p, 32'h4004_0210, "before any commit");

  // rule 14 at the edges of the span, with the enable set and clear
  for (int i = 0; i < NROW; i++) base_row[i] = row_reset(i);
  base_row[R_COARSE][13:12] = 2'd0;
  spans = '{0, 1, 8, 9, 15};
  foreach (spans[i]) begin
    bit bad;
    bad = (spans[i] == 0) || (spans[i] > 8);
    to_base();
    row_write(R_GHOST, 32'h7FF1_0001 | (32'(spans[i]) << 8));
    try_commit($sformatf("ghost row, span %0d", spans[i]), bad, B_GHOST);
    if (bad) rd_expect(A_RULES, 32'(1 << B_GHOST), "only rule 14");
    else ghost_check_active((loads - 1) % 2, sh_row[R_GHOST], "ghost row taken");
    to_base();
    row_write(R_GHOST, 32'h7FF1_0070 | (32'(spans[i]) << 8));
    try_commit($sformatf("row without ghosts, span %0d", spans[i]), 0, B_GHOST);
    ghost_check_active((loads - 1) % 2, sh_row[R_GHOST], "row without ghosts taken");
  end

  // rule 14 together with another rule
  to_base();
  row_write(R_GHOST, 32'h0000_0001);
  row_field(R_PEAK, 0, 4, 0);
  try_commit("span 0 and no taps", 1, B_GHOST);
  rd_expect(A_RULES, 32'((1 << B_GHOST) | (1 << B_TAPS)), "rules 5 and 14");

  // refused while a commit is checking or pending, taken again after
  to_base();
  row_write(R_GHOST, 32'h2003_0401);
  commit_request(err);
  check(!err, "ghost commit refused");
  row_write(R_GHOST, 32'h1111_1111);
  wr(A_GHOST, 32'h2222_2222, 4'h2, err);
  check(err, "strobed ROW_GHOST write while checking not refused");
  commit_result();
  row_write(R_GHOST, 32'h3333_3333);
  rd_expect(A_GHOST, 32'h2003_0401, "ROW_GHOST after refused writes");

  // the commit lands at a row start of one parity, the other copies it
  row   = 200;
  value = act_row[0][R_GHOST];
  check(value != 32'h2003_0401, "set 0 already holds the committed ghost word");
  row_go(1'b1, 16'(row));
  ghost_check_active(1, 32'h2003_0401, "set 1 at the commit row");
  ghost_check_active(0, value, "set 0 before its row start");
  row_write(R_GHOST, 32'h0000_0000);
  row_go(1'b0, 16'(row + 1));
  ghost_check_active(0, 32'h2003_0401, "set 0 copied from set 1");
  ghost_check_active(1, 32'h2003_0401, "set 1 kept");
  row_go(1'b1, 16'(row + 2));
  ghost_check_active(1, 32'h2003_0401, "set 1 copied without a commit");
  wr_ok(A_ISTAT, 32'hFF);
  row_write(R_GHOST, 32'h4004_0210);

  // slot 80 and the empty slots above it
  for (int n = 0; n < 4; n++) begin
    value              = $urandom;
    stats[STAT_GHOSTS] = value;
    rd_expect(A_STATS + 12'(4 * STAT_GHOSTS), value, "ghost statistic");
  end
  stats[STAT_GHOSTS] = 32'hFFFF_FFFF;
  rd_expect(A_STATS + 12'(4 * STAT_GHOSTS), 32'hFFFF_FFFF, "saturated ghost statistic");
  wr(A_STATS + 12'(4 * STAT_GHOSTS), 32'h0, 4'hF, err);
  check(err, "write of the ghost statistic not refused");
  for (int s = STAT_GHOSTS + 1; s < NUM_STATS; s++) begin
    stats[s] = 32'hFFFF_FFFF;
    rd_expect(A_STATS + 12'(4 * s), 32'h0, $sformatf("empty statistics slot %0d", s));
  end
  rd(A_STATS + 12'(4 * NUM_STATS), data, err);
  check(err && data == 0, "slot 96 not refused");
endtask

// ---------------------------------------------------------------------------
// Runs one after another, each from row 0
// ---------------------------------------------------------------------------
typedef struct {
  logic [31:0] row[NROW];
  int walk[WALK_ENTRIES];
  int cal[NP];
} set_image_t;

function automatic set_image_t shadow_image();
  set_image_t image;
  image.row  = sh_row;
  image.walk = sh_walk;
  image.cal  = sh_cal;
  return image;
endfunction

function automatic set_image_t reset_image();
  set_image_t image;
  for (int i = 0; i < NROW; i++) image.row[i] = row_reset(i);
  foreach (image.walk[i]) image.walk[i] = 0;
  foreach (image.cal[i]) image.cal[i] = 0;
  return image;
endfunction

// Active set outputs of one parity against a set, bit for bit
task automatic check_active(input int parity, input set_image_t image, input string what);
  bit same;
  same = (row_cfg[parity] === unpack(image.row));
  for (int i = 0; i < WALK_ENTRIES; i++) same &= (walk[parity][i] === 16'(image.walk[i]));
  for (int i = 0; i < NP; i++) same &= (cal[parity][i] === 12'(image.cal[i]));
  check(same, $sformatf("%s: active set %0d differs from the expected set", what, parity));
endtask

task automatic commit_taken(input string what);
  bit err;
  commit_request(err);
  check(!err, {what, ": commit refused on the bus"});
  commit_result();
  check(model_pending(cyc), {what, ": commit not pending"});
endtask

task automatic test_runs();
  set_image_t set_a;
  set_image_t set_b;
  logic [31:0] data;
  bit err;

  // first run of one row from reset, then a run without a commit
  new_set(0);
  set_a = shadow_image();
  commit_taken("first run");
  row_go(1'b0, 16'd0);
  check_active(0, set_a, "row 0 of the first run");
  row_go(1'b0, 16'd0);
  check_active(0, set_a, "row 0 of the second run");
  row_go(1'b1, 16'd1);
  check_active(1, set_a, "row 1 of the second run");

  // set A in both parities, then set B taken by a run of one row
  new_set(1);
  row_field(R_COARSE, 0, 10, 128);
  set_a = shadow_image();
  commit_taken("set A");
  row_go(1'b0, 16'd0);
  row_go(1'b1, 16'd1);
  check_active(0, set_a, "set A, parity 0");
  check_active(1, set_a, "set A, parity 1");

  new_set(16);
  row_field(R_SHOT, 0, 8, 8'h3C);
  row_field(R_TIMING, 16, 16, 16'h0520);
  set_b = shadow_image();
  check(unpack(set_b.row).coarse_bins == 10'd144 && unpack(set_b.row).dither_mask == 8'h3C,
        "set B fields");
  wr_ok(A_ISTAT, 32'hFF);
  commit_taken("set B");
  row_go(1'b0, 16'd0);
  check_active(0, set_b, "run with the commit of set B");
  rd(A_ISTAT, data, err);
  check(!err && data[IRQ_COMMIT_DONE], "COMMIT_DONE not set by the row that took set B");
  rd_expect(A_CROW, 32'd0, "commit row of set B");
  wr_ok(A_ISTAT, 32'hFF);

  // later runs keep set B
  row_go(1'b0, 16'd0);
  check_active(0, set_b, "run of one row after set B");
  row_go(1'b0, 16'd0);
  check_active(0, set_b, "second run of one row after set B");
  for (int row = 0; row < 3; row++) begin
    row_go(1'(row % 2), 16'(row));
    check_active(row % 2, set_b, $sformatf("row %0d of a run of three after set B", row));
  end
  row_go(1'b0, 16'd0);
  check_active(0, set_b, "run after a run of three");
  check_active(1, set_b, "parity 1 after a run of three");
  rd(A_ISTAT, data, err);
  check(!err && !data[IRQ_COMMIT_DONE], "COMMIT_DONE set without a commit");
  check(loads == 3, "commits not loaded once each");
endtask

// ---------------------------------------------------------------------------
// Reset of one clock edge after rows
// ---------------------------------------------------------------------------
// The reset is released at a falling edge, or at the rising edge through a
// nonblocking assignment as the top-level testbench does. The setup phase of
// a transfer lies in the reset cycle and its access phase in the first cycle
// after it.
task automatic short_reset(input bit at_edge, input bit write);
  fork
    begin
      if (write) row_write(R_AMBIENT, 32'h0001_0155);
      else rd_expect(A_ID, 32'h4D4C4801, "ID in the first cycle after reset");
    end
    begin
      if (at_edge) begin
        @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        model_reset();
        rst_n <= 1'b1;
      end else begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        model_reset();
        rst_n = 1'b1;
      end
    end
  join
  glb_model    = GLB_RST;
  ien_model    = '0;
  hold_seen    = 10'd472;
  latest_parity = 0;
endtask

task automatic rows_then_reset(input bit at_edge, input bit write, input string what);
  set_image_t set_c;
  bit err;

  // a hold and a set that differ from their reset values
  hold_write(32'(HOLD_MIN));
  hold_start(32'h1, 4'h1, 1'b0, {what, ": run start"});
  new_set(7);
  set_c = shadow_image();
  commit_taken(what);
  row_go(1'b0, 16'd0);
  row_go(1'b1, 16'd1);
  check_active(1, set_c, {what, ": set before reset"});
  cycles(20);

  short_reset(at_edge, write);
  check_active(0, reset_image(), {what, ": parity 0 after reset"});
  check_active(1, reset_image(), {what, ": parity 1 after reset"});
  if (write) rd_expect(A_ROW + 12'(4 * R_AMBIENT), 32'h0001_0155, {what, ": write after reset"});
  rd_expect(A_STATUS, 32'h0, {what, ": status after reset"});
  rd_expect(A_CROW, 32'h0, {what, ": commit row after reset"});
  check_glb_port();

  // the next run goes on
  new_set(9);
  set_c = shadow_image();
  commit_taken({what, ", after reset"});
  for (int row = 0; row < 3; row++) begin
    row_go(1'(row % 2), 16'(row));
    check_active(row % 2, set_c, $sformatf("%s: row %0d after reset", what, row));
  end
  cycles(20);
endtask

task automatic test_short_reset();
  rows_then_reset(1'b0, 1'b0, "falling-edge release, read");
  rows_then_reset(1'b1, 1'b0, "rising-edge release, read");
  rows_then_reset(1'b0, 1'b1, "falling-edge release, write");
  rows_then_reset(1'b1, 1'b1, "rising-edge release, write");
endtask
