module tb_core
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 32
);

  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int unsigned CYCLE_LIMIT = 3369;

  // one block from a vector file
  class block_t;
    int index;
    string name;
    uln_blk_params_t params;
    int top_col;
    logic [MAX_COLS-1:0] written;
    byte bank[MAX_COLS][$];
    logic hard[$];
    int iterations;
    bit syndrome_ok;
    bit crc_ok;
    bit retried;
    bit timing_only;
    bit kill;
    bit kill_at_start;

    function block_t clone();
      clone = new();
      clone.name = name;
      clone.params = params;
      clone.top_col = top_col;
      clone.written = written;
      foreach (bank[col]) clone.bank[col] = bank[col];
      clone.hard = hard;
    endfunction
  endclass

  logic clk;
  logic rst_n;
  logic [MAX_JOB_SLOTS-1:0] kill;

  uln_chan_fill_if #(.LANES(LANES)) fill ();
  uln_chan_fill_if #(.LANES(LANES)) comb ();
  uln_core_if #(.LANES(LANES)) ctl ();

  uln_dec_core #(
      .LANES(LANES),
      .RETRY_EN(1)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .core_id(1'b0),
      .fill(fill),
      .comb(comb),
      .ctl(ctl),
      .kill(kill)
  );

  // combine port idle in this bench
  assign comb.core = 1'b0;
  assign comb.rd_en = 1'b0;
  assign comb.rd_bank = 1'b0;
  assign comb.rd_col = '0;
  assign comb.wr_en = 1'b0;
  assign comb.wr_bank = 1'b0;
  assign comb.wr_col = '0;
  assign comb.wr_data = '0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint unsigned cycle;
  always @(posedge clk) cycle <= cycle + 1;

  block_t blocks[$];
  mailbox #(block_t) pending_results = new();
  int errors;
  int checked;
  int dropped_seen;
  bit bank_busy[2];
  longint unsigned start_cycle[$];
  longint unsigned timing_cycles[$];
  int result_delay;

  // vector parsing
  function automatic int field(string line, string key);
    string pattern;
    int value;
    pattern = {key, "="};
    for (int i = 0; i + pattern.len() <= line.len(); i++) begin
      if (line.substr(i, i + pattern.len() - 1) == pattern && (i == 0 || line[i-1] == " ")) begin
        void'($sscanf(line.substr(i + pattern.len(), line.len() - 1), "%d", value));
        return value;
      end
    end
    $fatal(1, "FAIL: field %s missing in '%s'", key, line);
    return 0;
  endfunction

  function automatic string next_word(ref string line);
    int start;
    int stop;
    start = 0;
    while (start < line.len() && line[start] == " ") start++;
    stop = start;
    while (stop < line.len() && line[stop] != " " && line[stop] != "\n") stop++;
    next_word = line.substr(start, stop - 1);
    line = (stop < line.len()) ? line.substr(stop, line.len() - 1) : "";
  endfunction

  task automatic read_blocks(string path, string tag);
    int fd;
    string line;
    string word;
    block_t blk;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL: cannot open %s", path);
    end
    count = 0;
    while (!$feof(
        fd
    )) begin
      if ($fgets(line, fd) == 0) break;
      if (line.len() == 0 || line[0] == "#") continue;
      if (line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      word = next_word(line);
      if (word == "block") begin
        int a;
        int j;
        blk = new();
        blk.name = $sformatf("%s:%0d", tag, count);
        blk.params = '0;
        blk.params.bg2 = field(line, "bg2") != 0;
        blk.params.zc = ZC_W'(field(line, "zc"));
        blk.params.set_idx = SET_W'(field(line, "set"));
        uln_tb_code_pkg::lift_split(field(line, "zc"), a, j);
        if (uln_tb_code_pkg::uln_tb_lifting_set(field(line, "zc")) != field(line, "set")) begin
          $fatal(1, "FAIL: set %0d of Zc %0d differs from the code sizes file", field(line, "set"),
                 field(line, "zc"));
        end
        blk.params.zc_a = 4'(a);
        blk.params.zc_j = 3'(j);
        blk.params.k_prime = K_W'(field(line, "kprime"));
        blk.params.k = K_W'(field(line, "k"));
        blk.params.n = N_W'(field(line, "n"));
        blk.params.ncb = N_W'(field(line, "ncb"));
        blk.params.max_iter = ITER_W'(field(line, "max_iter"));
        blk.params.offset = OFFSET_W'(field(line, "offset"));
        blk.params.retry_offset = OFFSET_W'(field(line, "retry_offset"));
        blk.params.early_term_en = field(line, "early_term") != 0;
        blk.params.retry_en = field(line, "retry") != 0;
        blk.params.tb_crc_in_block = field(line, "tb_crc_in_block") != 0;
        blk.params.tb_crc24 = field(line, "tb_crc24") != 0;
        blk.params.blocks = BLOCK_W'(field(line, "blocks"));
        blk.top_col = field(line, "top_col");
        blk.written = '0;
      end else if (word == "written") begin
        while (line.len() > 0) begin
          word = next_word(line);
          if (word.len() > 0) blk.written[word.atoi()] = 1'b1;
        end
      end else if (word == "bank") begin
        int col;
        col  = next_word(line).atoi();
        word = next_word(line);
        for (int i = 0; i + 1 < word.len(); i += 2) begin
          blk.bank[col].push_back(byte'(word.substr(i, i + 1).atohex()));
        end
      end else if (word == "exp_hard") begin
        word = next_word(line);
        for (int i = 0; i + 1 < word.len(); i += 2) begin
          int value;
          value = word.substr(i, i + 1).atohex();
          for (int b = 7; b >= 0; b--) blk.hard.push_back(value[b]);
        end
      end else if (word == "exp_status") begin
        blk.iterations = field(line, "iterations");
        blk.syndrome_ok = field(line, "syndrome_ok") != 0;
        blk.crc_ok = field(line, "crc_ok") != 0;
        blk.retried = field(line, "retried") != 0;
      end else if (word == "end") begin
        if (int'(blk.params.zc) <= LANES) begin
          blocks.push_back(blk);
        end
        count++;
      end
    end
    $fclose(fd);
  endtask

  // bank load through the fill port
  task automatic load_bank(block_t blk, int bank);
    for (int col = 0; col < MAX_COLS; col++) begin
      if (blk.written[col]) begin
        logic [LANES-1:0][SOFT_W-1:0] data;
        data = '0;
        for (int lane = 0; lane < int'(blk.params.zc); lane++) begin
          data[lane] = blk.bank[col][lane];
        end
        @(posedge clk);
        fill.wr_en   <= 1'b1;
        fill.wr_bank <= 1'(bank);
        fill.wr_col  <= COL_W'(col);
        fill.wr_data <= data;
      end
    end
    @(posedge clk);
    fill.wr_en <= 1'b0;
  endtask

  // producer: fill a free bank, start, move on
  task automatic produce();
    int bank;
    bank = 0;
    foreach (blocks[i]) begin
      block_t blk;
      blk = blocks[i];
      blk.index = i;
      blk.params.block = BLOCK_W'(i);
      while (bank_busy[bank]) @(posedge clk);
      bank_busy[bank] = 1'b1;
      load_bank(blk, bank);
      if (blk.kill_at_start) begin
        kill[i%MAX_JOB_SLOTS] <= 1'b1;
      end
      ctl.start_valid <= 1'b1;
      ctl.start_bank <= 1'(bank);
      ctl.start_slot <= SLOT_W'(i % MAX_JOB_SLOTS);
      ctl.start_params <= blk.params;
      ctl.start_top_col <= COL_W'(blk.top_col);
      ctl.start_written <= blk.written;
      @(posedge clk);
      while (!ctl.start_ready) @(posedge clk);
      start_cycle.push_back(cycle);
      ctl.start_valid <= 1'b0;
      if (blk.kill_at_start) begin
        kill[i%MAX_JOB_SLOTS] <= 1'b0;
      end
      pending_results.put(blk);
      if (blk.kill) begin
        fork
          begin
            automatic int slot = i % MAX_JOB_SLOTS;
            repeat (60) @(posedge clk);
            kill[slot] <= 1'b1;
            repeat (4) @(posedge clk);
            kill[slot] <= 1'b0;
          end
        join_none
      end
      bank ^= 1;
    end
  endtask

  always @(posedge clk) begin
    if (ctl.bank_release) begin
      bank_busy[ctl.bank_release_id] = 1'b0;
    end
  end

  // consumer: check every result against the vector
  task automatic consume();
    block_t blk;
    longint unsigned began;
    for (int n = 0; n < blocks.size(); n++) begin
      pending_results.get(blk);
      began = start_cycle.pop_front();
      while (!ctl.res_valid) @(posedge clk);
      if (result_delay > 0) begin
        repeat ($urandom_range(result_delay)) @(posedge clk);
      end
      if (blk.timing_only) begin
        timing_cycles.push_back(cycle - began);
      end
      check_result(blk, cycle - began);
      ctl.res_done <= 1'b1;
      @(posedge clk);
      ctl.res_done <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic check_result(block_t blk, longint unsigned cycles);
    int mismatches;
    int cols;
    uln_blk_status_t status;
    status = ctl.res_status;
    if (int'(ctl.res_block) != blk.index % (1 << BLOCK_W)) begin
      error($sformatf("%s: result of block %0d out of order", blk.name, ctl.res_block));
    end
    if (blk.kill) begin
      if (!status.dropped) error($sformatf("%s: killed block not dropped", blk.name));
      dropped_seen++;
      return;
    end
    if (status.dropped) begin
      error($sformatf("%s: block dropped", blk.name));
      return;
    end
    mismatches = 0;
    cols = (int'(blk.params.k_prime) + int'(blk.params.zc) - 1) / int'(blk.params.zc);
    for (int col = 0; col < cols; col++) begin
      logic [LANES-1:0] data;
      @(posedge clk);
      ctl.res_rd_en  <= 1'b1;
      ctl.res_rd_col <= 5'(col);
      @(posedge clk);
      ctl.res_rd_en <= 1'b0;
      @(negedge clk);
      data = ctl.res_rd_data;
      for (int lane = 0; lane < LANES; lane++) begin
        int position;
        position = col * int'(blk.params.zc) + lane;
        if (lane >= int'(blk.params.zc)) begin
          if (data[lane] !== 1'b0) mismatches++;
        end else if (position < int'(blk.params.k_prime) && !blk.timing_only) begin
          if (data[lane] !== blk.hard[position]) mismatches++;
        end
      end
    end
    $display(
        "block %s bg%0d zc %0d kprime %0d: iterations %0d/%0d syndrome %0d/%0d crc %0d/%0d retried %0d/%0d, %0d cycles%s",
        blk.name, blk.params.bg2 ? 2 : 1, blk.params.zc, blk.params.k_prime, status.iterations,
        blk.iterations, status.syndrome_ok, blk.syndrome_ok, status.crc_ok, blk.crc_ok,
        status.retried, blk.retried, cycles, blk.timing_only ? " (timing)" : "");
    checked++;
    if (blk.timing_only) return;
    if (mismatches != 0) error($sformatf("%s: %0d hard decisions differ", blk.name, mismatches));
    if (int'(status.iterations) != blk.iterations) error($sformatf("%s: iterations", blk.name));
    if (status.syndrome_ok != blk.syndrome_ok) error($sformatf("%s: syndrome flag", blk.name));
    if (status.crc_ok != blk.crc_ok) error($sformatf("%s: crc flag", blk.name));
    if (status.retried != blk.retried) error($sformatf("%s: retried flag", blk.name));
  endtask

  // mutant runs stop at the first failed check
  bit first_fail = $test$plusargs("first_fail");

  function automatic void error(string text);
    errors++;
    $display("ERROR: %s", text);
    if (first_fail) $fatal(1, "stopped at the first failed check");
  endfunction

  initial begin
    string path;
    string timing_path;
    int kill_block;
    cycle = 0;
    errors = 0;
    checked = 0;
    dropped_seen = 0;
    rst_n = 1'b0;
    kill = '0;
    fill.core = 1'b0;
    fill.rd_en = 1'b0;
    fill.rd_bank = 1'b0;
    fill.rd_col = '0;
    fill.wr_en = 1'b0;
    fill.wr_bank = 1'b0;
    fill.wr_col = '0;
    fill.wr_data = '0;
    ctl.start_valid = 1'b0;
    ctl.start_bank = 1'b0;
    ctl.start_slot = '0;
    ctl.start_params = '0;
    ctl.start_top_col = '0;
    ctl.start_written = '0;
    ctl.res_rd_en = 1'b0;
    ctl.res_rd_col = '0;
    ctl.res_done = 1'b0;
    uln_tb_code_pkg::code_sizes_load();
    if (!$value$plusargs("blocks=%s", path)) begin
      $fatal(1, "FAIL: no +blocks=<file>");
    end
    read_blocks(path, "blk");
    if ($value$plusargs("timing=%s", timing_path)) begin
      int first_timing;
      int timing_count;
      first_timing = blocks.size();
      read_blocks(timing_path, "timing");
      if ($value$plusargs("timing_count=%d", timing_count)) begin
        while (blocks.size() > first_timing + timing_count) void'(blocks.pop_back());
      end
      // a full BG1 block with every layer active, whatever the vector's own size
      for (int i = first_timing; i < blocks.size(); i++) begin
        blocks[i].params.k_prime = K_W'(KCB_BG1);
        blocks[i].params.k = K_W'(KCB_BG1);
        blocks[i].timing_only = 1'b1;
        blocks[i].params.early_term_en = 1'b0;
        blocks[i].params.retry_en = 1'b0;
        blocks[i].params.max_iter = ITER_W'(8);
        blocks[i].top_col = MAX_COLS - 1;
      end
    end
    if ($value$plusargs("kill=%d", kill_block) && kill_block < blocks.size()) begin
      block_t copy;
      copy = blocks[kill_block].clone();
      copy.kill = 1'b1;
      copy.name = {copy.name, " killed"};
      blocks.insert(kill_block + 1, copy);
    end
    if ($value$plusargs("kill_at_start=%d", kill_block) && kill_block < blocks.size()) begin
      block_t copy;
      copy = blocks[kill_block].clone();
      copy.kill = 1'b1;
      copy.kill_at_start = 1'b1;
      copy.name = {copy.name, " killed at start"};
      blocks.insert(kill_block + 1, copy);
    end
    if (!$value$plusargs("result_delay=%d", result_delay)) begin
      result_delay = 0;
    end
    if (blocks.size() == 0) begin
      $fatal(1, "FAIL: no block fits %0d lanes in %s", LANES, path);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    fork
      produce();
      consume();
    join
    repeat (20) @(posedge clk);
    foreach (timing_cycles[i]) begin
      $display(
          "cycles per block, BG1 Zc 384, 8 iterations, early termination off: measured %0d, predicted %0d, limit %0d",
          timing_cycles[i], uln_code_rom_pkg::PREDICTED_BG1_CYCLES, CYCLE_LIMIT);
      if (timing_cycles[i] != uln_code_rom_pkg::PREDICTED_BG1_CYCLES) begin
        error("measured cycles differ from the schedule prediction");
      end
      if (timing_cycles[i] > CYCLE_LIMIT) begin
        error("block takes longer than the throughput limit");
      end
    end
    $display("%0d blocks checked, %0d dropped, %0d errors", checked, dropped_seen, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #(longint'(WATCHDOG) * 10);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

endmodule
