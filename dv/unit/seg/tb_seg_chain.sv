module tb_seg_chain;
  import uln_pkg::*;

  parameter int NUM_CORES = 1;
  localparam int LANES = 384;
  localparam int MAX_JOBS = 256;
  localparam int MAX_CB = 16;
  localparam int MAX_A = 40960;
  localparam int WATCHDOG_CYCLES = 3000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int seed = 5;
  int errors = 0;
  bit fast = 0;

  // mutant runs stop at the first failed check
  bit first_fail = $test$plusargs("first_fail");

  function automatic void count_error();
    errors++;
    if (first_fail) $fatal(1, "stopped at the first failed check");
  endfunction

  always #5 clk = ~clk;

  function automatic bit chance(int percent);
    seed = seed + 1;
    return ($urandom(seed) % 100) < percent;
  endfunction

  function automatic int pick(int low, int high);
    seed = seed + 1;
    return low + int'($urandom(seed) % (high - low + 1));
  endfunction

  // job table read from the case file
  int num_jobs;
  int j_bg2[MAX_JOBS];
  int j_rv[MAX_JOBS];
  int j_qm[MAX_JOBS];
  int j_layers_minus1[MAX_JOBS];
  int j_report[MAX_JOBS];
  int j_tbs[MAX_JOBS];
  int j_g[MAX_JOBS];
  int j_max_iter[MAX_JOBS];
  int j_kill[MAX_JOBS];
  longint unsigned j_out_addr[MAX_JOBS];
  longint unsigned j_report_addr[MAX_JOBS];
  longint unsigned j_in_addr[MAX_JOBS];
  longint unsigned j_csi_addr[MAX_JOBS];
  int s_c[MAX_JOBS];
  int s_k_prime[MAX_JOBS];
  int s_zc[MAX_JOBS];
  int s_status[MAX_JOBS];
  int s_tb_ok[MAX_JOBS];
  int s_failed[MAX_JOBS];
  int s_iter_max[MAX_JOBS];
  int s_iter_total[MAX_JOBS];
  int s_retry[MAX_JOBS];
  int b_e[MAX_JOBS][MAX_CB];
  longint unsigned b_llr[MAX_JOBS][MAX_CB];
  longint unsigned b_csi[MAX_JOBS][MAX_CB];
  int b_iter[MAX_JOBS][MAX_CB];
  int b_syn[MAX_JOBS][MAX_CB];
  int b_crc[MAX_JOBS][MAX_CB];
  int b_retried[MAX_JOBS][MAX_CB];
  logic [KCB_BG1-1:0] b_bits[MAX_JOBS][MAX_CB];
  logic [MAX_A-1:0] payload[MAX_JOBS];

  initial begin
    int fd;
    string path;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("FAIL: no +cases= file given");
      $fatal(1);
    end
    fast = $test$plusargs("fast");
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", path);
      $fatal(1);
    end
    void'($fscanf(fd, "%d", num_jobs));
    for (int j = 0; j < num_jobs; j++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %h %h %h %h",
          j_bg2[j],
          j_rv[j],
          j_qm[j],
          j_layers_minus1[j],
          j_report[j],
          j_tbs[j],
          j_g[j],
          j_max_iter[j],
          j_kill[j],
          j_out_addr[j],
          j_report_addr[j],
          j_in_addr[j],
          j_csi_addr[j]
      ));
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d",
          s_c[j],
          s_k_prime[j],
          s_zc[j],
          s_status[j],
          s_tb_ok[j],
          s_failed[j],
          s_iter_max[j],
          s_iter_total[j],
          s_retry[j]
      ));
      if (s_c[j] > MAX_CB || j_tbs[j] > MAX_A) begin
        $display("FAIL: job %0d is larger than the testbench tables", j);
        $fatal(1);
      end
      for (int r = 0; r < s_c[j]; r++) begin
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %h",
            b_e[j][r],
            b_llr[j][r],
            b_csi[j][r],
            b_iter[j][r],
            b_syn[j][r],
            b_crc[j][r],
            b_retried[j][r],
            b_bits[j][r]
        ));
      end
      void'($fscanf(fd, "%h", payload[j]));
    end
    $fclose(fd);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // design
  uln_job_if job ();
  uln_blk_if blk ();
  uln_fill_if fill ();
  uln_core_if #(.LANES(LANES)) core[NUM_CORES] ();
  uln_cb_if #(.LANES(LANES)) cb ();
  uln_dma_wr_if wr[2] ();
  uln_job_done_if done ();
  uln_job_t slot_job[MAX_JOB_SLOTS];
  logic [MAX_JOB_SLOTS-1:0] kill;

  uln_seg_calc #(
      .LANES(LANES)
  ) u_calc (
      .clk(clk),
      .rst_n(rst_n),
      .job(job),
      .offset_bg1(5'd2),
      .retry_offset_bg1(5'd1),
      .offset_bg2(5'd2),
      .retry_offset_bg2(5'd1),
      .harq_stride(32'h0010_0000),
      .harq_format(HARQ_FMT_W'(0)),
      .kill(kill),
      .blk(blk)
  );

  uln_dec_seq #(
      .LANES(LANES),
      .NUM_CORES(NUM_CORES)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .blk(blk),
      .slot_job(slot_job),
      .kill(kill),
      .fill(fill),
      .core(core),
      .cb(cb)
  );

  uln_cb_concat #(
      .LANES(LANES)
  ) u_concat (
      .clk(clk),
      .rst_n(rst_n),
      .cb(cb),
      .slot_job(slot_job),
      .kill(kill),
      .out_wr(wr[0]),
      .report_wr(wr[1]),
      .done(done)
  );

  // slots
  int slot_job_index[MAX_JOB_SLOTS];
  bit slot_busy[MAX_JOB_SLOTS];
  bit slot_killed[MAX_JOB_SLOTS];
  bit job_killed[MAX_JOBS];
  int slot_fills[MAX_JOB_SLOTS];
  int jobs_done;
  int jobs_killed = 0;
  int outstanding[2][MAX_JOB_SLOTS];

  function automatic uln_job_t make_job(int j);
    uln_job_t entry;
    entry = '0;
    entry.desc.opcode = OP_DECODE;
    entry.desc.bg2 = 1'(j_bg2[j]);
    entry.desc.rv = 2'(j_rv[j]);
    entry.desc.qm = 4'(j_qm[j]);
    entry.desc.layers_minus1 = 2'(j_layers_minus1[j]);
    entry.desc.report_en = 1'(j_report[j]);
    entry.desc.csi_en = 1'(j % 2);
    entry.desc.tbs = 32'(j_tbs[j]);
    entry.desc.g = 32'(j_g[j]);
    entry.desc.max_iter = 6'(j_max_iter[j]);
    entry.desc.scale = 12'(j + 7);
    entry.desc.tag = 32'(j);
    entry.desc.out_addr = j_out_addr[j];
    entry.desc.report_addr = j_report_addr[j];
    entry.desc.in_addr = j_in_addr[j];
    entry.desc.csi_addr = j_csi_addr[j];
    return entry;
  endfunction

  task automatic raise_kill(int slot);
    if (!slot_killed[slot]) begin
      slot_killed[slot] = 1;
      job_killed[slot_job_index[slot]] = 1;
      jobs_killed++;
      kill[slot] <= 1'b1;
    end
  endtask

  // dispatch in order, a slot is reused once its job is done
  initial begin
    job.valid = 1'b0;
    job.slot = '0;
    job.job = '0;
    kill = '0;
    jobs_done = 0;
    for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
      slot_job[s] = '0;
      slot_busy[s] = 0;
      slot_killed[s] = 0;
      outstanding[0][s] = 0;
      outstanding[1][s] = 0;
    end
    wait (rst_n);
    @(posedge clk);
    for (int j = 0; j < num_jobs; j++) begin
      int slot;
      slot = j % MAX_JOB_SLOTS;
      while (slot_busy[slot]) @(posedge clk);
      slot_busy[slot] = 1;
      slot_fills[slot] = 0;
      slot_job_index[slot] = j;
      slot_job[slot] <= make_job(j);
      repeat (pick(1, 3)) @(posedge clk);
      job.valid <= 1'b1;
      job.slot  <= SLOT_W'(slot);
      job.job   <= make_job(j);
      // ready is sampled mid-cycle, the handshake is the next rising edge
      do @(negedge clk); while (!job.ready);
      @(posedge clk);
      job.valid <= 1'b0;
      if (j_kill[j] == 101) begin
        raise_kill(slot);
      end
    end
  end

  // input path stand-in
  typedef struct {
    int core;
    int bank;
    int slot;
    int block;
    longint unsigned due;
  } fill_t;

  fill_t fills[$];
  bit bank_loaded[2][2];
  int loaded_slot[2][2];
  int loaded_job[2][2];
  int loaded_block[2][2];
  logic [COL_W-1:0] loaded_top[2][2];
  logic [MAX_COLS-1:0] loaded_written[2][2];

  always @(posedge clk) begin
    if (!rst_n) begin
      fill.cmd_ready  <= 1'b0;
      fill.done_valid <= 1'b0;
    end else begin
      fill.done_valid <= 1'b0;
      if (fill.cmd_valid && fill.cmd_ready) begin
        fill_t entry;
        int j;
        int r;
        j = slot_job_index[fill.cmd_slot];
        r = int'(fill.cmd_params.block);
        if (fill.cmd_llr_addr != AXI_ADDR_W'(j_in_addr[j] + b_llr[j][r]) ||
            fill.cmd_csi_addr != AXI_ADDR_W'(j_csi_addr[j] + b_csi[j][r]) ||
            int'(fill.cmd_params.e) != b_e[j][r] || fill.cmd_csi_en != 1'(j % 2) ||
            fill.cmd_scale != 12'(j + 7)) begin
          $display("job %0d block %0d: fill command addresses or E wrong", j, r);
          count_error();
        end
        // a loaded bank may be filled again only when its block was dropped for a kill
        if (bank_loaded[fill.cmd_core][fill.cmd_bank] &&
            !job_killed[loaded_job[fill.cmd_core][fill.cmd_bank]]) begin
          $display("job %0d block %0d: fill into a loaded bank", j, r);
          count_error();
        end
        entry.core  = int'(fill.cmd_core);
        entry.bank  = int'(fill.cmd_bank);
        entry.slot  = int'(fill.cmd_slot);
        entry.block = r;
        entry.due   = cycle + longint'(pick(4, 80));
        fills.push_back(entry);
        slot_fills[fill.cmd_slot]++;
        if (j_kill[j] >= 1 && j_kill[j] <= 3 && slot_fills[fill.cmd_slot] == j_kill[j]) begin
          raise_kill(int'(fill.cmd_slot));
        end
      end
      if (fills.size() != 0 && fills[0].due <= cycle) begin
        fill_t entry;
        logic [COL_W-1:0] top;
        logic [MAX_COLS-1:0] written;
        entry = fills.pop_front();
        top = COL_W'(pick(0, 67));
        written = MAX_COLS'({$urandom(seed), $urandom(seed + 1), $urandom(seed + 2)});
        fill.done_valid <= 1'b1;
        fill.done_core <= 1'(entry.core);
        fill.done_bank <= 1'(entry.bank);
        fill.done_top_col <= top;
        fill.done_written <= written;
        bank_loaded[entry.core][entry.bank] = 1;
        loaded_slot[entry.core][entry.bank] = entry.slot;
        loaded_job[entry.core][entry.bank] = slot_job_index[entry.slot];
        loaded_block[entry.core][entry.bank] = entry.block;
        loaded_top[entry.core][entry.bank] = top;
        loaded_written[entry.core][entry.bank] = written;
      end
      fill.cmd_ready <= chance(60);
    end
  end

  // decoder core stand-ins
  for (genvar k = 0; k < NUM_CORES; k++) begin : g_core
    typedef struct {
      int bank;
      int slot;
      int block;
    } start_t;

    start_t starts[$];
    logic [KCB_BG1-1:0] result_bits;
    int result_zc;

    initial begin
      core[k].start_ready = 1'b0;
      core[k].bank_release = 1'b0;
      core[k].bank_release_id = 1'b0;
      core[k].res_valid = 1'b0;
      core[k].res_slot = '0;
      core[k].res_block = '0;
      core[k].res_status = '0;
    end

    always @(posedge clk) begin
      if (rst_n) begin
        core[k].start_ready <= chance(50);
        if (core[k].start_valid && core[k].start_ready) begin
          start_t entry;
          int bank;
          bank = int'(core[k].start_bank);
          if (!bank_loaded[k][bank] || loaded_slot[k][bank] != int'(core[k].start_slot) ||
              loaded_block[k][bank] != int'(core[k].start_params.block) ||
              loaded_top[k][bank] != core[k].start_top_col ||
              loaded_written[k][bank] != core[k].start_written) begin
            $display("core %0d: start does not match the loaded bank %0d", k, bank);
            count_error();
          end
          entry.bank  = bank;
          entry.slot  = int'(core[k].start_slot);
          entry.block = int'(core[k].start_params.block);
          starts.push_back(entry);
        end
        if (core[k].res_rd_en) begin
          logic [LANES-1:0] lanes;
          int col;
          col = int'(core[k].res_rd_col);
          for (int lane = 0; lane < LANES; lane++) begin
            if (lane < result_zc && col * result_zc + lane < KCB_BG1) begin
              lanes[lane] = result_bits[col*result_zc+lane];
            end else begin
              lanes[lane] = 1'($urandom(seed + lane));
            end
          end
          core[k].res_rd_data <= lanes;
          if (!core[k].res_valid) begin
            $display("core %0d: result read with no result held", k);
            count_error();
          end
        end
        if (core[k].res_done) begin
          if (!core[k].res_valid) begin
            $display("core %0d: result freed twice", k);
            count_error();
          end
          core[k].res_valid <= 1'b0;
        end
      end
    end

    // one block at a time, the result buffer must be free before the next result
    initial begin
      wait (rst_n);
      forever begin
        start_t entry;
        int j;
        uln_blk_status_t status;
        while (starts.size() == 0) @(posedge clk);
        entry = starts.pop_front();
        repeat (pick(10, 150)) @(posedge clk);
        while (core[k].res_valid) @(posedge clk);
        j = slot_job_index[entry.slot];
        status = '0;
        status.iterations = ITER_W'(b_iter[j][entry.block]);
        status.syndrome_ok = 1'(b_syn[j][entry.block]);
        status.crc_ok = 1'(b_crc[j][entry.block]);
        status.retried = 1'(b_retried[j][entry.block]);
        status.dropped = kill[entry.slot];
        result_bits <= b_bits[j][entry.block];
        result_zc <= s_zc[j];
        core[k].res_valid <= 1'b1;
        core[k].res_slot <= SLOT_W'(entry.slot);
        core[k].res_block <= BLOCK_W'(entry.block);
        core[k].res_status <= status;
        core[k].bank_release <= 1'b1;
        core[k].bank_release_id <= 1'(entry.bank);
        bank_loaded[k][entry.bank] = 0;
        @(posedge clk);
        core[k].bank_release <= 1'b0;
      end
    end
  end

  // memory model behind the two write clients, done pulses in request order
  byte unsigned memory[longint unsigned];

  for (genvar w = 0; w < 2; w++) begin : g_wr
    typedef struct {
      longint unsigned addr;
      int len;
      int slot;
      int received;
      longint unsigned due;
      bit complete;
    } request_t;

    request_t requests[$];

    initial begin
      wr[w].req_ready  = 1'b0;
      wr[w].dat_ready  = 1'b0;
      wr[w].done_valid = 1'b0;
      wr[w].done_error = 1'b0;
    end

    always @(posedge clk) begin
      if (rst_n) begin
        wr[w].done_valid <= 1'b0;
        if (wr[w].req_valid && wr[w].req_ready) begin
          request_t entry;
          int j;
          longint unsigned low;
          longint unsigned high;
          j = slot_job_index[wr[w].req_slot];
          entry.addr = 64'(wr[w].req_addr);
          entry.len = int'(wr[w].req_len);
          entry.slot = int'(wr[w].req_slot);
          entry.received = 0;
          entry.complete = 0;
          entry.due = 0;
          low = (w == 0) ? j_out_addr[j] : j_report_addr[j];
          high = low + ((w == 0) ? longint'(j_tbs[j]) / 8 : longint'(4 * s_c[j]));
          low = low & 64'hFFFF_FFFF_FFFF;
          high = high & 64'hFFFF_FFFF_FFFF;
          if (entry.len == 0 || entry.addr < low || entry.addr + longint'(entry.len) > high) begin
            $display("client %0d job %0d: write %x+%0d outside its buffer", w, j, entry.addr,
                     entry.len);
            count_error();
          end
          requests.push_back(entry);
          outstanding[w][entry.slot]++;
          if (w == 0 && j_kill[j] == 100) begin
            raise_kill(entry.slot);
          end
        end
        if (wr[w].dat_valid && wr[w].dat_ready) begin
          int index;
          index = -1;
          for (int i = 0; i < requests.size(); i++) begin
            if (index < 0 && !requests[i].complete) begin
              index = i;
            end
          end
          if (index < 0) begin
            $display("client %0d: data beat with no request", w);
            count_error();
          end else begin
            int count;
            count = int'(wr[w].dat_count);
            if ((!wr[w].dat_last && count != AXI_BYTES) || count == 0) begin
              $display("client %0d: beat of %0d bytes inside a request", w, count);
              count_error();
            end
            for (int i = 0; i < count; i++) begin
              memory[requests[index].addr+64'(requests[index].received+i)] = wr[w].dat_data[8*i+:8];
            end
            requests[index].received += count;
            if (wr[w].dat_last) begin
              if (requests[index].received != requests[index].len) begin
                $display("client %0d: request of %0d bytes got %0d", w, requests[index].len,
                         requests[index].received);
                count_error();
              end
              requests[index].complete = 1;
              requests[index].due = cycle + longint'(pick(1, 60));
            end
          end
        end
        if (requests.size() != 0 && requests[0].complete && requests[0].due <= cycle) begin
          request_t entry;
          entry = requests.pop_front();
          outstanding[w][entry.slot]--;
          wr[w].done_valid <= 1'b1;
        end
        wr[w].req_ready <= fast || chance(70);
        wr[w].dat_ready <= fast || chance(80);
      end
    end
  end

  // completion side
  always @(posedge clk) begin
    if (!rst_n) begin
      done.ready <= 1'b0;
    end else begin
      done.ready <= fast || chance(70);
      if (done.valid && done.ready) begin
        int slot;
        int j;
        uln_job_result_t result;
        slot = int'(done.slot);
        j = slot_job_index[slot];
        result = done.result;
        if (!slot_busy[slot]) begin
          $display("completion for idle slot %0d", slot);
          count_error();
        end
        if (outstanding[0][slot] != 0 || outstanding[1][slot] != 0) begin
          $display("job %0d: completion with writes outstanding", j);
          count_error();
        end
        // a kill that comes after the job end passed the concatenator can leave any status,
        // the front end overrides it
        if (slot_killed[slot]) begin
          if (result.status != ST_ABORTED && result.status != 8'(s_status[j])) begin
            $display("job %0d: killed job completed with status %02x", j, result.status);
            count_error();
          end
        end else begin
          if (result.status != 8'(s_status[j]) || result.tb_crc_ok != 1'(s_tb_ok[j]) ||
              result.blocks != 8'(s_c[j]) || result.blocks_failed != 8'(s_failed[j]) ||
              result.iter_max != 8'(s_iter_max[j]) || result.iter_total != 32'(s_iter_total[j]) ||
              result.retry_used != 1'(s_retry[j])) begin
            $display("job %0d: result %p differs from the model", j, result);
            count_error();
          end
          for (int i = 0; i < j_tbs[j] / 8; i++) begin
            longint unsigned addr;
            addr = (j_out_addr[j] + longint'(i)) & 64'hFFFF_FFFF_FFFF;
            if (!memory.exists(addr) || memory[addr] != payload[j][8*i+:8]) begin
              $display("job %0d: payload byte %0d wrong", j, i);
              count_error();
              break;
            end
          end
          if (j_report[j] != 0) begin
            for (int r = 0; r < s_c[j]; r++) begin
              logic [31:0] word;
              logic [31:0] expect_word;
              longint unsigned addr;
              addr = (j_report_addr[j] + longint'(4 * r)) & 64'hFFFF_FFFF_FFFF;
              for (int i = 0; i < 4; i++) begin
                word[8*i+:8] = memory.exists(addr + longint'(i)) ? memory[addr+longint'(i)] : 8'hxx;
              end
              expect_word = 32'(b_iter[j][r]) | (32'(b_syn[j][r]) << 8) |
                  (32'(b_crc[j][r]) << 9) | (32'(b_retried[j][r]) << 10);
              if (word !== expect_word) begin
                $display("job %0d: report %0d is %08x, expected %08x", j, r, word, expect_word);
                count_error();
              end
            end
          end
        end
        kill[slot] <= 1'b0;
        slot_killed[slot] = 0;
        slot_busy[slot]   = 0;
        jobs_done++;
      end
    end
  end


  // how the dropped blocks left the pipeline
  int dropped_by_core;
  int dropped_by_sequencer;

  initial begin
    dropped_by_core = 0;
    dropped_by_sequencer = 0;
  end

  always @(posedge clk) begin
    if (rst_n && cb.item_valid && cb.item_ready && !cb.item_end && cb.item_status.dropped) begin
      if (cb.item_held) begin
        dropped_by_core++;
      end else begin
        dropped_by_sequencer++;
      end
    end
  end

  // payload rate of the concatenator, from taking a block to freeing its result buffer
  longint unsigned rate_start;
  int rate_bits;
  real rate_min;
  int rate_blocks;

  initial begin
    rate_bits = 0;
    rate_min = 1.0e9;
    rate_blocks = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (cb.item_valid && cb.item_ready && !cb.item_end && cb.item_held &&
          !cb.item_status.dropped && !kill[cb.item_slot] && cb.item_params.zc >= 128 &&
          cb.item_params.k_prime >= 2000) begin
        rate_start = cycle;
        rate_bits  = int'(cb.item_params.k_prime) - (cb.item_params.tb_crc_in_block ? 0 : 24);
      end
      if (cb.res_done && rate_bits != 0) begin
        real rate;
        rate = real'(rate_bits) / real'(cycle - rate_start);
        if (rate < rate_min) begin
          rate_min = rate;
        end
        rate_blocks++;
        rate_bits = 0;
      end
    end
  end

  initial begin
    wait (rst_n);
    wait (jobs_done == num_jobs && num_jobs > 0);
    if (rate_blocks != 0) begin
      $display("payload rate over %0d blocks with Zc >= 128: at least %0.1f bits per cycle",
               rate_blocks, rate_min);
      if (fast && rate_min < 64.0) begin
        $display("payload rate below 64 bits per cycle");
        count_error();
      end
    end
    repeat (10) @(posedge clk);
    $display("%0d jobs, %0d killed, %0d cores, %0d cycles", num_jobs, jobs_killed, NUM_CORES,
             cycle);
    $display("blocks dropped by the cores %0d, by the sequencer %0d", dropped_by_core,
             dropped_by_sequencer);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("FAIL: watchdog after %0d cycles, %0d jobs done", cycle, jobs_done);
      for (int s = 0; s < MAX_JOB_SLOTS; s++) begin
        $display("slot %0d busy %0d job %0d killed %0d out %0d %0d", s, slot_busy[s],
                 slot_job_index[s], slot_killed[s], outstanding[0][s], outstanding[1][s]);
      end
      $fatal(1);
    end
  end

endmodule
