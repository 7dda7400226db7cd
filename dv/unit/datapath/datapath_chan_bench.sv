`default_nettype none

module datapath_chan_bench
  import uln_pkg::*;
  import chan_mem_ref_pkg::*;
#(
    parameter int unsigned LANES = 32,
    parameter int unsigned SEED = 3,
    parameter int unsigned RANDOM_CYCLES = 4000
) (
    output logic done,
    output int unsigned errors
);

  // errors are counted with blocking updates at the clock edge, and the int helpers carry narrow
  // values
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned FILL_W = fill_width(LANES);
  localparam int unsigned SWAP_PERIOD = 300;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned REPORT_LIMIT = 8;

  typedef logic [LANES-1:0][SOFT_W-1:0] column_t;
  typedef chan_mem_stimulus#(LANES) stimulus;

  logic clk;
  logic rst_n = 1'b0;
  int unsigned cycle;
  int unsigned fill_reads = 0;
  int unsigned fill_writes = 0;
  int unsigned decoder_reads = 0;

  bench_clock #(
      .LANES(LANES),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  task automatic report(string what);
    bench_pkg::count_error(errors, REPORT_LIMIT, $sformatf(
                           "lanes %0d cycle %0d: %s", LANES, cycle, what));
  endtask

  // load ports seen by both cores, the combine port idle in this bench
  logic port_core[PORTS] = '{default: 1'b0};
  logic port_rd_en[PORTS] = '{default: 1'b0};
  logic port_rd_bank[PORTS] = '{default: 1'b0};
  logic [COL_W-1:0] port_rd_col[PORTS] = '{default: '0};
  logic port_wr_en[PORTS] = '{default: 1'b0};
  logic port_wr_bank[PORTS] = '{default: 1'b0};
  logic [COL_W-1:0] port_wr_col[PORTS] = '{default: '0};
  column_t port_wr_data[PORTS] = '{default: '0};
  column_t fill_rd_data[CORES];
  column_t comb_rd_data[CORES];

  // decoder read port of each core
  logic dec_rd_en[CORES] = '{default: 1'b0};
  logic dec_rd_take[CORES] = '{default: 1'b1};
  logic dec_rd_bank[CORES] = '{default: 1'b0};
  logic [COL_W-1:0] dec_rd_col[CORES] = '{default: '0};
  logic dec_rd_written[CORES] = '{default: 1'b0};
  logic [FILL_W-1:0] dec_rd_lo[CORES] = '{default: '0};
  logic [FILL_W-1:0] dec_rd_hi[CORES] = '{default: '0};
  column_t dec_rd_data[CORES];

  chan_mem_cores #(.LANES(LANES)) u_mem (.*);

  chan_mem_ref #(LANES) reference = new();

  task automatic check(string message);
    if (message != "") begin
      report(message);
    end
  endtask

  // returns of the last edge, then this edge's reads, then its write
  always @(posedge clk) begin
    if (!rst_n) begin
      reference.reset();
      for (int core = 0; core < CORES; core++) begin
        reference.reset_decoder_word(core, dec_rd_data[core]);
      end
    end else begin
      for (int core = 0; core < CORES; core++) begin
        check(reference.check_load(FILL, core, fill_rd_data[core]));
        check(reference.check_load(COMB, core, comb_rd_data[core]));
        check(reference.check_decoder(core, cycle, dec_rd_data[core]));
      end

      for (int core = 0; core < CORES; core++) begin
        reference.load_read(FILL, core, port_rd_en[FILL] && (port_core[FILL] == 1'(core)),
                            int'(port_rd_bank[FILL]), int'(port_rd_col[FILL]), 1'b0);
        reference.load_read(COMB, core, 1'b0, 0, 0, 1'b0);
        if (dec_rd_en[core]) begin
          reference.decoder_read(core, 1'b1, cycle + chan_latency(core), int'(dec_rd_bank[core]),
                                 int'(dec_rd_col[core]), dec_rd_written[core],
                                 int'(dec_rd_lo[core]), int'(dec_rd_hi[core]), 1'b0);
        end
      end

      if (port_wr_en[FILL]) begin
        reference.write(FILL, int'(port_core[FILL]), int'(port_wr_bank[FILL]),
                        int'(port_wr_col[FILL]), port_wr_data[FILL], 1'b0);
      end
    end
  end

  // stimulus
  logic fill_bank[CORES];

  task automatic drive_cycle(bit fill_read, bit fill_write, bit [CORES-1:0] decoder_read);
    int unsigned core;
    logic [COL_W-1:0] read_column;
    logic [COL_W-1:0] write_column;
    core = $urandom_range(CORES - 1);
    read_column = COL_W'($urandom_range(MAX_COLS - 1));
    @(posedge clk);
    port_core[FILL] <= 1'(core);
    port_rd_en[FILL] <= fill_read;
    port_rd_bank[FILL] <= fill_bank[core];
    port_rd_col[FILL] <= read_column;
    port_wr_en[FILL] <= fill_write;
    port_wr_bank[FILL] <= fill_bank[core];
    write_column = ($urandom_range(7) == 0) ? read_column : COL_W'($urandom_range(MAX_COLS - 1));
    port_wr_col[FILL]  <= write_column;
    port_wr_data[FILL] <= stimulus::random_column();
    fill_reads += int'(fill_read);
    fill_writes += int'(fill_write);

    dec_rd_en[0] <= decoder_read[0];
    dec_rd_bank[0] <= !fill_bank[0];
    dec_rd_col[0] <= COL_W'($urandom_range(MAX_COLS - 1));
    dec_rd_written[0] <= ($urandom_range(3) != 0);
    dec_rd_en[1] <= decoder_read[1];
    dec_rd_bank[1] <= !fill_bank[1];
    dec_rd_col[1] <= COL_W'($urandom_range(MAX_COLS - 1));
    dec_rd_written[1] <= ($urandom_range(3) != 0);
    decoder_reads += int'(decoder_read[0]) + int'(decoder_read[1]);
    begin
      int unsigned low;
      int unsigned high;
      stimulus::random_bounds(low, high);
      dec_rd_lo[0] <= FILL_W'(low);
      dec_rd_hi[0] <= FILL_W'(high);
      dec_rd_lo[1] <= FILL_W'(high - (high - low) / 2);
      dec_rd_hi[1] <= FILL_W'(high);
    end
  endtask

  task automatic load_all_columns();
    for (int core = 0; core < CORES; core++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int column = 0; column < MAX_COLS; column++) begin
          @(posedge clk);
          port_core[FILL] <= 1'(core);
          port_wr_en[FILL] <= 1'b1;
          port_wr_bank[FILL] <= 1'(bank);
          port_wr_col[FILL] <= COL_W'(column);
          port_wr_data[FILL] <= stimulus::random_column();
        end
      end
    end
    @(posedge clk);
    port_wr_en[FILL] <= 1'b0;
  endtask

  initial begin
    process::self().srandom(SEED);
    done = 1'b0;
    errors = 0;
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
    port_rd_en[FILL] <= 1'b0;
    port_wr_en[FILL] <= 1'b0;
    dec_rd_en[0] <= 1'b0;
    dec_rd_en[1] <= 1'b0;
    repeat (6) @(posedge clk);

    // every lane of every read is written before it is read, so all of them must be checked
    if (reference.load_checked[FILL] != fill_reads) begin
      report($sformatf("checked %0d of %0d fill reads", reference.load_checked[FILL], fill_reads));
    end
    if (reference.decoder_checked[0] + reference.decoder_checked[1] != decoder_reads) begin
      report($sformatf(
             "checked %0d of %0d decoder reads",
             reference.decoder_checked[0] + reference.decoder_checked[1],
             decoder_reads
             ));
    end
    if (reference.decoder_lanes_checked != decoder_reads * LANES) begin
      report(
          $sformatf(
          "checked %0d of %0d decoder lanes", reference.decoder_lanes_checked, decoder_reads * LANES
          ));
    end
    $display("chan lanes %0d: %0d fill writes, %0d fill reads, %0d decoder reads", LANES,
             fill_writes, fill_reads, decoder_reads);
    $display("  %0d cycles checked for a held decoder word", reference.decoder_holds_checked);
    done = 1'b1;
  end

endmodule

`default_nettype wire
