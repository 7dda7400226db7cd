module tb_enc_core
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 384
);

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned CYCLE_LIMIT = 800;

  typedef logic [LANES-1:0] column_t;

  // one block and its codeword from the model
  class block_t;
    uln_blk_params_t params;
    int kb;
    int cols;
    column_t word[$];
  endclass

  logic clk;
  logic rst_n;
  logic load_valid;
  logic load_ready;
  column_t load_data;
  logic load_last;
  uln_blk_params_t load_params;
  logic [SLOT_W-1:0] load_slot;
  logic cw_valid;
  uln_blk_params_t cw_params;
  logic [SLOT_W-1:0] cw_slot;
  logic cw_rd_en;
  logic [COL_W-1:0] cw_rd_col;
  column_t cw_rd_data;
  logic cw_release;

  uln_enc_core #(
      .LANES(LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_data(load_data),
      .load_last(load_last),
      .load_params(load_params),
      .load_slot(load_slot),
      .cw_valid(cw_valid),
      .cw_params(cw_params),
      .cw_slot(cw_slot),
      .cw_rd_en(cw_rd_en),
      .cw_rd_col(cw_rd_col),
      .cw_rd_data(cw_rd_data),
      .cw_release(cw_release)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors;
  int blocks_checked;
  int columns_checked;
  int overlap_cycles;
  bit abort;

  // stall settings of the running phase
  int load_gap_pct;
  int read_gap_pct;
  int hold_max;

  block_t expected[$];
  logic [SLOT_W-1:0] expected_slot[$];
  int starts;
  int releases;
  longint unsigned first_take[$];
  longint unsigned valid_rise[$];

  // mutant runs stop at the first failed check
  bit first_fail = $test$plusargs("first_fail");

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
    if (first_fail) $fatal(1, "stopped at the first failed check");
  endfunction

  // case file: a header line per block, then one hex line per codeword column
  task automatic read_cases(string path, ref block_t list[$]);
    int fd;
    string line;
    int bg2, zc, set_idx, zc_a, zc_j, k_prime, k, cols;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      block_t b;
      if ($sscanf(
              line, "block %d %d %d %d %d %d %d %d", bg2, zc, set_idx, zc_a, zc_j, k_prime, k, cols
          ) != 8) begin
        $fatal(1, "%s: unparsed line '%s'", path, line);
      end
      if (zc > int'(LANES)) $fatal(1, "%s: Zc %0d above LANES %0d", path, zc, LANES);
      b = new();
      b.params = random_params();
      b.params.bg2 = 1'(bg2);
      b.params.zc = ZC_W'(zc);
      b.params.set_idx = SET_W'(set_idx);
      b.params.zc_a = 4'(zc_a);
      b.params.zc_j = 3'(zc_j);
      b.params.k_prime = K_W'(k_prime);
      b.params.k = K_W'(k);
      b.kb = (bg2 != 0) ? int'(BG2_INFO_COLS) : int'(BG1_INFO_COLS);
      b.cols = cols;
      for (int col = 0; col < cols; col++) begin
        logic [MAX_ZC-1:0] value;
        if ($fgets(line, fd) == 0 || $sscanf(line, "%h", value) != 1) begin
          $fatal(1, "%s: short block", path);
        end
        b.word.push_back(column_t'(value));
      end
      list.push_back(b);
    end
    $fclose(fd);
    if (list.size() == 0) $fatal(1, "%s: no blocks", path);
  endtask

  function automatic uln_blk_params_t random_params();
    logic [$bits(uln_blk_params_t)-1:0] bits;
    for (int i = 0; i < $bits(bits); i += 32) begin
      bits = (bits << 32) | $bits(bits)'($urandom);
    end
    return uln_blk_params_t'(bits);
  endfunction

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  // load side, inputs change at the falling edge and load_ready depends only on state
  task automatic drive(block_t list[$]);
    foreach (list[i]) begin
      block_t b = list[i];
      logic [SLOT_W-1:0] slot = SLOT_W'($urandom);
      for (int col = 0; col < b.kb; col++) begin
        bit taken = 0;
        while (!taken) begin
          if (abort) return;
          load_valid  = !chance(load_gap_pct);
          load_data   = load_valid ? b.word[col] : column_t'({$urandom, $urandom});
          load_last   = col == b.kb - 1;
          load_params = (col == 0) ? b.params : random_params();
          load_slot   = (col == 0) ? slot : SLOT_W'($urandom);
          #1 taken = load_valid && load_ready;
          if (taken && col == 0) begin
            expected.push_back(b);
            expected_slot.push_back(slot);
            starts++;
            first_take.push_back(cycle);
          end
          if (taken && cw_valid) overlap_cycles++;
          @(negedge clk);
        end
      end
    end
    load_valid = 1'b0;
  endtask

  // reader side: every column in random order, some twice, then a random hold
  task automatic read(int count);
    column_t want[ENC_RD_LATENCY + 1];
    bit check[ENC_RD_LATENCY + 1];
    for (int n = 0; n < count; n++) begin
      block_t b;
      int order[$];
      int hold;
      while (!cw_valid) begin
        if (abort) return;
        @(negedge clk);
        #1;
      end
      valid_rise.push_back(cycle);
      if (expected.size() == 0) begin
        error("coded block with nothing loaded");
        return;
      end
      b = expected.pop_front();
      if (cw_params !== b.params) error("cw_params differ from the first column's params");
      if (cw_slot !== expected_slot.pop_front()) error("cw_slot differs");
      for (int col = 0; col < b.cols; col++) order.push_back(col);
      order.shuffle();
      for (int extra = $urandom % 8; extra > 0; extra--) order.push_back($urandom % b.cols);
      hold = (hold_max > 0) ? int'($urandom % hold_max) : 0;
      while (order.size() > 0 || hold > 0 || check[0] || check[1]) begin
        if (abort) return;
        cw_rd_en   = 1'b0;
        cw_release = 1'b0;
        if (order.size() > 0 && !chance(read_gap_pct)) begin
          int col = order.pop_front();
          cw_rd_en  = 1'b1;
          cw_rd_col = COL_W'(col);
          want[0]   = b.word[col];
          check[0]  = 1;
        end else begin
          cw_rd_col = COL_W'($urandom);
          check[0]  = 0;
          if (order.size() == 0 && hold > 0) hold--;
        end
        if (!cw_valid) error("cw_valid fell before release");
        @(negedge clk);
        if (abort) return;
        for (int s = ENC_RD_LATENCY; s > 0; s--) begin
          want[s]  = want[s-1];
          check[s] = check[s-1];
        end
        check[0] = 0;
        if (check[ENC_RD_LATENCY]) begin
          columns_checked++;
          if (cw_rd_data !== want[ENC_RD_LATENCY]) begin
            error($sformatf(
                  "block %0d column mismatch: got %h want %h",
                  blocks_checked,
                  cw_rd_data,
                  want[ENC_RD_LATENCY]
                  ));
          end
        end
      end
      // a read in the release cycle still returns this block's column
      if (abort) return;
      cw_rd_en = 1'b1;
      cw_rd_col = COL_W'($urandom % b.cols);
      want[0] = b.word[cw_rd_col];
      check[0] = 1;
      cw_release = 1'b1;
      releases++;
      @(negedge clk);
      cw_release = 1'b0;
      cw_rd_en   = 1'b0;
      for (int s = 0; s < ENC_RD_LATENCY; s++) begin
        for (int t = ENC_RD_LATENCY; t > 0; t--) begin
          want[t]  = want[t-1];
          check[t] = check[t-1];
        end
        check[0] = 0;
        if (check[ENC_RD_LATENCY]) begin
          columns_checked++;
          if (cw_rd_data !== want[ENC_RD_LATENCY])
            error("column read in the release cycle differs");
        end
        if (s < ENC_RD_LATENCY - 1) @(negedge clk);
        if (abort) return;
      end
      blocks_checked++;
    end
  endtask

  task automatic run(string name, block_t list[$]);
    int start_count = blocks_checked;
    expected.delete();
    expected_slot.delete();
    first_take.delete();
    valid_rise.delete();
    fork
      drive(list);
      read(list.size());
    join
    if (expected.size() != 0) error($sformatf("%s: %0d blocks never coded", name, expected.size()));
    $display("phase %s: %0d blocks checked", name, blocks_checked - start_count);
  endtask

  task automatic idle_inputs();
    load_valid = 1'b0;
    load_data = '0;
    load_last = 1'b0;
    load_params = '0;
    load_slot = '0;
    cw_rd_en = 1'b0;
    cw_rd_col = '0;
    cw_release = 1'b0;
  endtask

  // reset for a few cycles, no transfer offered while it is low
  task automatic pulse_reset(int length);
    idle_inputs();
    rst_n = 1'b0;
    for (int i = 0; i < length; i++) begin
      load_valid = 1'b1;
      @(negedge clk);
      if (load_ready !== 1'b0) error("load_ready high in reset");
      if (cw_valid !== 1'b0) error("cw_valid high in reset");
    end
    load_valid = 1'b0;
    rst_n = 1'b1;
  endtask

  // reset in mid-load, in mid-encode, or while a block is held and the next one loads
  typedef enum int {
    RESET_LOADING,
    RESET_ENCODING,
    RESET_HELD
  } reset_point_e;

  longint unsigned load_takes = 0;
  always @(posedge clk) begin
    if (load_valid && load_ready) load_takes <= load_takes + 1;
  end

  task automatic reset_during(reset_point_e point, block_t list[$], int amount, block_t after[$]);
    longint unsigned base = load_takes;
    abort = 0;
    expected.delete();
    expected_slot.delete();
    starts   = 0;
    releases = 0;
    fork
      begin
        fork
          drive(list);
          read(list.size());
        join
      end
      begin
        case (point)
          RESET_LOADING: begin
            while (load_takes < base + longint'(amount)) @(negedge clk);
          end
          RESET_ENCODING: begin
            while (load_takes < base + longint'(list[0].kb)) @(negedge clk);
            repeat (amount) @(negedge clk);
            #1;
            if (cw_valid) error("reset meant for mid-encode found the block already coded");
          end
          default: begin
            do begin
              @(negedge clk);
              #1;
            end while (!(cw_valid && starts - releases >= 2));
          end
        endcase
        abort = 1;
      end
    join_any
    wait (abort);
    @(negedge clk);
    pulse_reset(3);
    abort = 0;
    run($sformatf("after reset %s", point.name()), after);
  endtask

  block_t cases[$];
  block_t perf[$];
  block_t biggest;
  string case_path;
  string perf_path;

  initial begin
    errors = 0;
    blocks_checked = 0;
    columns_checked = 0;
    overlap_cycles = 0;
    abort = 0;
    idle_inputs();
    rst_n = 1'b0;
    if (!$value$plusargs("cases=%s", case_path)) $fatal(1, "+cases= missing");
    read_cases(case_path, cases);
    biggest = cases[0];
    if ($value$plusargs("perf=%s", perf_path)) read_cases(perf_path, perf);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // every block without stalls, then with stalls and long holds on both sides
    load_gap_pct = 0;
    read_gap_pct = 0;
    hold_max = 0;
    run("plain", cases);
    load_gap_pct = 30;
    read_gap_pct = 30;
    hold_max = 400;
    run("stalls", cases);
    if (overlap_cycles == 0) error("no column was loaded while a coded block was held");

    // cycles per block: idle latency, then the interval of back-to-back blocks with a fast reader
    if (perf.size() > 0) begin
      longint unsigned latency;
      longint unsigned interval;
      load_gap_pct = 0;
      read_gap_pct = 0;
      hold_max = 0;
      run("back to back", perf);
      latency  = valid_rise[0] - first_take[0];
      interval = (valid_rise[$] - valid_rise[1]) / longint'(valid_rise.size() - 2);
      $display("cycles per block BG1 Zc 384: %0d from first column to cw_valid, %0d between blocks",
               latency, interval);
      if (latency >= longint'(CYCLE_LIMIT) || interval >= longint'(CYCLE_LIMIT)) begin
        error("BG1 Zc 384 block over the limit");
      end
    end

    foreach (cases[i]) begin
      if (cases[i].params.zc > biggest.params.zc) biggest = cases[i];
    end

    // reset in mid-load, mid-encode and while a block is held, with an access right after
    load_gap_pct = 10;
    read_gap_pct = 10;
    hold_max = 600;
    for (int i = 0; i < 9; i++) begin
      automatic block_t first[$] = '{biggest, cases[i], cases[i+2]};
      automatic block_t next[$] = '{cases[i+1], cases[(i+7)%cases.size()]};
      automatic reset_point_e point = reset_point_e'(i % 3);
      reset_during(point, first, 1 + int'($urandom % (biggest.kb - 2)), next);
    end

    $display("%0d blocks, %0d columns checked, %0d errors", blocks_checked, columns_checked,
             errors);
    if (errors == 0 && blocks_checked > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("ERROR watchdog after %0d cycles", WATCHDOG);
    $display("FAIL");
    $finish;
  end

endmodule
