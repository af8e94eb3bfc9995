// =============================================================================
// tb_hist_dma.sv : histogram dump against an AXI memory slave model
// =============================================================================

module tb_hist_dma;

  timeunit 1ns; timeprecision 1ps;

  import mlh_pkg::*;

  localparam int PIX_PER_BANK = 16;
  localparam int MAX_OUTSTANDING = 8;
  localparam int WATCHDOG = 300000;
  localparam real CLOCK_MHZ = 450.0;

  localparam int SC_DUMP = 0;
  localparam int SC_RATE = 1;
  localparam int SC_ERR_FIRST = 2;
  localparam int SC_ERR_MID = 3;
  localparam int SC_ERR_LATE = 4;
  localparam int SC_RESET = 5;
  localparam int SC_ERR_NEXT = 6;
  localparam int SC_INTERLEAVE = 7;
  localparam int SC_IL_ERR = 8;

  int         scenario;
  logic [1:0] err_resp;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                          clk = 1'b0;
  logic                          rst_n;
  row_cfg_t   [             1:0] row_cfg;
  glb_cfg_t                      glb_cfg;
  logic                          src_valid;
  logic                          pileup_ready;
  logic                          dma_ready;
  logic                          row_start;
  logic       [            15:0] row_number;
  logic       [   NUM_BANKS-1:0] item_valid;
  lane_item_t [   NUM_BANKS-1:0] item;
  logic       [    AXI_ID_W-1:0] awid;
  logic       [  AXI_ADDR_W-1:0] awaddr;
  logic       [             7:0] awlen;
  logic       [             2:0] awsize;
  logic       [             1:0] awburst;
  logic       [             3:0] awcache;
  logic       [             2:0] awprot;
  logic                          awvalid;
  logic                          awready;
  logic       [  AXI_DATA_W-1:0] wdata;
  logic       [AXI_DATA_W/8-1:0] wstrb;
  logic                          wlast;
  logic                          wvalid;
  logic                          wready;
  logic       [    AXI_ID_W-1:0] bid;
  logic       [             1:0] bresp;
  logic                          bvalid;
  logic                          bready;
  logic       [            31:0] stat_errors;
  logic                          irq_error;
  logic                          err_valid;
  err_event_t                    err;

  always #1 clk = ~clk;

  // the lanes move together, as at the top level
  assign item_valid = {NUM_BANKS{src_valid && pileup_ready && dma_ready}};

  mlh_hist_dma #(
    .PIX_PER_BANK(PIX_PER_BANK)
  ) dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_row_cfg    (row_cfg),
    .i_glb_cfg    (glb_cfg),
    .i_stats_clear(1'b0),
    .i_row_start  (row_start),
    .i_row_number (row_number),
    .i_item_valid (item_valid),
    .i_item       (item),
    .o_ready      (dma_ready),
    .o_awid       (awid),
    .o_awaddr     (awaddr),
    .o_awlen      (awlen),
    .o_awsize     (awsize),
    .o_awburst    (awburst),
    .o_awcache    (awcache),
    .o_awprot     (awprot),
    .o_awvalid    (awvalid),
    .i_awready    (awready),
    .o_wdata      (wdata),
    .o_wstrb      (wstrb),
    .o_wlast      (wlast),
    .o_wvalid     (wvalid),
    .i_wready     (wready),
    .i_bid        (bid),
    .i_bresp      (bresp),
    .i_bvalid     (bvalid),
    .o_bready     (bready),
    .o_stat_errors(stat_errors),
    .o_irq_error  (irq_error),
    .o_err_valid  (err_valid),
    .o_err        (err)
  );

  // ===========================================================================
  // Knobs
  // ===========================================================================
  int ready_pct;
  int resp_delay_max;
  int src_pct;
  int pileup_pct;
  int err_burst;  // burst index of the error response, -1 for none
  bit err_hold;  // hold the erring response until eight are outstanding
  int slow_pct;  // responses held for hundreds of cycles

  // the error response defaults to SLVERR
  initial begin
    if (!$value$plusargs("scenario=%d", scenario) || !(scenario inside {[SC_DUMP : SC_IL_ERR]}))
      $fatal(1, "no scenario, +scenario=N expected");
    if (!$value$plusargs("err_resp=%d", err_resp)) err_resp = 2'b10;
    ready_pct      = 70;
    resp_delay_max = 40;
    src_pct        = 90;
    pileup_pct     = 90;
    err_burst      = -1;
    err_hold       = 1'b0;
    slow_pct       = 3;
    case (scenario)
      SC_RATE: begin
        ready_pct      = 100;
        resp_delay_max = 0;
        src_pct        = 100;
        pileup_pct     = 100;
        slow_pct       = 0;
      end
      SC_ERR_FIRST: begin
        err_burst = 0;
        err_hold  = 1'b1;
      end
      SC_ERR_MID: begin
        err_burst = 21;
      end
      SC_ERR_LATE: begin
        err_burst = 207;  // last burst of the first pass
      end
      SC_ERR_NEXT: begin
        err_burst = 335;  // last burst of the first row's fine pass
      end
      SC_IL_ERR: begin
        err_burst = 215;  // in the coarse pass of row 1, before row 0's fine pass
        err_hold  = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Memory slave
  // ===========================================================================
  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
    int                    index;
  } burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
    int                  due;
    int                  index;
  } resp_t;

  logic   [  AXI_DATA_W-1:0] mem_data                  [logic [AXI_ADDR_W-1:4]];
  logic   [AXI_DATA_W/8-1:0] mem_mask                  [logic [AXI_ADDR_W-1:4]];
  burst_t                    aw_queue                  [ $];
  resp_t                     resp_queue                [16]                     [$];
  int                        issued_at_error           [ 4];
  bit                        mid_burst_at_error = 1'b0;
  bit                        recovering = 1'b0;
  int                        errors = 0;
  int                        cycle = 0;
  int                        bursts = 0;
  int                        outstanding = 0;
  int                        max_outstanding = 0;
  int                        w_beat = 0;
  int                        beats_written = 0;
  int                        error_cycle               [ 4];
  int                        error_row = -1;
  int                        next_row_bursts = 0;
  int                        next_row_pass = -1;
  int                        error_responses = 0;
  int                        full_since = 0;
  int                        late_strobes = 0;
  int                        low_strobe_beats = 0;
  bit                        resp_busy = 1'b0;
  logic                      prev_aw_stall = 1'b0;
  logic                      prev_w_stall = 1'b0;
  logic                      prev_wvalid = 1'b0;
  int                        w_first_cycle = 0;
  logic   [  AXI_ADDR_W-1:0] prev_awaddr;
  logic   [             7:0] prev_awlen;
  logic   [  AXI_DATA_W-1:0] prev_wdata;
  logic   [AXI_DATA_W/8-1:0] prev_wstrb;

  // rows are told apart by their write ID slot, row number mod 4
  function automatic int id_slot(input logic [AXI_ID_W-1:0] id);
    return int'({id[2], id[0]});
  endfunction

  initial begin
    for (int slot = 0; slot < 4; slot++) begin
      error_cycle[slot]     = -1;
      issued_at_error[slot] = 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      // the memory side is reset with the block, as AXI requires
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      aw_queue.delete();
      foreach (resp_queue[id]) resp_queue[id].delete();
      outstanding   = 0;
      w_beat        = 0;
      resp_busy     = 1'b0;
      recovering    = 1'b0;
      prev_aw_stall = 1'b0;
      prev_w_stall  = 1'b0;
      prev_wvalid   = 1'b0;
    end else begin
      cycle++;

      // reset rule and handshake stability
      if (prev_aw_stall && !(awvalid && awaddr == prev_awaddr && awlen == prev_awlen)) begin
        $error("write address changed before it was accepted");
        errors++;
      end
      if (prev_w_stall && !(wvalid && wdata == prev_wdata && wstrb == prev_wstrb)) begin
        $error("write data changed before it was accepted");
        errors++;
      end
      if (wvalid && !prev_wvalid) w_first_cycle = cycle;

      // recovery: no new address and no item until every response is in
      if (recovering && awvalid && !prev_aw_stall) begin
        $error("new write address during error recovery");
        errors++;
      end
      if (recovering && item_valid[0]) begin
        $error("readout item taken during error recovery");
        errors++;
      end

      // write address
      if (awvalid && awready) begin
        burst_t burst;
        if (awsize != 3'd4 || awburst != 2'b01 || awcache != 4'b0011 || awprot != 3'b000) begin
          $error("burst attributes size %0d burst %0d cache %b prot %b", awsize, awburst, awcache,
                 awprot);
          errors++;
        end
        if (awaddr[3:0] != 4'd0) begin
          $error("unaligned burst address %h", awaddr);
          errors++;
        end
        if ((awaddr >> 12) != ((awaddr + 32'((int'(awlen) + 1) * 16) - 1) >> 12)) begin
          $error("burst at %h of %0d beats crosses 4 KB", awaddr, int'(awlen) + 1);
          errors++;
        end
        if (awlen > 8'd15) begin
          $error("burst of %0d beats", int'(awlen) + 1);
          errors++;
        end
        // the ID names the row and pass of the dump that the address lies in
        begin
          int owner;
          owner = int'((awaddr - 32'h1000_0000) >> 20);
          if (owner < 0 || owner >= passes.size()) begin
            $error("burst at %h lies in no dump", awaddr);
            errors++;
          end else if (awid != {1'b0, 1'(passes[owner].row >> 1),
                                passes[owner].pass == PASS_FINE, passes[owner].parity}) begin
            $error("burst at %h of row %0d pass %0d has ID %h", awaddr, passes[owner].row,
                   passes[owner].pass, awid);
            errors++;
          end
        end
        burst.id    = awid;
        burst.addr  = awaddr;
        burst.len   = int'(awlen);
        burst.index = bursts;
        if (next_row_pass >= 0 && id_slot(awid) == 2) next_row_bursts++;
        aw_queue.push_back(burst);
        bursts++;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding == MAX_OUTSTANDING) full_since = cycle;
        if (outstanding > MAX_OUTSTANDING) begin
          $error("%0d bursts outstanding", outstanding);
          errors++;
        end
      end

      // write data, after the burst's address in this model
      if (wvalid && wready) begin
        burst_t                  burst;
        logic   [AXI_ADDR_W-1:4] beat_addr;
        burst     = aw_queue[0];
        beat_addr = (burst.addr >> 4) + (AXI_ADDR_W - 4)'(w_beat);
        if (wstrb == '0) low_strobe_beats++;
        if (error_cycle[id_slot(burst.id)] >= 0 && w_first_cycle > error_cycle[id_slot(burst.id)] &&
            burst.index < issued_at_error[id_slot(burst.id)] && wstrb != '0) begin
          late_strobes++;
          $error("beat of burst %0d presented after its error response with strobes %h",
                 burst.index, wstrb);
          errors++;
        end
        for (int byte_idx = 0; byte_idx < AXI_DATA_W / 8; byte_idx++) begin
          if (wstrb[byte_idx]) begin
            if (!mem_data.exists(beat_addr)) begin
              mem_data[beat_addr] = '0;
              mem_mask[beat_addr] = '0;
            end
            mem_data[beat_addr][byte_idx*8+:8] = wdata[byte_idx*8+:8];
            mem_mask[beat_addr][byte_idx]      = 1'b1;
          end
        end
        beats_written++;
        if (wlast != (w_beat == burst.len)) begin
          $error("wlast %0b on beat %0d of a %0d-beat burst", wlast, w_beat, burst.len + 1);
          errors++;
        end
        if (w_beat == burst.len) begin
          resp_t resp;
          resp.id   = burst.id;
          resp.resp = (burst.index == err_burst) ? err_resp : 2'b00;
          resp.due  = cycle + $urandom_range(0, resp_delay_max);
          if ($urandom_range(0, 99) < slow_pct) resp.due = cycle + $urandom_range(100, 400);
          // the mid-burst case answers at once, while the next burst streams
          if (scenario == SC_ERR_MID && burst.index == err_burst) resp.due = cycle + 3;
          // the late case answers once the other row's bursts are queued
          if (scenario == SC_ERR_LATE && burst.index == err_burst) resp.due = cycle + 60;
          resp.index = burst.index;
          resp_queue[int'(burst.id)].push_back(resp);
          void'(aw_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // responses in order within an ID, any order between IDs
      if (bvalid && bready) begin
        outstanding--;
        if (bresp[1]) begin
          error_responses++;
          if (error_cycle[id_slot(bid)] < 0) begin
            error_cycle[id_slot(bid)]     = cycle;
            mid_burst_at_error            = (w_beat > 0);
            recovering                    = (outstanding > 0);
            issued_at_error[id_slot(bid)] = bursts + int'(awvalid && !awready);
            error_row                     = id_slot(bid);
          end
        end
        bvalid <= 1'b0;
        resp_busy = 1'b0;
        if (outstanding == 0) recovering = 1'b0;
      end
      if (!resp_busy) begin
        int ids[$];
        ids.delete();
        for (int id = 0; id < 16; id++) begin
          if (resp_queue[id].size() > 0 && resp_queue[id][0].due <= cycle) begin
            // the erring response waits until eight bursts are outstanding
            // in the next-row case it waits until the next row of its parity dumps,
            // and in the mid-burst case until a burst is half sent
            if (!(err_hold && resp_queue[id][0].index == err_burst &&
                  (outstanding < MAX_OUTSTANDING || cycle < full_since + 30)) &&
                !(scenario == SC_ERR_NEXT && resp_queue[id][0].index == err_burst &&
                  next_row_bursts < 3) &&
                !(scenario == SC_ERR_MID && resp_queue[id][0].index == err_burst &&
                  w_beat == 0)) begin
              ids.push_back(id);
            end
          end
        end
        if (ids.size() > 0) begin
          int pick;
          pick = ids[$urandom_range(0, ids.size()-1)];
          bvalid <= 1'b1;
          bid    <= AXI_ID_W'(pick);
          bresp  <= resp_queue[pick][0].resp;
          resp_busy = 1'b1;
          void'(resp_queue[pick].pop_front());
        end
      end

      awready <= ($urandom_range(0, 99) < ready_pct);
      wready <= ($urandom_range(
        0, 99
      ) < ready_pct) && (aw_queue.size() > 0 || (awvalid && awready));
      prev_aw_stall = awvalid && !awready;
      prev_w_stall  = wvalid && !wready;
      prev_wvalid   = wvalid && !wready;
      prev_awaddr   = awaddr;
      prev_awlen    = awlen;
      prev_wdata    = wdata;
      prev_wstrb    = wstrb;
    end
  end

  // ===========================================================================
  // Readout source and expected image
  // ===========================================================================
  typedef struct {
    int                    row;
    logic                  parity;
    pass_e                 pass;
    int                    bin_count;
    int                    windows;
    bit                    dump;
    logic [AXI_ADDR_W-1:0] base;
    bit                    expect_stop;
  } pass_t;

  logic  [AXI_DATA_W-1:0] exp_data             [int] [logic [AXI_ADDR_W-1:4]];
  pass_t                  passes               [$];
  int                     items_taken = 0;
  int                     not_ready_cycles = 0;
  int                     pass_cycles          [int];
  int                     pass_beats           [int];

  function automatic logic [AXI_ADDR_W-1:4] beat_address(
    input pass_t pass_cfg, input int lpix, input int window, input int word, input int beat);
    int unsigned word_addr;
    logic [AXI_ADDR_W-1:0] addr;
    if (pass_cfg.pass == PASS_COARSE) word_addr = lpix * 256 + word;
    else word_addr = lpix * 128 + window * 32 + word;
    addr = {pass_cfg.base[31:8], 8'd0} + 32'(pass_cfg.parity) * 32'h40000 +
           ((pass_cfg.pass == PASS_FINE) ? 32'h20000 : 32'h0) + 32'(word_addr * 32 + beat * 16);
    return addr[AXI_ADDR_W-1:4];
  endfunction

  task automatic run_pass(input int index, input bit check_ready);
    pass_t pass_cfg;
    int    words;
    int    windows;
    int    start;
    bit    taken;
    pass_cfg = passes[index];
    words    = (pass_cfg.bin_count + 1) / 2;
    windows  = (pass_cfg.pass == PASS_COARSE) ? 1 : pass_cfg.windows;
    @(negedge clk);
    // a row starts before its coarse pass
    if (pass_cfg.pass == PASS_COARSE) begin
      row_start  = 1'b1;
      row_number = 16'(pass_cfg.row);
      @(negedge clk);
      row_start = 1'b0;
      if (scenario == SC_ERR_NEXT && pass_cfg.row == 2) next_row_pass = index;
    end
    glb_cfg.dma_base = pass_cfg.base;
    if (pass_cfg.pass == PASS_COARSE) row_cfg[pass_cfg.parity].dump_coarse = pass_cfg.dump;
    else row_cfg[pass_cfg.parity].dump_fine = pass_cfg.dump;
    start = cycle;
    for (int lpix = 0; lpix < PIX_PER_BANK; lpix++) begin
      for (int window = 0; window < windows; window++) begin
        for (int word = 0; word < words; word++) begin
          lane_item_t [NUM_BANKS-1:0] next;
          for (int bank = 0; bank < NUM_BANKS; bank++) begin
            next[bank]            = '0;
            next[bank].counts[0]  = BIN_W'($urandom);
            next[bank].counts[1]  = BIN_W'($urandom);
            next[bank].bin_ok[0]  = 1'b1;
            next[bank].bin_ok[1]  = (2 * word + 1 < pass_cfg.bin_count);
            next[bank].lpix       = LPIX_W'(lpix);
            next[bank].window     = WIN_W'(window);
            next[bank].word       = 8'(word);
            next[bank].first      = (word == 0);
            next[bank].last       = (word == words - 1);
            next[bank].pix_last   = (word == words - 1) && (window == windows - 1);
            next[bank].ctx.half   = (pass_cfg.pass == PASS_FINE);
            next[bank].ctx.pass   = pass_cfg.pass;
            next[bank].ctx.parity = pass_cfg.parity;
          end
          if (pass_cfg.dump) begin
            for (int beat = 0; beat < 2; beat++) begin
              logic [AXI_DATA_W-1:0] data;
              for (int lane = 0; lane < 8; lane++) begin
                int bank;
                int bin;
                bank = beat * 4 + lane / 2;
                bin = lane % 2;
                data[lane*16+:16] = next[bank].bin_ok[bin] ? 16'(next[bank].counts[bin]) : 16'd0;
              end
              exp_data[index][beat_address(pass_cfg, lpix, window, word, beat)] = data;
            end
          end
          // driven at the falling edge, where the ready is settled for the next edge
          while ($urandom_range(0, 99) >= src_pct) @(negedge clk);
          src_valid = 1'b1;
          item      = next;
          do begin
            taken = pileup_ready && dma_ready;
            if (check_ready && !dma_ready) not_ready_cycles++;
            @(negedge clk);
          end while (!taken);
          items_taken++;
          src_valid = 1'b0;
        end
      end
    end
    pass_cycles[index] = cycle - start;
    pass_beats[index]  = pass_cfg.dump ? 2 * PIX_PER_BANK * windows * words : 0;
  endtask

  function automatic pass_t make_pass(input int row, input pass_e pass, input int bin_count,
                                      input int windows, input bit dump, input int index);
    pass_t pass_cfg;
    pass_cfg.row         = row;
    pass_cfg.parity      = 1'(row);
    pass_cfg.pass        = pass;
    pass_cfg.bin_count   = bin_count;
    pass_cfg.windows     = windows;
    pass_cfg.dump        = dump;
    pass_cfg.base        = 32'h1000_0000 + 32'(index) * 32'h0010_0000 + 32'($urandom_range(0, 255));
    pass_cfg.expect_stop = 1'b0;
    return pass_cfg;
  endfunction

  initial begin
    pileup_ready = 1'b1;
    forever begin
      @(posedge clk);
      pileup_ready <= ($urandom_range(0, 99) < pileup_pct);
    end
  end

  // error events of the DMA
  int   err_events = 0;
  int   irq_pulses = 0;
  logic was_reset = 1'b0;
  always @(posedge clk) begin
    was_reset <= !rst_n;
    if (rst_n) begin
      irq_pulses += irq_error;
      if (err_valid) begin
        err_events++;
        if (err.source != ERR_SRC_DMA || err.code != 8'(err_resp) || err.pixel_ok) begin
          $error("error event source %0d code %0d", err.source, err.code);
          errors++;
        end
        // the event names the row of the erring burst, here below four
        if (err.info != 32'(error_row) || err.parity != 1'(error_row)) begin
          $error("error event of row %0d parity %0d, the burst was of row %0d", err.info,
                 err.parity, error_row);
          errors++;
        end
      end
    end else if (was_reset && (awvalid || wvalid || bready || err_valid)) begin
      $error("valid or ready high in reset");
      errors++;
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================
  function automatic void check_image(input int index, input bit complete);
    int missing;
    int wrong;
    missing = 0;
    wrong   = 0;
    foreach (exp_data[index][addr]) begin
      if (!mem_data.exists(addr) || mem_mask[addr] != '1) begin
        missing++;
        if (mem_data.exists(addr) && mem_mask[addr] != '0) wrong++;
      end else if (mem_data[addr] != exp_data[index][addr]) begin
        wrong++;
        if (wrong < 4)
          $error(
            "pass %0d beat %h: %h, expected %h",
            index,
            {
              addr, 4'd0
            },
            mem_data[addr],
            exp_data[index][addr]
          );
      end
    end
    if (wrong > 0 || (complete && missing > 0)) begin
      $error("pass %0d: %0d beats missing, %0d wrong", index, missing, wrong);
      errors++;
    end
    $display("pass %0d: %0d beats expected, %0d missing, %0d wrong", index, exp_data[index].size(),
             missing, wrong);
  endfunction

  function automatic void check_no_stray();
    int stray;
    stray = 0;
    foreach (mem_data[addr]) begin
      bit found;
      found = 1'b0;
      foreach (exp_data[index]) begin
        if (exp_data[index].exists(addr)) found = 1'b1;
      end
      if (!found && mem_mask[addr] != '0) stray++;
    end
    if (stray > 0) begin
      $error("%0d beats written outside every dump", stray);
      errors++;
    end
  endfunction

  task automatic drain();
    int idle;
    idle = 0;
    while (idle < 50) begin
      @(posedge clk);
      if (awvalid || wvalid || outstanding > 0) idle = 0;
      else idle++;
    end
  endtask

  initial begin
    rst_n      = 1'b0;
    src_valid  = 1'b0;
    row_start  = 1'b0;
    row_number = '0;
    item       = '0;
    row_cfg   = '0;
    glb_cfg   = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    fork
      begin
        case (scenario)
          SC_RATE: begin
            passes.push_back(make_pass(0, PASS_FINE, 64, 4, 1'b1, 0));
            passes.push_back(make_pass(1, PASS_COARSE, 512, 1, 1'b1, 1));
          end
          SC_ERR_FIRST, SC_ERR_MID: begin
            passes.push_back(make_pass(0, PASS_COARSE, 200, 1, 1'b1, 0));
            passes.push_back(make_pass(0, PASS_FINE, 32, 4, 1'b1, 1));
            passes.push_back(make_pass(1, PASS_COARSE, 150, 1, 1'b1, 2));
            passes.push_back(make_pass(1, PASS_FINE, 64, 2, 1'b1, 3));
            passes.push_back(make_pass(2, PASS_COARSE, 129, 1, 1'b1, 4));
            passes.push_back(make_pass(2, PASS_FINE, 17, 3, 1'b1, 5));
            passes[0].expect_stop = 1'b1;
            passes[1].expect_stop = 1'b1;
          end
          SC_ERR_NEXT: begin
            // the erring response of row 0 returns while row 2 dumps, which completes
            passes.push_back(make_pass(0, PASS_COARSE, 200, 1, 1'b1, 0));
            passes.push_back(make_pass(0, PASS_FINE, 32, 4, 1'b1, 1));
            passes.push_back(make_pass(1, PASS_COARSE, 150, 1, 1'b1, 2));
            passes.push_back(make_pass(1, PASS_FINE, 16, 2, 1'b1, 3));
            passes.push_back(make_pass(2, PASS_COARSE, 129, 1, 1'b1, 4));
            passes.push_back(make_pass(2, PASS_FINE, 17, 3, 1'b1, 5));
          end
          SC_INTERLEAVE: begin
            // pairs as in an interleaved run, row r + 1 started before row r's fine
            // pass dumps, and a last row alone
            passes.push_back(make_pass(0, PASS_COARSE, 200, 1, 1'b1, 0));
            passes.push_back(make_pass(1, PASS_COARSE, 150, 1, 1'b1, 1));
            passes.push_back(make_pass(0, PASS_FINE, 32, 4, 1'b1, 2));
            passes.push_back(make_pass(1, PASS_FINE, 64, 2, 1'b1, 3));
            passes.push_back(make_pass(2, PASS_COARSE, 129, 1, 1'b0, 4));
            passes.push_back(make_pass(3, PASS_COARSE, 255, 1, 1'b1, 5));
            passes.push_back(make_pass(2, PASS_FINE, 17, 3, 1'b1, 6));
            passes.push_back(make_pass(3, PASS_FINE, 40, 4, 1'b0, 7));
            passes.push_back(make_pass(4, PASS_COARSE, 128, 1, 1'b1, 8));
            passes.push_back(make_pass(4, PASS_FINE, 64, 1, 1'b1, 9));
          end
          SC_IL_ERR: begin
            // an error in row 1's coarse dump stops row 1 only, while row 0's
            // fine pass and row 2 dump in full
            passes.push_back(make_pass(0, PASS_COARSE, 200, 1, 1'b1, 0));
            passes.push_back(make_pass(1, PASS_COARSE, 150, 1, 1'b1, 1));
            passes.push_back(make_pass(0, PASS_FINE, 32, 4, 1'b1, 2));
            passes.push_back(make_pass(1, PASS_FINE, 64, 2, 1'b1, 3));
            passes.push_back(make_pass(2, PASS_COARSE, 129, 1, 1'b1, 4));
            passes.push_back(make_pass(3, PASS_COARSE, 130, 1, 1'b1, 5));
            passes.push_back(make_pass(2, PASS_FINE, 17, 3, 1'b1, 6));
            passes.push_back(make_pass(3, PASS_FINE, 20, 2, 1'b1, 7));
            passes[1].expect_stop = 1'b1;
            passes[3].expect_stop = 1'b1;
          end
          SC_ERR_LATE: begin
            passes.push_back(make_pass(0, PASS_COARSE, 200, 1, 1'b1, 0));
            passes.push_back(make_pass(1, PASS_COARSE, 150, 1, 1'b1, 1));
            passes.push_back(make_pass(0, PASS_FINE, 32, 4, 1'b1, 2));
            passes.push_back(make_pass(1, PASS_FINE, 64, 2, 1'b1, 3));
            passes.push_back(make_pass(2, PASS_COARSE, 129, 1, 1'b1, 4));
            passes[0].expect_stop = 1'b1;
            passes[2].expect_stop = 1'b1;
          end
          default: begin
            passes.push_back(make_pass(0, PASS_COARSE, 300, 1, 1'b1, 0));
            passes.push_back(make_pass(0, PASS_FINE, 64, 4, 1'b1, 1));
            passes.push_back(make_pass(1, PASS_COARSE, 128, 1, 1'b0, 2));
            passes.push_back(make_pass(1, PASS_FINE, 16, 2, 1'b1, 3));
            passes.push_back(make_pass(2, PASS_COARSE, 255, 1, 1'b1, 4));
            passes.push_back(make_pass(2, PASS_FINE, 33, 3, 1'b0, 5));
            passes.push_back(make_pass(3, PASS_COARSE, 511, 1, 1'b1, 6));
          end
        endcase
        if (scenario == SC_RESET) passes[0].expect_stop = 1'b1;

        foreach (passes[index]) begin
          bit quiet;
          // reset in the middle of the first dump, then carry on at once
          if (scenario == SC_RESET && index == 0) begin
            fork
              run_pass(index, 1'b0);
              begin
                wait (items_taken == 700);
                @(negedge clk);
                rst_n = 1'b0;
                repeat (4) @(negedge clk);
                rst_n = 1'b1;
              end
            join_any
            disable fork;
            src_valid = 1'b0;
            continue;
          end
          // a pass that does not dump starts on an idle port and never stalls readout
          quiet = !passes[index].dump;
          if (quiet || scenario == SC_RATE) drain();
          not_ready_cycles = 0;
          run_pass(index, quiet);
          if (quiet && not_ready_cycles > 0) begin
            $error("pass %0d does not dump but readout stalled %0d cycles", index,
                   not_ready_cycles);
            errors++;
          end
          if (scenario == SC_RATE) begin
            int start;
            start = cycle - pass_cycles[index];
            drain();
            pass_cycles[index] = cycle - 50 - start;
          end
        end
        drain();
      end
      begin
        repeat (WATCHDOG) @(posedge clk);
        $error("watchdog: %0d items taken after %0d cycles", items_taken, WATCHDOG);
        errors++;
      end
    join_any

    // images
    foreach (passes[index]) begin
      if (passes[index].dump) check_image(index, !passes[index].expect_stop);
    end
    check_no_stray();
    if (outstanding != 0) begin
      $error("%0d responses never collected", outstanding);
      errors++;
    end

    // error handling
    if (err_burst >= 0) begin
      if (error_responses != 1 || err_events != 1 || irq_pulses != 1 || stat_errors != 1) begin
        $error("error responses %0d, events %0d, interrupts %0d, statistic %0d, expected one each",
               error_responses, err_events, irq_pulses, stat_errors);
        errors++;
      end
      if (scenario != SC_ERR_LATE && scenario != SC_ERR_NEXT && low_strobe_beats == 0) begin
        $error("no beat went out with strobes low after the error");
        errors++;
      end
    end else if (err_events != 0 || irq_pulses != 0 || stat_errors != 0) begin
      $error("error event without an error response");
      errors++;
    end
    if (scenario == SC_ERR_NEXT && (next_row_bursts < 3 || error_row != 0)) begin
      $error("error response of row %0d came after %0d bursts of row 2", error_row,
             next_row_bursts);
      errors++;
    end
    if (scenario == SC_ERR_MID && !mid_burst_at_error) begin
      $error("the error response did not arrive in the middle of a write burst");
      errors++;
    end
    if (scenario != SC_RATE && max_outstanding != MAX_OUTSTANDING) begin
      $error("only %0d bursts were outstanding at the error", max_outstanding);
      errors++;
    end

    // dump rate
    foreach (passes[index]) begin
      if (pass_beats.exists(index) && pass_beats[index] > 0 && !passes[index].expect_stop) begin
        $display("pass %0d: %0d beats in %0d cycles, %.3f beats a cycle, %.2f us at %.0f MHz",
                 index, pass_beats[index], pass_cycles[index],
                 real'(pass_beats[index]) / real'(pass_cycles[index]),
                 real'(pass_cycles[index]) / CLOCK_MHZ, CLOCK_MHZ);
      end
    end
    if (scenario == SC_RATE) begin
      // a fine dump must leave room for the 2.4 us drain inside the 15 us row target
      if (real'(pass_cycles[0]) > (15.0 - 2.4) * CLOCK_MHZ) begin
        $error("fine dump takes %0d cycles, more than the row target allows", pass_cycles[0]);
        errors++;
      end
    end
    $display("bursts %0d, most outstanding %0d, beats %0d, strobes low %0d, error responses %0d",
             bursts, max_outstanding, beats_written, low_strobe_beats, error_responses);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
