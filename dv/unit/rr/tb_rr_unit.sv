module tb_rr_unit;
  import uln_pkg::*;
  import rr_unit_pkg::*;

  parameter int unsigned LANES = 384;
  parameter int unsigned SEED = 11;

  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned CORES = 2;
  localparam int unsigned BANKS = 2;
  localparam int unsigned RESET_ROUNDS = 3;
  localparam int unsigned BACK_TO_BACK = 3;
  localparam longint LLR_BASE = 64'h1_0000_0000;
  localparam longint CSI_BASE = 64'h2_0000_0000;
  localparam longint REGION = 64'h10_0000;

  typedef logic [LANES-1:0][SOFT_W-1:0] column_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint watchdog = WATCHDOG_CYCLES;
  bit verbose = 1'b0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned region = 0;
  int unsigned next_target = 0;
  rr_case outstanding[$];
  column_t snapshot[CORES][BANKS][MAX_COLS];
  longint done_cycles[$];

  always #1 clk = ~clk;

  uln_fill_if cmd ();
  uln_dma_rd_if llr_rd ();
  uln_dma_rd_if csi_rd ();
  uln_chan_fill_if #(.LANES(LANES)) bank ();

  uln_input_path #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd(cmd),
      .llr_rd(llr_rd),
      .csi_rd(csi_rd),
      .bank(bank)
  );

  rr_dma_model #(
      .SEED(SEED + 1)
  ) u_llr_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .port (llr_rd)
  );

  rr_dma_model #(
      .SEED(SEED + 2)
  ) u_csi_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .port (csi_rd)
  );

  rr_bank_model #(
      .LANES(LANES)
  ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .port (bank)
  );

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("state: ctrl %s, scale %0d, windows %b, deselect %0d, accum %0d",
               dut.u_ctrl.state.name(), dut.u_scale.active, dut.u_deinterleave.full,
               dut.u_deselect.active, dut.u_accum.in_block);
      $display("FAIL: watchdog after %0d cycles, %0d blocks outstanding", cycle,
               outstanding.size());
      $fatal(1);
    end
  end

  // mutant runs stop at the first failed check
  bit first_fail = $test$plusargs("first_fail");

  function automatic void report(string what);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("cycle %0d: %s", cycle, what);
    end
    if (first_fail) $fatal(1, "stopped at the first failed check");
  endfunction

  // garbage in a bank before each block, so stale lanes show up
  function automatic void scramble(int core, int bank_id);
    for (int col = 0; col < MAX_COLS; col++) begin
      column_t value;
      for (int lane = 0; lane < LANES; lane++) begin
        value[lane] = 8'($urandom);
      end
      u_bank.mem[core][bank_id][col] = value;
      snapshot[core][bank_id][col]   = value;
    end
  endfunction

  // completion: outcome fields, written columns, untouched columns
  function automatic void check_done();
    rr_case c;
    if (outstanding.size() == 0) begin
      report("done_valid with no block outstanding");
      return;
    end
    c = outstanding.pop_front();
    done_cycles.push_back(cycle);
    if (cmd.done_core != c.core || cmd.done_bank != c.bank) begin
      report($sformatf(
             "%s: done for core %0d bank %0d, expected %0d %0d",
             c.describe(),
             cmd.done_core,
             cmd.done_bank,
             c.core,
             c.bank
             ));
    end
    if (int'(cmd.done_top_col) != c.exp_top) begin
      report($sformatf("%s: top column %0d, expected %0d", c.describe(), cmd.done_top_col, c.exp_top
             ));
    end
    if (cmd.done_written != c.exp_written) begin
      report($sformatf("%s: written %h, expected %h", c.describe(), cmd.done_written, c.exp_written
             ));
    end
    for (int col = 0; col < MAX_COLS; col++) begin
      column_t got;
      got = u_bank.mem[c.core][c.bank][col];
      if (c.exp_written[col]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          logic signed [SOFT_W-1:0] want;
          logic signed [SOFT_W-1:0] have;
          want = (lane < c.zc) ? c.exp_bank[col][lane] : '0;
          have = got[lane];
          if (have != want) begin
            report(
                $sformatf(
                "%s: column %0d lane %0d is %0d, expected %0d", c.describe(), col, lane, have, want
                ));
          end
        end
      end else if (got != snapshot[c.core][c.bank][col]) begin
        report($sformatf("%s: column %0d changed but is not written", c.describe(), col));
      end
    end
    if (verbose) begin
      $display("cycle %0d: done %s, %0d cycles", cycle, c.describe(), cycle - c.issued);
    end
    u_llr_mem.buffers.delete(c.llr_addr);
    u_csi_mem.buffers.delete(c.csi_addr);
    scramble(int'(c.core), int'(c.bank));
    checked++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && cmd.done_valid) begin
      check_done();
    end
  end

  // optional trace of pieces and bank writes
  longint trace_from = -1;
  longint trace_to = -1;

  always @(posedge clk) begin
    if (cycle >= trace_from && cycle <= trace_to) begin
      if (dut.piece_valid && dut.piece_ready) begin
        $display("cycle %0d: piece col %0d lane %0d count %0d last %0d", cycle, dut.piece.col,
                 dut.piece.lane, dut.piece.count, dut.piece.block_last);
      end
      if (dut.run_valid && dut.run_ready) begin
        $display("cycle %0d: run stream %0d count %0d last %0d", cycle, dut.run.stream,
                 dut.run.count, dut.run.block_last);
      end
      if (bank.wr_en) begin
        $display("cycle %0d: write core %0d bank %0d col %0d", cycle, bank.core, bank.wr_bank,
                 bank.wr_col);
      end
      if (cmd.cmd_valid && cmd.cmd_ready) begin
        $display("cycle %0d: command core %0d bank %0d k0 %0d", cycle, cmd.cmd_core, cmd.cmd_bank,
                 cmd.cmd_params.k0);
      end
      if (dut.ctx_valid && dut.ctx_ready) begin
        $display("cycle %0d: settings core %0d bank %0d stream 0 at %0d/%0d", cycle,
                 dut.bank_ctx.core, dut.bank_ctx.bank, dut.select_ctx.start[0].col,
                 dut.select_ctx.start[0].lane);
      end
    end
  end

  // every bank access belongs to the oldest block
  always @(posedge clk) begin
    if (rst_n && (bank.wr_en || bank.rd_en)) begin
      if (outstanding.size() == 0) begin
        report("bank access with no block outstanding");
      end else if (bank.core != outstanding[0].core
                   || (bank.wr_en && bank.wr_bank != outstanding[0].bank)
                   || (bank.rd_en && bank.rd_bank != outstanding[0].bank)) begin
        report($sformatf(
               "%s: bank access to core %0d bank %0d/%0d (rd %0d wr %0d), expected %0d %0d",
               outstanding[0].describe(),
               bank.core,
               bank.rd_bank,
               bank.wr_bank,
               bank.rd_en,
               bank.wr_en,
               outstanding[0].core,
               outstanding[0].bank
               ));
      end
    end
  end

  function automatic uln_blk_params_t params_of(rr_case c);
    uln_blk_params_t p;
    p = uln_blk_params_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    p.bg2 = c.bg2[0];
    p.zc = ZC_W'(c.zc);
    p.k_prime = K_W'(c.kprime);
    p.k = K_W'(c.k);
    p.n = N_W'(c.n);
    p.ncb = N_W'(c.ncb);
    p.k0 = N_W'(c.k0);
    p.e = E_W'(c.e);
    p.qm = 4'(c.qm);
    return p;
  endfunction

  // Commands are driven and sampled at the falling edge, away from the DUT's
  // own clock edge.
  task automatic present(rr_case c);
    c.llr_addr = LLR_BASE + longint'(region) * REGION + longint'($urandom_range(63));
    c.csi_addr = CSI_BASE + longint'(region) * REGION + longint'($urandom_range(63));
    region++;
    c.core = next_target[1];
    c.bank = next_target[0];
    next_target = (next_target + 1 + $urandom_range(1)) % (CORES * BANKS);
    u_llr_mem.buffers[c.llr_addr] = c.llr;
    if (c.csi_en != 0) begin
      u_csi_mem.buffers[c.csi_addr] = c.csi;
    end
    cmd.cmd_valid = 1'b1;
    cmd.cmd_slot = SLOT_W'($urandom);
    cmd.cmd_core = c.core;
    cmd.cmd_bank = c.bank;
    cmd.cmd_params = params_of(c);
    cmd.cmd_llr_addr = AXI_ADDR_W'(c.llr_addr);
    cmd.cmd_csi_addr = AXI_ADDR_W'(c.csi_addr);
    cmd.cmd_csi_en = c.csi_en[0];
    cmd.cmd_scale = SCALE_W'(c.scale);
  endtask

  task automatic accepted(rr_case c);
    do begin
      @(posedge clk);
    end while (!cmd.cmd_ready);
    c.issued = cycle;
    outstanding.push_back(c);
    @(negedge clk);
    cmd.cmd_valid  = 1'b0;
    cmd.cmd_params = uln_blk_params_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
  endtask

  task automatic issue(rr_case c);
    present(c);
    accepted(c);
  endtask

  task automatic drain();
    while (outstanding.size() != 0) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic traffic(string shape);
    int unsigned ready_pct = 60;
    int unsigned valid_pct = 75;
    int unsigned latency_max = 40;
    int unsigned error_pct = 3;
    if (shape == "ideal") begin
      ready_pct   = 100;
      valid_pct   = 100;
      latency_max = 0;
      error_pct   = 0;
    end
    u_llr_mem.ready_pct   = ready_pct;
    u_llr_mem.valid_pct   = valid_pct;
    u_llr_mem.latency_max = latency_max;
    u_llr_mem.error_pct   = error_pct;
    u_csi_mem.ready_pct   = ready_pct;
    u_csi_mem.valid_pct   = valid_pct;
    u_csi_mem.latency_max = latency_max;
    u_csi_mem.error_pct   = error_pct;
  endtask

  task automatic reset_for(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    outstanding.delete();
    for (int core = 0; core < CORES; core++) begin
      for (int bank_id = 0; bank_id < BANKS; bank_id++) begin
        scramble(core, bank_id);
      end
    end
  endtask

  // Hand-worked repetition cases on BG2, Zc 7, K' 40, Ncb 350 (320 positions
  // without filler), QPSK with +31 on stream 0 and -20 on stream 1. With
  // E = 6400 every position gets ten window visits of +31 then -20, which
  // saturates once: 11, 22, ... 99, then 127 - 20 = 107. With E = 3328 stream 1
  // starts 64 ranks after stream 0, so ranks 0-63, 64-127 and the rest end at
  // 86, 35 and 55.
  function automatic rr_case hand_case(int e);
    rr_case c;
    int values[5];
    c = new($sformatf("hand e=%0d", e));
    c.bg2 = 1;
    c.zc = 7;
    c.kprime = 40;
    c.k = 70;
    c.n = 350;
    c.ncb = 350;
    c.k0 = 0;
    c.e = e;
    c.qm = 2;
    c.scale = 256;
    c.csi_en = 0;
    values = (e == 6400) ? '{107, 107, 107, 107, 107} : '{86, 35, 55, 55, 55};
    for (int t = 0; t < e; t++) begin
      c.llr.push_back((t % 2 == 0) ? 8'd31 : 8'hec);
    end
    for (int col = 2; col < 52; col++) begin
      if (col < 6 || col > 9) begin
        c.exp_written[col] = 1'b1;
        for (int lane = 0; lane < c.zc; lane++) begin
          c.exp_bank[col].push_back(8'd0);
        end
      end
    end
    for (int p = 0; p < c.ncb; p++) begin
      int rank;
      if (p >= 26 && p < 56) continue;
      rank = (p < 26) ? p : p - 30;
      c.exp_bank[(p+14)/7][(p+14)%7] = 8'(values[rank/64]);
    end
    c.exp_top = 51;
    return c;
  endfunction

  function automatic void load(string files, ref rr_case cases[$]);
    string path;
    string why;
    int start = 0;
    for (int i = 0; i <= files.len(); i++) begin
      if (i == files.len() || files.getc(i) == ",") begin
        if (i > start) begin
          path = files.substr(start, i - 1);
          why  = read_rr(path, cases);
          if (why != "") begin
            $display("FAIL: %s", why);
            $fatal(1);
          end
        end
        start = i + 1;
      end
    end
  endfunction

  initial begin
    rr_case unit_cases[$];
    rr_case perf_cases[$];
    string  files;
    void'($urandom(SEED));
    void'($value$plusargs("watchdog=%d", watchdog));
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    cmd.cmd_valid = 1'b0;
    for (int core = 0; core < CORES; core++) begin
      for (int bank_id = 0; bank_id < BANKS; bank_id++) begin
        scramble(core, bank_id);
      end
    end

    if (!$value$plusargs("rr=%s", files)) begin
      $display("FAIL: no +rr=<files> given");
      $fatal(1);
    end
    load(files, unit_cases);
    unit_cases.push_back(hand_case(6400));
    unit_cases.push_back(hand_case(3328));
    if ($value$plusargs("perf=%s", files)) begin
      load(files, perf_cases);
    end
    $display("%0d blocks, %0d for fill time", unit_cases.size(), perf_cases.size());

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // every block, random latency, backpressure and error flags
    traffic("random");
    foreach (unit_cases[i]) begin
      repeat ($urandom_range(6)) @(negedge clk);
      issue(unit_cases[i].clone());
    end
    drain();
    $display("random traffic: %0d blocks checked, %0d errors", checked, errors);

    // reset with blocks in flight, then a command in the first cycle after it
    for (int round = 0; round < RESET_ROUNDS; round++) begin
      rr_case first;
      longint release_cycle;
      for (int i = 0; i < 3; i++) begin
        issue(unit_cases[$urandom_range(unit_cases.size()-1)].clone());
      end
      repeat ($urandom_range(40, 400)) @(negedge clk);
      reset_for(3 + round);
      first = unit_cases[$urandom_range(unit_cases.size()-1)].clone();
      present(first);
      rst_n = 1'b1;
      release_cycle = cycle;
      accepted(first);
      if (first.issued != release_cycle) begin
        report($sformatf("command taken %0d cycles after reset", first.issued - release_cycle));
      end
      drain();
    end
    $display("reset rounds: %0d blocks checked, %0d errors", checked, errors);

    // fill time without memory stalls, alone and back to back
    traffic("ideal");
    foreach (perf_cases[i]) begin
      longint start;
      longint first_fill;
      longint per_block;
      rr_case alone;
      alone = perf_cases[i].clone();
      issue(alone);
      start = alone.issued;
      done_cycles.delete();
      drain();
      first_fill = done_cycles[0] - start;
      done_cycles.delete();
      for (int n = 0; n < BACK_TO_BACK; n++) begin
        issue(perf_cases[i].clone());
      end
      drain();
      per_block = (done_cycles[BACK_TO_BACK-1] - done_cycles[0]) / (longint'(BACK_TO_BACK) - 1);
      $display(
          "fill time zc=%0d e=%0d qm=%0d: %0d cycles from command to done, %0d cycles per block back to back",
          perf_cases[i].zc, perf_cases[i].e, perf_cases[i].qm, first_fill, per_block);
    end

    if (errors != 0) begin
      $display("FAIL: %0d mismatches in %0d blocks", errors, checked);
      $fatal(1);
    end
    $display("%0d blocks checked", checked);
    $display("PASS");
    $finish;
  end

endmodule
