module tb_seg_calc;
  import uln_pkg::*;

  localparam int NUM_UNITS = 2;
  localparam int UNIT_LANES[NUM_UNITS] = '{384, 96};
  localparam bit UNIT_FEATURES[NUM_UNITS] = '{1'b1, 1'b0};
  localparam int NUM_FIELDS = 22;
  localparam int NUM_KEYS = 25;
  localparam int MAX_CASES = 1024;
  localparam int MAX_ROWS = 32768;
  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int LATENCY_LIMIT = 1000;

  typedef enum int {
    F_OPCODE,
    F_BG2,
    F_RV,
    F_QM,
    F_LAYERS_MINUS1,
    F_EARLY_TERM,
    F_RETRY,
    F_CSI,
    F_HARQ,
    F_REPORT,
    F_OFFSET_OVERRIDE,
    F_RETRY_OFFSET_OVERRIDE,
    F_LBRM,
    F_TBS,
    F_G,
    F_MAX_ITER,
    F_OFFSET,
    F_RETRY_OFFSET,
    F_TBS_LBRM,
    F_HARQ_STRIDE,
    F_KILL_AFTER,
    F_HARQ_FORMAT
  } field_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // cases and expected tokens
  int num_cases;
  longint unsigned desc_field[MAX_CASES][NUM_FIELDS];
  int exp_status[NUM_UNITS][MAX_CASES];
  int exp_blocks[NUM_UNITS][MAX_CASES];
  int exp_count[NUM_UNITS][MAX_CASES];
  int exp_first[NUM_UNITS][MAX_CASES];
  // a key of -1 is not compared (the soft-buffer fields of a job without HARQ)
  longint exp_row[MAX_ROWS][NUM_KEYS];
  bit loaded = 0;
  int errors = 0;
  int units_done = 0;
  int max_latency[NUM_UNITS];

  // mutant runs stop at the first failed check
  bit first_fail = $test$plusargs("first_fail");

  function automatic void count_error();
    errors++;
    if (first_fail) $fatal(1, "stopped at the first failed check");
  endfunction

  initial begin
    int fd;
    int lane_settings;
    int rows;
    string path;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("FAIL: no +cases= file given");
      $fatal(1);
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", path);
      $fatal(1);
    end
    void'($fscanf(fd, "%d %d", num_cases, lane_settings));
    if (lane_settings != NUM_UNITS || num_cases > MAX_CASES) begin
      $display("FAIL: case file holds %0d cases for %0d lane settings", num_cases, lane_settings);
      $fatal(1);
    end
    rows = 0;
    for (int c = 0; c < num_cases; c++) begin
      for (int f = 0; f < NUM_FIELDS; f++) begin
        longint value;
        void'($fscanf(fd, "%d", value));
        desc_field[c][f] = longint'(value);
      end
      for (int u = 0; u < NUM_UNITS; u++) begin
        void'($fscanf(fd, "%d %d %d", exp_status[u][c], exp_blocks[u][c], exp_count[u][c]));
        exp_first[u][c] = rows;
        for (int r = 0; r < exp_count[u][c]; r++) begin
          for (int key = 0; key < NUM_KEYS; key++) begin
            void'($fscanf(fd, "%d", exp_row[rows][key]));
          end
          rows++;
          if (rows >= MAX_ROWS) begin
            $display("FAIL: case file too large");
            $fatal(1);
          end
        end
      end
    end
    $fclose(fd);
    loaded = 1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  function automatic uln_job_t make_job(int c);
    uln_job_t job;
    job = '0;
    job.desc.opcode = 4'(desc_field[c][F_OPCODE]);
    job.desc.bg2 = 1'(desc_field[c][F_BG2]);
    job.desc.rv = 2'(desc_field[c][F_RV]);
    job.desc.qm = 4'(desc_field[c][F_QM]);
    job.desc.layers_minus1 = 2'(desc_field[c][F_LAYERS_MINUS1]);
    job.desc.early_term_en = 1'(desc_field[c][F_EARLY_TERM]);
    job.desc.retry_en = 1'(desc_field[c][F_RETRY]);
    job.desc.csi_en = 1'(desc_field[c][F_CSI]);
    job.desc.harq_en = 1'(desc_field[c][F_HARQ]);
    job.desc.report_en = 1'(desc_field[c][F_REPORT]);
    job.desc.offset_override = 1'(desc_field[c][F_OFFSET_OVERRIDE]);
    job.desc.retry_offset_override = 1'(desc_field[c][F_RETRY_OFFSET_OVERRIDE]);
    job.desc.lbrm_en = 1'(desc_field[c][F_LBRM]);
    job.desc.tbs = 32'(desc_field[c][F_TBS]);
    job.desc.g = 32'(desc_field[c][F_G]);
    job.desc.max_iter = 6'(desc_field[c][F_MAX_ITER]);
    job.desc.offset = 5'(desc_field[c][F_OFFSET]);
    job.desc.retry_offset = 5'(desc_field[c][F_RETRY_OFFSET]);
    job.desc.tbs_lbrm = 32'(desc_field[c][F_TBS_LBRM]);
    job.desc.tag = 32'(c);
    job.desc.in_addr = 64'h1234_5678_9abc;
    return job;
  endfunction

  function automatic longint unsigned params_key(uln_blk_params_t p, longint unsigned llr,
                                                 longint unsigned csi, int key);
    case (key)
      0: return 64'(p.block);
      1: return 64'(p.blocks);
      2: return 64'(p.zc);
      3: return 64'(p.set_idx);
      4: return 64'(p.zc_a);
      5: return 64'(p.zc_j);
      6: return 64'(p.k_prime);
      7: return 64'(p.k);
      8: return 64'(p.n);
      9: return 64'(p.ncb);
      10: return 64'(p.k0);
      11: return 64'(p.e);
      12: return 64'(p.qm);
      13: return 64'(p.tb_crc_in_block);
      14: return 64'(p.tb_crc24);
      15: return 64'(p.max_iter);
      16: return 64'(p.offset);
      17: return 64'(p.retry_offset);
      18: return 64'(p.early_term_en);
      19: return 64'(p.retry_en);
      20: return 64'(p.bg2);
      21: return llr;
      22: return csi;
      23: return 64'(p.harq_block_bytes);
      default: return 64'(p.harq_format);
    endcase
  endfunction

  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    uln_job_if job ();
    uln_blk_if blk ();
    logic [MAX_JOB_SLOTS-1:0] kill;
    logic [31:0] harq_stride;
    logic [HARQ_FMT_W-1:0] harq_format;

    // the first unit has the encoder and the combiner, the second has neither
    uln_seg_calc #(
        .LANES(UNIT_LANES[u]),
        .ENCODER_EN(UNIT_FEATURES[u]),
        .HARQ_EN(UNIT_FEATURES[u])
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .job(job),
        .offset_bg1(5'd2),
        .retry_offset_bg1(5'd1),
        .offset_bg2(5'd3),
        .retry_offset_bg2(5'd4),
        .harq_stride(harq_stride),
        .harq_format(harq_format),
        .kill(kill),
        .blk(blk)
    );

    initial begin
      int seed;
      seed = 17 + u;
      job.valid = 1'b0;
      job.slot = '0;
      job.job = '0;
      blk.ready = 1'b0;
      kill = '0;
      harq_stride = '0;
      harq_format = '0;
      max_latency[u] = 0;
      wait (rst_n);
      @(posedge clk);
      for (int c = 0; c < num_cases; c++) begin
        int slot;
        int kill_after;
        int got;
        longint unsigned start_cycle;
        bit first_seen;
        bit ended;
        slot = c % MAX_JOB_SLOTS;
        kill_after = int'(desc_field[c][F_KILL_AFTER]);

        // dispatch
        job.valid <= 1'b1;
        job.slot <= SLOT_W'(slot);
        job.job <= make_job(c);
        harq_stride <= 32'(desc_field[c][F_HARQ_STRIDE]);
        harq_format <= HARQ_FMT_W'(desc_field[c][F_HARQ_FORMAT]);
        // ready is sampled mid-cycle, the handshake is the next rising edge
        do @(negedge clk); while (!job.ready);
        @(posedge clk);
        job.valid <= 1'b0;
        start_cycle = cycle;
        if (kill_after == 0) begin
          kill[slot] <= 1'b1;
        end

        // tokens
        got = 0;
        first_seen = 0;
        ended = 0;
        while (!ended) begin
          blk.ready <= ($urandom(seed) % 4) != 0;
          seed = seed + 1;
          @(posedge clk);
          if (blk.valid && blk.ready) begin
            if (!first_seen) begin
              first_seen = 1;
              if (int'(cycle - start_cycle) > max_latency[u]) begin
                max_latency[u] = int'(cycle - start_cycle);
              end
            end
            if (blk.slot != SLOT_W'(slot)) begin
              $display("unit %0d case %0d: slot %0d, expected %0d", u, c, blk.slot, slot);
              count_error();
            end
            if (blk.kind == TOK_BLOCK) begin
              int row;
              if (got >= exp_count[u][c]) begin
                $display("unit %0d case %0d: extra block token", u, c);
                count_error();
              end else begin
                row = exp_first[u][c] + got;
                for (int key = 0; key < NUM_KEYS; key++) begin
                  longint unsigned value;
                  value = params_key(blk.params, 64'(blk.llr_offset), 64'(blk.csi_offset), key);
                  if (exp_row[row][key] >= 0 && value != 64'(exp_row[row][key])) begin
                    $display("unit %0d case %0d block %0d: key %0d is %0d, expected %0d", u, c,
                             got, key, value, exp_row[row][key]);
                    count_error();
                  end
                end
              end
              got++;
              if (kill_after > 0 && got == kill_after) begin
                kill[slot] <= 1'b1;
              end
            end else begin
              int want_status;
              ended = 1;
              want_status = exp_status[u][c];
              if (kill_after == 0) begin
                // killed while the parameters are computed, so C may not be known yet
                want_status = int'(ST_ABORTED);
                if (got != 0) begin
                  $display("unit %0d case %0d: %0d blocks after an early kill", u, c, got);
                  count_error();
                end
              end else if (kill_after > 0 && exp_status[u][c] == int'(ST_OK)) begin
                want_status = int'(ST_ABORTED);
                if (got < kill_after || got > kill_after + 1) begin
                  $display("unit %0d case %0d: %0d blocks before the kill took effect", u, c, got);
                  count_error();
                end
              end else if (got != exp_count[u][c]) begin
                $display("unit %0d case %0d: %0d blocks, expected %0d", u, c, got, exp_count[u][c]);
                count_error();
              end
              if (blk.end_status != 8'(want_status)) begin
                $display("unit %0d case %0d: end status %02x, expected %02x", u, c, blk.end_status,
                         want_status);
                count_error();
              end
              if (blk.params.blocks != BLOCK_W'(exp_blocks[u][c]) &&
                  !(kill_after == 0 && blk.params.blocks == '0)) begin
                $display("unit %0d case %0d: job end blocks %0d, expected %0d", u, c,
                         blk.params.blocks, exp_blocks[u][c]);
                count_error();
              end
            end
          end
        end
        blk.ready  <= 1'b0;
        kill[slot] <= 1'b0;
        @(posedge clk);
      end
      units_done++;
    end
  end

  initial begin
    wait (units_done == NUM_UNITS);
    for (int u = 0; u < NUM_UNITS; u++) begin
      $display("unit %0d (LANES %0d): %0d cases, longest job to first token %0d cycles", u,
               UNIT_LANES[u], num_cases, max_latency[u]);
      if (max_latency[u] >= LATENCY_LIMIT) begin
        $display("latency limit of %0d cycles exceeded", LATENCY_LIMIT);
        count_error();
      end
    end
    if (errors != 0) begin
      $display("FAIL: %0d mismatches", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
