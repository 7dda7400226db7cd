module tb_encpath #(
    parameter bit SEG_CALC = 1'b0
);
  import uln_pkg::*;
  import encpath_tb_pkg::*;

  localparam int unsigned LANES = 384;
  localparam int unsigned WINDOW_W = 22;
  localparam logic [AXI_ADDR_W-1:0] MEM_BASE = 48'h5A5_0000_0000;
  localparam int unsigned PAYLOAD_MAX = 1 << 16;
  localparam int unsigned EXPECT_MAX = 1 << 17;
  localparam int unsigned MAX_CASES = 64;
  localparam longint unsigned TIMEOUT = 2_000_000;
  localparam int RESET_AFTER = 1200;
  localparam int PHASE_NORMAL = 0;
  localparam int PHASE_PERF = 1;
  localparam int PHASE_RESET_VICTIM = 2;
  localparam int PHASE_AFTER_RESET = 3;

  typedef struct {
    string name;
    int bg2;
    int rv;
    int qm;
    int layers;
    int lbrm;
    int tbs_lbrm;
    int tbs;
    int g;
    longint unsigned in_addr;
    longint unsigned out_addr;
    int payload_base;
    int expect_base;
    int expect_bytes;
    int kill_cycle;
    int err_read;
    int err_write;
    int end_status;
    int blocks;
    int block_lines;
    int phase;
    uln_blk_params_t params[$];
  } case_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  uln_blk_if blk ();
  uln_blk_if tb_blk ();
  uln_job_if job_if ();
  uln_dma_rd_if rd[1] ();
  uln_dma_wr_if wr[1] ();
  uln_job_done_if done ();

  uln_job_t slot_job[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] kill;
  logic [MAX_JOB_SLOTS-1:0] slot_error;
  logic [MAX_JOB_SLOTS-1:0] slot_busy;
  logic dma_idle;

  // AXI between the data mover and the memory model
  `include "uln_dma_tb_axi.svh"

  uln_enc_path #(
      .LANES(LANES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .blk(blk),
      .slot_job(slot_job),
      .kill(kill),
      .tb_rd(rd[0]),
      .coded_wr(wr[0]),
      .done(done)
  );

  // tokens from the segmentation unit itself, or from the case file
  if (SEG_CALC) begin : g_seg_calc
    uln_seg_calc #(
        .LANES(LANES)
    ) u_seg_calc (
        .clk(clk),
        .rst_n(rst_n),
        .job(job_if),
        .offset_bg1(5'd2),
        .retry_offset_bg1(5'd3),
        .offset_bg2(5'd3),
        .retry_offset_bg2(5'd2),
        .harq_stride(32'd0),
        .harq_format(HARQ_FMT_W'(0)),
        .kill(kill),
        .blk(blk)
    );
    assign tb_blk.ready = 1'b0;
  end else begin : g_case_tokens
    assign blk.valid = tb_blk.valid;
    assign blk.kind = tb_blk.kind;
    assign blk.slot = tb_blk.slot;
    assign blk.params = tb_blk.params;
    assign blk.llr_offset = tb_blk.llr_offset;
    assign blk.csi_offset = tb_blk.csi_offset;
    assign blk.end_status = tb_blk.end_status;
    assign tb_blk.ready = blk.ready;
    assign job_if.ready = 1'b0;
  end

  uln_dma_master #(
      .NUM_RD(1),
      .NUM_WR(1),
      .RD_ID_BASE(3),
      .WR_ID_BASE(5),
      .RD_BUSY_MASK(1'b1),
      .WR_BUSY_MASK(1'b1),
      .RD_BUF_BEATS({32'd64})
  ) u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .rd(rd),
      .wr(wr),
      `ULN_DMA_TB_M_AXI,
      .kill(kill),
      .slot_error(slot_error),
      .slot_busy(slot_busy),
      .idle(dma_idle)
  );

  // cases and expected bytes from the model
  case_t cases[MAX_CASES];
  int num_cases;
  logic [7:0] payload_mem[PAYLOAD_MAX];
  logic [7:0] expect_mem[EXPECT_MAX];

  longint unsigned cycle = 0;
  int errors = 0;
  int finished = 0;
  bit job_done[MAX_CASES];
  bit job_killed[MAX_CASES];
  longint unsigned job_start[MAX_CASES];
  longint unsigned job_end_cycle[MAX_CASES];
  longint unsigned first_beat[MAX_CASES];
  longint unsigned last_beat[MAX_CASES];
  int beats_seen[MAX_CASES];
  bit slot_free[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] kill_req;
  logic [MAX_JOB_SLOTS-1:0] error_seen;

  always @(posedge clk) cycle <= cycle + 1;

  // kill paths taken, for the log
  int flushes = 0;
  int skipped_tokens = 0;
  int skipped_blocks = 0;
  int dropped_groups = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_segment.build_state == 3'd4 && u_dut.u_segment.win_pop &&
          u_dut.u_segment.win_last[0]) begin
        flushes++;
      end
      if (u_dut.u_select.start_skip) skipped_blocks++;
      if (u_dut.u_segment.tok_take && u_dut.u_segment.tok_skip) skipped_tokens++;
      if (u_dut.beat_drop && u_dut.beat.group_first) dropped_groups++;
    end
  end

  function automatic void fail(input string text);
    errors++;
    $display("FAIL %s", text);
  endfunction

  task automatic read_cases(input string dir);
    int fd;
    string tag;
    int code;
    fd = $fopen({dir, "/encpath_cases.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/encpath_cases.txt", dir);
    code = $fscanf(fd, "%s %d", tag, num_cases);
    if (code != 2 || tag != "jobs" || num_cases > int'(MAX_CASES)) $fatal(1, "bad case header");
    for (int j = 0; j < num_cases; j++) begin
      int index;
      code = $fscanf(
          fd,
          "%s %d %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          tag,
          index,
          cases[j].name,
          cases[j].bg2,
          cases[j].rv,
          cases[j].qm,
          cases[j].layers,
          cases[j].lbrm,
          cases[j].tbs_lbrm,
          cases[j].tbs,
          cases[j].g,
          cases[j].in_addr,
          cases[j].out_addr,
          cases[j].payload_base,
          cases[j].expect_base,
          cases[j].expect_bytes,
          cases[j].kill_cycle,
          cases[j].err_read,
          cases[j].err_write,
          cases[j].end_status,
          cases[j].blocks,
          cases[j].block_lines,
          cases[j].phase
      );
      if (code != 23 || tag != "job" || index != j) $fatal(1, "bad job line %0d", j);
      for (int r = 0; r < cases[j].block_lines; r++) begin
        uln_blk_params_t p;
        int zc, set_idx, zc_a, zc_j, k_prime, k, n, ncb, k0, e, qm, in_block, crc24, block;
        int blocks, base;
        p = '0;
        code = $fscanf(
            fd,
            "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            tag,
            zc,
            set_idx,
            zc_a,
            zc_j,
            k_prime,
            k,
            n,
            ncb,
            k0,
            e,
            qm,
            in_block,
            crc24,
            block,
            blocks,
            base
        );
        if (code != 17 || tag != "blk") $fatal(1, "bad block line in job %0d", j);
        p.bg2 = cases[j].bg2[0];
        p.zc = ZC_W'(zc);
        p.set_idx = SET_W'(set_idx);
        p.zc_a = 4'(zc_a);
        p.zc_j = 3'(zc_j);
        p.k_prime = K_W'(k_prime);
        p.k = K_W'(k);
        p.n = N_W'(n);
        p.ncb = N_W'(ncb);
        p.k0 = N_W'(k0);
        p.e = E_W'(e);
        p.qm = 4'(qm);
        p.tb_crc_in_block = in_block[0];
        p.tb_crc24 = crc24[0];
        p.block = BLOCK_W'(block);
        p.blocks = BLOCK_W'(blocks);
        cases[j].params.push_back(p);
        cw_base[j][block] = base;
      end
    end
    $fclose(fd);
  endtask

  // memory access through the model's word array
  function automatic logic [7:0] mem_byte(input longint unsigned offset);
    logic [AXI_DATA_W-1:0] word;
    word = u_mem.mem[offset/AXI_BYTES];
    return word[8*(offset%AXI_BYTES)+:8];
  endfunction

  task automatic mem_write(input longint unsigned offset, input logic [7:0] value);
    logic [AXI_DATA_W-1:0] word;
    word = u_mem.mem[offset/AXI_BYTES];
    word[8*(offset%AXI_BYTES)+:8] = value;
    u_mem.mem[offset/AXI_BYTES] = word;
  endtask

  task automatic mark_error_pages(input longint unsigned offset, input int bytes);
    for (
        longint unsigned page = offset >> 12; page <= (offset + longint'(bytes)) >> 12; page++
    ) begin
      u_mem.error_page[page] = 1'b1;
    end
  endtask

  // front end: kill on request or after an error response, until the job reports done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_seen <= '0;
    end else begin
      error_seen <= (error_seen | slot_error) & ~((done.valid && done.ready) ?
          (MAX_JOB_SLOTS'(1) << done.slot) : '0);
    end
  end

  assign kill = kill_req | error_seen;

  // tokens change on the falling edge, and a transfer is seen through the flag sampled at the
  // rising edge, so a ready that changes with rst_n in the same step cannot be misread
  logic token_taken;
  logic job_taken;

  always @(posedge clk) begin
    token_taken <= tb_blk.valid && tb_blk.ready;
    job_taken   <= job_if.valid && job_if.ready;
  end

  // segmentation stand-in: block tokens until the slot is killed, then the job end
  task automatic run_job(input int j, input bit immediate);
    int slot;
    slot = -1;
    forever begin
      for (int s = 0; s < int'(MAX_JOB_SLOTS); s++) begin
        if (slot < 0 && slot_free[s]) slot = s;
      end
      if (slot >= 0) break;
      @(posedge clk);
    end
    slot_free[slot] = 1'b0;
    job_of_slot[slot] = j;
    slot_job[slot] = '0;
    slot_job[slot].desc.opcode = OP_ENCODE;
    slot_job[slot].desc.bg2 = cases[j].bg2[0];
    slot_job[slot].desc.rv = 2'(cases[j].rv);
    slot_job[slot].desc.qm = 4'(cases[j].qm);
    slot_job[slot].desc.layers_minus1 = 2'(cases[j].layers - 1);
    slot_job[slot].desc.lbrm_en = cases[j].lbrm[0];
    slot_job[slot].desc.tbs_lbrm = 32'(cases[j].tbs_lbrm);
    slot_job[slot].desc.tbs = 32'(cases[j].tbs);
    slot_job[slot].desc.g = 32'(cases[j].g);
    slot_job[slot].desc.in_addr = 64'(MEM_BASE) + 64'(cases[j].in_addr);
    slot_job[slot].desc.out_addr = 64'(MEM_BASE) + 64'(cases[j].out_addr);
    slot_job[slot].desc.max_iter = 6'd8;
    // a refused case carries a modulation order the segmentation unit rejects
    if (SEG_CALC && cases[j].end_status != ST_OK) slot_job[slot].desc.qm = 4'd3;
    job_start[j] = cycle;
    if (cases[j].kill_cycle != 0) begin
      fork
        begin
          automatic int s = slot;
          automatic int jj = j;
          repeat (cases[jj].kill_cycle) @(posedge clk);
          // the kill rises after the edge, as a register in the front end drives it
          if (!job_done[jj]) begin
            kill_req[s] <= 1'b1;
            job_killed[jj] = 1'b1;
          end
        end
      join_none
    end
    if (SEG_CALC) begin
      @(negedge clk);
      job_if.valid = 1'b1;
      job_if.slot  = SLOT_W'(slot);
      job_if.job   = slot_job[slot];
      do @(negedge clk); while (!job_taken);
      job_if.valid = 1'b0;
      return;
    end
    foreach (cases[j].params[r]) begin
      if (kill[slot]) break;
      if (!(immediate && r == 0)) begin
        repeat ($urandom_range(12)) @(negedge clk);
      end
      send_token(TOK_BLOCK, slot, cases[j].params[r], ST_OK, immediate && r == 0);
    end
    begin
      uln_blk_params_t last;
      last = '0;
      last.blocks = BLOCK_W'(cases[j].blocks);
      repeat ($urandom_range(4)) @(negedge clk);
      send_token(TOK_JOB_END, slot, last, 8'(cases[j].end_status), 1'b0);
    end
  endtask

  task automatic send_token(input uln_tok_kind_e kind, input int slot,
                            input uln_blk_params_t params, input logic [7:0] end_status,
                            input bit now);
    if (!now) @(negedge clk);
    tb_blk.valid = 1'b1;
    tb_blk.kind = kind;
    tb_blk.slot = SLOT_W'(slot);
    tb_blk.params = params;
    tb_blk.end_status = end_status;
    do @(negedge clk); while (!token_taken);
    tb_blk.valid = 1'b0;
  endtask

  task automatic load_job(input int j);
    for (int i = 0; i < cases[j].tbs / 8; i++) begin
      mem_write(cases[j].in_addr + longint'(i), payload_mem[cases[j].payload_base+i]);
    end
    for (int i = -1; i <= cases[j].expect_bytes; i++) begin
      mem_write(cases[j].out_addr + longint'(i), 8'hA5);
    end
    if (cases[j].err_read != 0) mark_error_pages(cases[j].in_addr, cases[j].tbs / 8);
    if (cases[j].err_write != 0) mark_error_pages(cases[j].out_addr, cases[j].expect_bytes);
  endtask

  // block parameters from the segmentation unit against the model's
  int param_errors = 0;

  function automatic void compare_field(input string name, input int block, input string field,
                                        input longint got, input longint want);
    if (got != want) begin
      param_errors++;
      fail($sformatf(
           "%s block %0d: segmentation gives %s %0d, model %0d", name, block, field, got, want));
    end
  endfunction

  always @(posedge clk) begin
    if (SEG_CALC && rst_n && blk.valid && blk.ready && blk.kind == TOK_BLOCK) begin
      automatic int j = job_of_slot[blk.slot];
      automatic int r = int'(blk.params.block);
      automatic uln_blk_params_t got = blk.params;
      automatic uln_blk_params_t want;
      if (r >= cases[j].params.size()) begin
        fail($sformatf("%s: block token %0d of %0d", cases[j].name, r, cases[j].params.size()));
      end else begin
        want = cases[j].params[r];
        compare_field(cases[j].name, r, "bg2", got.bg2, want.bg2);
        compare_field(cases[j].name, r, "zc", got.zc, want.zc);
        compare_field(cases[j].name, r, "set", got.set_idx, want.set_idx);
        compare_field(cases[j].name, r, "zc_a 2^zc_j", longint'(got.zc_a) << got.zc_j, want.zc);
        compare_field(cases[j].name, r, "k_prime", got.k_prime, want.k_prime);
        compare_field(cases[j].name, r, "k", got.k, want.k);
        compare_field(cases[j].name, r, "n", got.n, want.n);
        compare_field(cases[j].name, r, "ncb", got.ncb, want.ncb);
        compare_field(cases[j].name, r, "k0", got.k0, want.k0);
        compare_field(cases[j].name, r, "e", got.e, want.e);
        compare_field(cases[j].name, r, "qm", got.qm, want.qm);
        compare_field(cases[j].name, r, "tb_crc_in_block", got.tb_crc_in_block,
                      want.tb_crc_in_block);
        compare_field(cases[j].name, r, "tb_crc24", got.tb_crc24, want.tb_crc24);
        compare_field(cases[j].name, r, "blocks", got.blocks, want.blocks);
      end
    end
  end

  // coded-bit beats per job
  always @(posedge clk) begin
    if (rst_n && wr[0].dat_valid && wr[0].dat_ready) begin
      automatic int j = job_of_slot[wr[0].req_slot];
      if (beats_seen[j] == 0) first_beat[j] = cycle;
      last_beat[j] = cycle;
      beats_seen[j]++;
    end
  end

  // job results
  logic done_ready;

  always @(negedge clk) done_ready <= $urandom_range(99) < 80;

  assign done.ready = rst_n && done_ready;

  always @(posedge clk) begin
    if (rst_n && done.valid && done.ready) begin
      automatic int slot = int'(done.slot);
      automatic int j = job_of_slot[slot];
      automatic uln_job_result_t res = done.result;
      automatic int killed = job_killed[j] || cases[j].err_read != 0 || cases[j].err_write != 0;
      job_done[j] = 1'b1;
      job_end_cycle[j] = cycle;
      finished++;
      if (res.blocks != 8'(cases[j].blocks) &&
          !(SEG_CALC && res.status != ST_OK && res.blocks == '0)) begin
        fail($sformatf("%s: blocks %0d, expected %0d", cases[j].name, res.blocks, cases[j].blocks));
      end
      if (res.tb_crc_ok || res.retry_used || res.blocks_failed != 0 || res.iter_max != 0 ||
          res.iter_total != 0) begin
        fail($sformatf("%s: decode-only result fields are not zero", cases[j].name));
      end
      if (cases[j].end_status != ST_OK) begin
        if (res.status != 8'(cases[j].end_status)) begin
          fail($sformatf(
               "%s: status %02x, expected %02x", cases[j].name, res.status, cases[j].end_status));
        end else begin
          $display("ok   %-28s refused, status %02x", cases[j].name, res.status);
        end
      end else if (res.status == ST_OK) begin
        if (cases[j].err_read != 0) begin
          fail($sformatf("%s: status OK after a payload read error", cases[j].name));
        end else if (cases[j].err_write == 0) begin
          automatic int bad = 0;
          for (int i = 0; i < cases[j].expect_bytes; i++) begin
            if (mem_byte(
                    cases[j].out_addr + longint'(i)
                ) !== expect_mem[cases[j].expect_base+i]) begin
              if (bad < 4) begin
                $display("  %s byte %0d: %02x, model %02x", cases[j].name, i, mem_byte(
                         cases[j].out_addr + longint'(i)), expect_mem[cases[j].expect_base+i]);
              end
              bad++;
            end
          end
          if (mem_byte(
                  cases[j].out_addr - 1
              ) != 8'hA5 || mem_byte(
                  cases[j].out_addr + longint'(cases[j].expect_bytes)
              ) != 8'hA5) begin
            bad++;
            $display("  %s: a byte outside the output buffer was written", cases[j].name);
          end
          if (bad != 0) begin
            fail($sformatf("%s: %0d output bytes differ from the model", cases[j].name, bad));
          end else begin
            $display("ok   %-28s G %6d bits, %3d blocks, %0d cycles", cases[j].name, cases[j].g,
                     cases[j].blocks, cycle - job_start[j]);
          end
        end
      end else if (!killed) begin
        fail($sformatf("%s: status %02x for a job that was not killed", cases[j].name, res.status));
      end else if (res.status != ST_ABORTED && res.status != ST_BUS_ERROR) begin
        fail($sformatf("%s: status %02x for a killed job", cases[j].name, res.status));
      end else begin
        $display("ok   %-28s killed, status %02x", cases[j].name, res.status);
      end
      kill_req[slot] <= 1'b0;
      slot_free[slot] = 1'b1;
    end
  end

  task automatic report_throughput(input int j);
    $display(
        "throughput %s: %0d coded bits in %0d cycles from first token to result, %.1f bits per cycle",
        cases[j].name, cases[j].g, job_end_cycle[j] - job_start[j],
        real'(cases[j].g) / real'(job_end_cycle[j] - job_start[j]));
    $display(
        "throughput %s: %0d write beats in %0d cycles, %.1f bits per cycle, one beat per %.1f cycles",
        cases[j].name, beats_seen[j], last_beat[j] - first_beat[j] + 1,
        real'(cases[j].g) / real'(last_beat[j] - first_beat[j] + 1),
        real'(last_beat[j] - first_beat[j] + 1) / real'(beats_seen[j]));
  endtask

  initial begin
    string dir;
    int expected;
    if (!$value$plusargs("cases=%s", dir)) $fatal(1, "+cases=<dir> is required");
    read_cases(dir);
    $readmemh({dir, "/encpath_payload.hex"}, payload_mem);
    $readmemh({dir, "/encpath_expect.hex"}, expect_mem);
    $readmemh({dir, "/encpath_cw.hex"}, cw_mem);
    for (int s = 0; s < int'(MAX_JOB_SLOTS); s++) begin
      slot_free[s] = 1'b1;
      slot_job[s]  = '0;
    end
    kill_req = '0;
    tb_blk.valid = 1'b0;
    tb_blk.kind = TOK_BLOCK;
    tb_blk.slot = '0;
    tb_blk.params = '0;
    tb_blk.llr_offset = '0;
    tb_blk.csi_offset = '0;
    tb_blk.end_status = '0;
    job_if.valid = 1'b0;
    job_if.slot = '0;
    job_if.job = '0;
    for (int j = 0; j < num_cases; j++) begin
      load_job(j);
    end
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // every ordinary case back to back on random memory latency and backpressure
    expected = 0;
    for (int j = 0; j < num_cases; j++) begin
      if (cases[j].phase == PHASE_NORMAL) begin
        run_job(j, 1'b0);
        expected++;
      end
    end
    while (finished < expected) @(posedge clk);

    // throughput cases, each alone, memory always ready
    u_mem.ar_ready_pct = 100;
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct  = 100;
    u_mem.r_busy_pct   = 0;
    u_mem.b_busy_pct   = 0;
    for (int j = 0; j < num_cases; j++) begin
      if (cases[j].phase == PHASE_PERF) begin
        repeat (20) @(posedge clk);
        run_job(j, 1'b0);
        expected++;
        while (!job_done[j]) @(posedge clk);
        report_throughput(j);
      end
    end

    // reset in mid-traffic, then the next job's first token in the first cycle after it
    for (int j = 0; j < num_cases; j++) begin
      if (cases[j].phase == PHASE_RESET_VICTIM) begin
        run_job(j, 1'b0);
        repeat (RESET_AFTER) @(posedge clk);
        if (job_done[j]) fail($sformatf("%s finished before the reset", cases[j].name));
        $display("reset   %-28s after %0d write beats", cases[j].name, beats_seen[j]);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (10) @(negedge clk);
        for (int s = 0; s < int'(MAX_JOB_SLOTS); s++) begin
          slot_free[s] = 1'b1;
        end
        kill_req = '0;
        rst_n = 1'b1;
        for (int k = 0; k < num_cases; k++) begin
          if (cases[k].phase == PHASE_AFTER_RESET) begin
            automatic int kk = k;
            fork
              run_job(kk, 1'b1);
            join_none
            expected++;
            @(negedge clk);
            if (!SEG_CALC && !token_taken)
              fail("the first token after reset was not taken at once");
          end
        end
      end
    end
    while (finished < expected) @(posedge clk);
    repeat (50) @(posedge clk);
    if (load_errors != 0) fail($sformatf("%0d encoder load errors", load_errors));
    if (finished != expected) fail($sformatf("%0d results for %0d jobs", finished, expected));
    if (u_mem.address_faults != 0) fail("access outside the memory window");
    $display(
        "%0d job-end payload flushes, kill paths: %0d blocks skipped before encoding, %0d after, %0d write groups dropped",
        flushes, skipped_tokens, skipped_blocks, dropped_groups);
    $display("%0d jobs, %0d blocks checked at the encoder load (stand-in only), %0d errors",
             finished, loaded_blocks, errors);
    if (errors == 0) $display("PASS");
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("FAIL timeout with %0d of %0d jobs finished", finished, num_cases);
    for (int j = 0; j < num_cases; j++) begin
      if (!job_done[j]) $display("  waiting: %s", cases[j].name);
    end
    $fatal(1, "timeout");
  end

endmodule
