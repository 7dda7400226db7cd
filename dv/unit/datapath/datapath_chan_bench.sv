module datapath_chan_bench
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 32,
    parameter int unsigned SEED = 3,
    parameter int unsigned RANDOM_CYCLES = 4000
) (
    output logic done,
    output int unsigned errors
);

  // reference models update their state with blocking assignments and narrow int helpers
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned CORES = 2;
  localparam int unsigned BANKS = 2;
  localparam int unsigned SWAP_PERIOD = 300;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned REPORT_LIMIT = 8;
  localparam logic [SOFT_W-1:0] FILLER_VALUE = SOFT_W'(SOFT_MAX);

  typedef logic [LANES-1:0][SOFT_W-1:0] column_t;

  typedef struct {
    int unsigned due;
    column_t data;
  } expect_t;

  logic clk;
  logic rst_n = 1'b0;
  int unsigned cycle;
  int unsigned fill_reads = 0;
  int unsigned fill_writes = 0;
  int unsigned decoder_reads = 0;
  int unsigned fill_checked;
  int unsigned decoder_checked[CORES];

  initial begin
    clk   = 1'b0;
    cycle = 0;
  end

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles at %0d lanes", cycle, LANES);
      $fatal(1);
    end
  end

  // mutant runs stop at the first failed check
  bit first_fail = $test$plusargs("first_fail");

  task automatic report(string what);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("lanes %0d cycle %0d: %s", LANES, cycle, what);
    end
    if (first_fail) $fatal(1, "stopped at the first failed check");
  endtask

  // input path side, seen by both cores
  logic fill_core = 1'b0;
  logic fill_rd_en = 1'b0;
  logic fill_rd_bank = 1'b0;
  logic [COL_W-1:0] fill_rd_col = '0;
  logic fill_wr_en = 1'b0;
  logic fill_wr_bank = 1'b0;
  logic [COL_W-1:0] fill_wr_col = '0;
  column_t fill_wr_data;
  column_t fill_rd_data;

  // reference banks
  column_t bank_model[CORES][BANKS][MAX_COLS];
  expect_t fill_expected[$];

  for (genvar core = 0; core < CORES; core++) begin : g_core
    localparam int unsigned CHAN_LATENCY = 2 + core;

    logic rd_en = 1'b0;
    logic rd_bank = 1'b0;
    logic [COL_W-1:0] rd_col = '0;
    logic rd_written = 1'b0;
    logic [N_W-1:0] rd_lo = '0;
    logic [N_W-1:0] rd_hi = '0;
    column_t rd_data;
    expect_t expected[$];

    uln_chan_fill_if #(.LANES(LANES)) fill ();

    assign fill.core = fill_core;
    assign fill.rd_en = fill_rd_en;
    assign fill.rd_bank = fill_rd_bank;
    assign fill.rd_col = fill_rd_col;
    assign fill.wr_en = fill_wr_en;
    assign fill.wr_bank = fill_wr_bank;
    assign fill.wr_col = fill_wr_col;
    assign fill.wr_data = fill_wr_data;

    // combine port idle in this bench
    uln_chan_fill_if #(.LANES(LANES)) comb ();

    assign comb.core = 1'b0;
    assign comb.rd_en = 1'b0;
    assign comb.rd_bank = 1'b0;
    assign comb.rd_col = '0;
    assign comb.wr_en = 1'b0;
    assign comb.wr_bank = 1'b0;
    assign comb.wr_col = '0;
    assign comb.wr_data = '0;

    uln_chan_mem #(
        .LANES(LANES),
        .CHAN_LATENCY(CHAN_LATENCY)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .core_id(1'(core)),
        .fill(fill.mem),
        .comb(comb.mem),
        .rd_en(rd_en),
        .rd_bank(rd_bank),
        .rd_col(rd_col),
        .rd_written(rd_written),
        .rd_lo(rd_lo),
        .rd_hi(rd_hi),
        .rd_data(rd_data)
    );

    // reference read from the channel bank rules of the numerics chapter
    always @(posedge clk) begin
      if (rst_n) begin
        if (expected.size() > 0 && expected[0].due == cycle) begin
          if (rd_data !== expected[0].data) begin
            report($sformatf("core %0d: read got %h expected %h", core, rd_data, expected[0].data));
          end
          void'(expected.pop_front());
          decoder_checked[core]++;
        end
        if (rd_en) begin
          expect_t item;
          item.due = cycle + CHAN_LATENCY;
          for (int lane = 0; lane < LANES; lane++) begin
            if (lane >= int'(rd_lo) && lane < int'(rd_hi)) begin
              item.data[lane] = FILLER_VALUE;
            end else if (rd_written) begin
              item.data[lane] = bank_model[core][rd_bank][rd_col][lane];
            end else begin
              item.data[lane] = '0;
            end
          end
          expected.push_back(item);
        end
      end
    end
  end

  assign fill_rd_data = g_core[0].fill.rd_data | g_core[1].fill.rd_data;

  // fill port return, then the model write, so a same-cycle read sees the old column
  always @(posedge clk) begin
    if (rst_n) begin
      if (fill_expected.size() > 0 && fill_expected[0].due == cycle) begin
        if (fill_rd_data !== fill_expected[0].data) begin
          report($sformatf("fill read got %h expected %h", fill_rd_data, fill_expected[0].data));
        end
        void'(fill_expected.pop_front());
        fill_checked++;
      end else if (fill_rd_data !== '0) begin
        report("fill read data not zero while idle");
      end
      if (fill_rd_en) begin
        fill_expected.push_back('{cycle + 1, bank_model[fill_core][fill_rd_bank][fill_rd_col]});
      end
    end
    if (fill_wr_en) begin
      bank_model[fill_core][fill_wr_bank][fill_wr_col] <= fill_wr_data;
    end
  end

  // stimulus
  logic fill_bank[CORES];

  function automatic column_t random_column();
    column_t column;
    for (int lane = 0; lane < LANES; lane++) begin
      case ($urandom_range(
          7
      ))
        0: column[lane] = FILLER_VALUE;
        1: column[lane] = -FILLER_VALUE;
        default: column[lane] = SOFT_W'(int'($urandom_range(2 * SOFT_MAX)) - int'(SOFT_MAX));
      endcase
    end
    return column;
  endfunction

  function automatic int unsigned random_bound();
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return LANES;
      default: return $urandom_range(LANES);
    endcase
  endfunction

  task automatic drive_cycle(bit fill_read, bit fill_write, bit [CORES-1:0] decoder_read);
    int unsigned core;
    logic [COL_W-1:0] read_column;
    core = $urandom_range(CORES - 1);
    read_column = COL_W'($urandom_range(MAX_COLS - 1));
    @(posedge clk);
    fill_core <= 1'(core);
    fill_rd_en <= fill_read;
    fill_rd_bank <= fill_bank[core];
    fill_rd_col <= read_column;
    fill_wr_en <= fill_write;
    fill_wr_bank <= fill_bank[core];
    fill_wr_col <= ($urandom_range(7) == 0) ? read_column : COL_W'($urandom_range(MAX_COLS - 1));
    fill_wr_data <= random_column();
    fill_reads += int'(fill_read);
    fill_writes += int'(fill_write);

    g_core[0].rd_en <= decoder_read[0];
    g_core[0].rd_bank <= !fill_bank[0];
    g_core[0].rd_col <= COL_W'($urandom_range(MAX_COLS - 1));
    g_core[0].rd_written <= ($urandom_range(3) != 0);
    g_core[1].rd_en <= decoder_read[1];
    g_core[1].rd_bank <= !fill_bank[1];
    g_core[1].rd_col <= COL_W'($urandom_range(MAX_COLS - 1));
    g_core[1].rd_written <= ($urandom_range(3) != 0);
    decoder_reads += int'(decoder_read[0]) + int'(decoder_read[1]);
    begin
      int unsigned low;
      int unsigned high;
      low  = random_bound();
      high = random_bound();
      if (low > high) begin
        int unsigned keep;
        keep = low;
        low  = high;
        high = keep;
      end
      g_core[0].rd_lo <= N_W'(low);
      g_core[0].rd_hi <= N_W'(high);
      g_core[1].rd_lo <= N_W'(high - (high - low) / 2);
      g_core[1].rd_hi <= N_W'(high);
    end
  endtask

  task automatic load_all_columns();
    for (int core = 0; core < CORES; core++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int column = 0; column < MAX_COLS; column++) begin
          @(posedge clk);
          fill_core <= 1'(core);
          fill_wr_en <= 1'b1;
          fill_wr_bank <= 1'(bank);
          fill_wr_col <= COL_W'(column);
          fill_wr_data <= random_column();
        end
      end
    end
    @(posedge clk);
    fill_wr_en <= 1'b0;
  endtask

  initial begin
    process::self().srandom(SEED);
    done = 1'b0;
    errors = 0;
    fill_checked = 0;
    fill_wr_data = '0;
    decoder_checked[0] = 0;
    decoder_checked[1] = 0;
    fill_bank[0] = 1'b0;
    fill_bank[1] = 1'b1;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    load_all_columns();

    for (int unsigned step = 0; step < RANDOM_CYCLES; step++) begin
      bit fill_read;
      bit fill_write;
      bit [CORES-1:0] decoder_read;
      fill_read = ($urandom_range(2) != 0);
      fill_write = ($urandom_range(2) != 0);
      decoder_read = CORES'($urandom);
      // the last load write to a bank lands a cycle after its port write, so the decoder reads
      // the bank handed to it from the cycle after
      if (step % SWAP_PERIOD == SWAP_PERIOD - 1) begin
        fill_bank[step/SWAP_PERIOD%CORES] ^= 1'b1;
        decoder_read[step/SWAP_PERIOD%CORES] = 1'b0;
      end
      drive_cycle(fill_read, fill_write, decoder_read);
    end
    @(posedge clk);
    fill_rd_en <= 1'b0;
    fill_wr_en <= 1'b0;
    g_core[0].rd_en <= 1'b0;
    g_core[1].rd_en <= 1'b0;
    repeat (6) @(posedge clk);

    if (fill_checked != fill_reads) begin
      report($sformatf("checked %0d of %0d fill reads", fill_checked, fill_reads));
    end
    if (decoder_checked[0] + decoder_checked[1] != decoder_reads) begin
      report(
          $sformatf(
          "checked %0d of %0d decoder reads", decoder_checked[0] + decoder_checked[1], decoder_reads
          ));
    end
    $display("chan lanes %0d: %0d fill writes, %0d fill reads, %0d decoder reads", LANES,
             fill_writes, fill_reads, decoder_reads);
    done = 1'b1;
  end

endmodule
