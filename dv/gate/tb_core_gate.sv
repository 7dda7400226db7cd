`timescale 1ns / 10ps

module tb_core_gate
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 9
);

  localparam int unsigned RESET_CYCLES = 1;
  localparam int unsigned SETTLE_CYCLES = 40;
  localparam int unsigned WATCHDOG = 200_000;
  localparam int unsigned HARD_BITS = 8448;

  logic clk;
  logic rst_n;

  logic fill_core;
  logic fill_rd_en;
  logic fill_rd_bank;
  logic [COL_W-1:0] fill_rd_col;
  logic [LANES-1:0][SOFT_W-1:0] fill_rd_data;
  logic fill_wr_en;
  logic fill_wr_bank;
  logic [COL_W-1:0] fill_wr_col;
  logic [LANES-1:0][SOFT_W-1:0] fill_wr_data;

  logic comb_core;
  logic comb_rd_en;
  logic comb_rd_bank;
  logic [COL_W-1:0] comb_rd_col;
  logic [LANES-1:0][SOFT_W-1:0] comb_rd_data;
  logic comb_wr_en;
  logic comb_wr_bank;
  logic [COL_W-1:0] comb_wr_col;
  logic [LANES-1:0][SOFT_W-1:0] comb_wr_data;

  logic start_valid;
  logic start_ready;
  logic start_bank;
  logic [SLOT_W-1:0] start_slot;
  uln_blk_params_t start_params;
  logic [COL_W-1:0] start_top_col;
  logic [MAX_COLS-1:0] start_written;
  logic bank_release;
  logic bank_release_id;

  logic res_valid;
  logic [SLOT_W-1:0] res_slot;
  logic [BLOCK_W-1:0] res_block;
  uln_blk_status_t res_status;
  logic res_rd_en;
  logic [4:0] res_rd_col;
  logic [LANES-1:0] res_rd_data;
  logic res_done;

  logic [MAX_JOB_SLOTS-1:0] kill;

  // the netlist has no parameters, its port widths follow the lane count it was built for
  uln_core_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .fill_core(fill_core),
      .fill_rd_en(fill_rd_en),
      .fill_rd_bank(fill_rd_bank),
      .fill_rd_col(fill_rd_col),
      .fill_rd_data(fill_rd_data),
      .fill_wr_en(fill_wr_en),
      .fill_wr_bank(fill_wr_bank),
      .fill_wr_col(fill_wr_col),
      .fill_wr_data(fill_wr_data),
      .comb_core(comb_core),
      .comb_rd_en(comb_rd_en),
      .comb_rd_bank(comb_rd_bank),
      .comb_rd_col(comb_rd_col),
      .comb_rd_data(comb_rd_data),
      .comb_wr_en(comb_wr_en),
      .comb_wr_bank(comb_wr_bank),
      .comb_wr_col(comb_wr_col),
      .comb_wr_data(comb_wr_data),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start_bank(start_bank),
      .start_slot(start_slot),
      .start_params(start_params),
      .start_top_col(start_top_col),
      .start_written(start_written),
      .bank_release(bank_release),
      .bank_release_id(bank_release_id),
      .res_valid(res_valid),
      .res_slot(res_slot),
      .res_block(res_block),
      .res_status(res_status),
      .res_rd_en(res_rd_en),
      .res_rd_col(res_rd_col),
      .res_rd_data(res_rd_data),
      .res_done(res_done),
      .kill(kill)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  integer cycle;
  always @(posedge clk) cycle <= cycle + 1;

  integer errors;

  task automatic error(input string text);
    errors = errors + 1;
    $display("ERROR: %s", text);
  endtask

  // block read from the vector file
  uln_blk_params_t params;
  integer top_col;
  logic [MAX_COLS-1:0] written;
  logic [LANES-1:0][SOFT_W-1:0] bank_word[MAX_COLS];
  logic hard[HARD_BITS];
  integer exp_iterations;
  integer exp_syndrome_ok;
  integer exp_crc_ok;
  integer exp_retried;

  string rest;

  function automatic string take_word();
    int start;
    int stop;
    start = 0;
    while (start < rest.len() && rest[start] == " ") start++;
    stop = start;
    while (stop < rest.len() && rest[stop] != " " && rest[stop] != "\n") stop++;
    take_word = "";
    if (stop > start) take_word = rest.substr(start, stop - 1);
    if (stop < rest.len()) rest = rest.substr(stop, rest.len() - 1);
    else rest = "";
  endfunction

  function automatic integer field(input string key);
    string  pattern;
    integer value;
    pattern = {key, "="};
    for (int i = 0; i + pattern.len() <= rest.len(); i++) begin
      if (rest.substr(i, i + pattern.len() - 1) == pattern && (i == 0 || rest[i-1] == " ")) begin
        if ($sscanf(rest.substr(i + pattern.len(), rest.len() - 1), "%d", value) != 1) begin
          $fatal(1, "FAIL: field %s unreadable", key);
        end
        return value;
      end
    end
    $fatal(1, "FAIL: field %s missing", key);
    return 0;
  endfunction

  // Zc = a * 2^j, and 2 is the only even a
  function automatic integer lift_shift(input integer zc);
    integer a;
    a = zc;
    lift_shift = 0;
    while (a % 2 == 0 && a != 2) begin
      a = a / 2;
      lift_shift = lift_shift + 1;
    end
  endfunction

  // the count-th block of the file with Zc within the lanes, counted from 0
  task automatic read_block(input string path, input integer count, output bit found);
    integer fd;
    integer seen;
    integer hard_bits;
    bit keep;
    string word;
    found = 1'b0;
    keep = 1'b0;
    seen = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL: cannot open %s", path);
    while (!found && $fgets(
        rest, fd
    ) != 0) begin
      word = take_word();
      if (word == "block") begin
        integer a;
        integer j;
        keep = field("zc") <= LANES;
        if (keep) begin
          params = '0;
          params.bg2 = field("bg2") != 0;
          params.zc = ZC_W'(field("zc"));
          params.set_idx = SET_W'(field("set"));
          j = lift_shift(field("zc"));
          a = field("zc") >> j;
          params.zc_a = 4'(a);
          params.zc_j = 3'(j);
          params.k_prime = K_W'(field("kprime"));
          params.k = K_W'(field("k"));
          params.n = N_W'(field("n"));
          params.ncb = N_W'(field("ncb"));
          params.max_iter = ITER_W'(field("max_iter"));
          params.offset = OFFSET_W'(field("offset"));
          params.retry_offset = OFFSET_W'(field("retry_offset"));
          params.early_term_en = field("early_term") != 0;
          params.retry_en = field("retry") != 0;
          params.tb_crc_in_block = field("tb_crc_in_block") != 0;
          params.tb_crc24 = field("tb_crc24") != 0;
          params.blocks = BLOCK_W'(field("blocks"));
          top_col = field("top_col");
          written = '0;
          hard_bits = 0;
          for (int col = 0; col < MAX_COLS; col++) bank_word[col] = '0;
        end
      end else if (keep && word == "written") begin
        word = take_word();
        while (word.len() > 0) begin
          written[word.atoi()] = 1'b1;
          word = take_word();
        end
      end else if (keep && word == "bank") begin
        integer col;
        integer value;
        string  pair;
        word = take_word();
        col  = word.atoi();
        word = take_word();
        for (int lane = 0; 2 * lane + 1 < word.len(); lane++) begin
          pair = word.substr(2 * lane, 2 * lane + 1);
          value = pair.atohex();
          bank_word[col][lane] = value[SOFT_W-1:0];
        end
      end else if (keep && word == "exp_hard") begin
        word = take_word();
        for (int i = 0; i + 1 < word.len(); i += 2) begin
          integer value;
          string  pair;
          pair  = word.substr(i, i + 1);
          value = pair.atohex();
          for (int b = 7; b >= 0; b--) begin
            hard[hard_bits] = value[b];
            hard_bits = hard_bits + 1;
          end
        end
      end else if (keep && word == "exp_status") begin
        exp_iterations = field("iterations");
        exp_syndrome_ok = field("syndrome_ok");
        exp_crc_ok = field("crc_ok");
        exp_retried = field("retried");
      end else if (keep && word == "end") begin
        if (seen == count) found = 1'b1;
        seen = seen + 1;
      end
    end
    $fclose(fd);
  endtask

  // handshake outputs must be known once reset has ended
  // The slot, block, status and bank number are payload of res_valid and bank_release, and the
  // read data comes from RAM, so they may stay unknown until their first transfer.
  function automatic bit control_known();
    // a reduction rather than $isunknown, which Icarus 13 gets wrong on a concatenation
    return (^{start_ready, bank_release, res_valid}) !== 1'bx;
  endfunction

  task automatic load_bank(input integer bank);
    for (int col = 0; col < MAX_COLS; col++) begin
      if (written[col]) begin
        fill_wr_en   <= 1'b1;
        fill_wr_bank <= 1'(bank);
        fill_wr_col  <= COL_W'(col);
        fill_wr_data <= bank_word[col];
        @(negedge clk);
      end
    end
    fill_wr_en <= 1'b0;
    @(negedge clk);
  endtask

  task automatic decode(input integer index, input integer bank);
    integer began;
    integer mismatches;
    integer cols;
    load_bank(bank);
    params.block = BLOCK_W'(index);
    start_valid <= 1'b1;
    start_bank <= 1'(bank);
    start_slot <= SLOT_W'(index % MAX_JOB_SLOTS);
    start_params <= params;
    start_top_col <= COL_W'(top_col);
    start_written <= written;
    @(posedge clk);
    while (start_ready !== 1'b1) @(posedge clk);
    began = cycle;
    @(negedge clk);
    start_valid <= 1'b0;
    while (res_valid !== 1'b1) @(negedge clk);

    mismatches = 0;
    cols = (int'(params.k_prime) + int'(params.zc) - 1) / int'(params.zc);
    for (int col = 0; col < cols; col++) begin
      res_rd_en  <= 1'b1;
      res_rd_col <= 5'(col);
      @(negedge clk);
      res_rd_en <= 1'b0;
      @(negedge clk);
      for (int lane = 0; lane < LANES; lane++) begin
        integer position;
        position = col * int'(params.zc) + lane;
        if (lane >= int'(params.zc)) begin
          if (res_rd_data[lane] !== 1'b0) mismatches = mismatches + 1;
        end else if (position < int'(params.k_prime)) begin
          if (res_rd_data[lane] !== hard[position]) mismatches = mismatches + 1;
        end
      end
    end
    $display(
        "block %0d bg%0d zc %0d kprime %0d: iterations %0d/%0d syndrome %0d/%0d crc %0d/%0d retried %0d/%0d, %0d cycles",
        index, params.bg2 ? 2 : 1, params.zc, params.k_prime, res_status.iterations,
        exp_iterations, res_status.syndrome_ok, exp_syndrome_ok, res_status.crc_ok, exp_crc_ok,
        res_status.retried, exp_retried, cycle - began);
    if (int'(res_block) != index % (1 << BLOCK_W)) error("result block number");
    if (res_status.dropped !== 1'b0) error("block dropped");
    if (mismatches != 0) error($sformatf("%0d hard decisions differ", mismatches));
    if (res_status.iterations !== ITER_W'(exp_iterations)) error("iterations");
    if (res_status.syndrome_ok !== 1'(exp_syndrome_ok)) error("syndrome flag");
    if (res_status.crc_ok !== 1'(exp_crc_ok)) error("crc flag");
    if (res_status.retried !== 1'(exp_retried)) error("retried flag");
    res_done <= 1'b1;
    @(negedge clk);
    res_done <= 1'b0;
    @(negedge clk);
  endtask

  initial begin
    string path;
    integer count;
    integer checked;
    bit found;
    cycle  = 0;
    errors = 0;
    if (!$value$plusargs("blocks=%s", path)) $fatal(1, "FAIL: no +blocks=<file>");
    if (!$value$plusargs("count=%d", count)) count = 0;

    // idle inputs, reset not yet asserted, every flop of the netlist at X
    rst_n = 1'bx;
    kill = '0;
    fill_core = 1'b0;
    fill_rd_en = 1'b0;
    fill_rd_bank = 1'b0;
    fill_rd_col = '0;
    fill_wr_en = 1'b0;
    fill_wr_bank = 1'b0;
    fill_wr_col = '0;
    fill_wr_data = '0;
    comb_core = 1'b0;
    comb_rd_en = 1'b0;
    comb_rd_bank = 1'b0;
    comb_rd_col = '0;
    comb_wr_en = 1'b0;
    comb_wr_bank = 1'b0;
    comb_wr_col = '0;
    comb_wr_data = '0;
    start_valid = 1'b0;
    start_bank = 1'b0;
    start_slot = '0;
    start_params = '0;
    start_top_col = '0;
    start_written = '0;
    res_rd_en = 1'b0;
    res_rd_col = '0;
    res_done = 1'b0;
    repeat (3) @(negedge clk);
    #1;
    if (control_known()) error("control outputs known before reset, flops did not start at X");

    // reset from unknown state
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < SETTLE_CYCLES; i++) begin
      // sampled after the netlist has settled from the last input change
      #1;
      if (!control_known()) begin
        error($sformatf(
              "control output unknown %0d cycles after reset: ready %b release %b valid %b",
              i,
              start_ready,
              bank_release,
              res_valid
              ));
        i = SETTLE_CYCLES;
      end
      @(negedge clk);
    end
    if (start_ready !== 1'b1 || res_valid !== 1'b0) error("core not idle after reset");
    if (errors == 0) begin
      $display("reset for %0d cycle: control outputs known for %0d cycles", RESET_CYCLES,
               SETTLE_CYCLES);
    end
    $display("payload after reset: release bank %b slot %b block %b status %b", bank_release_id,
             res_slot, res_block, res_status);

    // every block that fits, or the first count of them, against the model's vectors
    // The first one starts straight after reset.
    checked = 0;
    read_block(path, checked, found);
    if (!found) $fatal(1, "FAIL: no block within %0d lanes in %s", LANES, path);
    while (found && (count == 0 || checked < count)) begin
      decode(checked, checked % 2);
      checked = checked + 1;
      read_block(path, checked, found);
    end
    if (checked < count) error($sformatf("only %0d blocks within %0d lanes", checked, LANES));

    $display("%0d blocks checked, %0d errors", checked, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end
    $display("FAIL: %0d errors", errors);
    $fatal(1);
  end

  initial begin
    #(WATCHDOG * 10);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

endmodule
