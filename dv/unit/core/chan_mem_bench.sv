`default_nettype none

module chan_mem_bench
  import uln_pkg::*;
  import chan_mem_ref_pkg::*;
#(
    parameter int unsigned LANES = 32,
    parameter int unsigned SEED = 3,
    parameter int unsigned RANDOM_CYCLES = 6000
) (
    input logic clk,
    input int unsigned clash_kind,
    input logic clash_go,
    output logic legal_done,
    output logic done,
    output int unsigned errors
);

  // the checking process counts with blocking assignments at the clock edge, and the int helpers
  // carry narrow values
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned FILL_W = fill_width(LANES);
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RESET_CYCLES = 3;

  typedef logic [LANES-1:0][SOFT_W-1:0] column_t;
  typedef chan_mem_stimulus#(LANES) stimulus;

  logic rst_n = 1'b0;
  int unsigned cycle;

  // load ports, each fanned out to both cores
  logic port_core[PORTS];
  logic port_rd_en[PORTS];
  logic port_rd_bank[PORTS];
  logic [COL_W-1:0] port_rd_col[PORTS];
  logic port_wr_en[PORTS];
  logic port_wr_bank[PORTS];
  logic [COL_W-1:0] port_wr_col[PORTS];
  column_t port_wr_data[PORTS];
  column_t fill_rd_data[CORES];
  column_t comb_rd_data[CORES];

  // decoder read port of each core
  logic dec_rd_en[CORES];
  logic dec_rd_take[CORES];
  logic dec_rd_bank[CORES];
  logic [COL_W-1:0] dec_rd_col[CORES];
  logic dec_rd_written[CORES];
  logic [FILL_W-1:0] dec_rd_lo[CORES];
  logic [FILL_W-1:0] dec_rd_hi[CORES];
  column_t dec_rd_data[CORES];

  // accesses of a clash whose outcome the specification leaves open
  logic [PORTS-1:0] read_open;
  logic [PORTS-1:0] write_open;
  logic [CORES-1:0] decoder_open;

  chan_mem_cores #(.LANES(LANES)) u_mem (.*);

  function automatic void report(string what);
    bench_pkg::count_error(errors, REPORT_LIMIT, $sformatf(
                           "lanes %0d cycle %0d: %s", LANES, cycle, what));
  endfunction

  chan_mem_ref #(LANES) reference = new();

  function automatic void check(string message);
    if (message != "") begin
      report(message);
    end
  endfunction

  // returns of the last edge, then this edge's reads, then its writes
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles at %0d lanes", cycle, LANES);
      $fatal(1);
    end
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

      for (int port = 0; port < PORTS; port++) begin
        for (int core = 0; core < CORES; core++) begin
          reference.load_read(port, core, port_rd_en[port] && (port_core[port] == 1'(core)),
                              int'(port_rd_bank[port]), int'(port_rd_col[port]), read_open[port]);
        end
      end
      for (int core = 0; core < CORES; core++) begin
        if (dec_rd_en[core]) begin
          reference.decoder_read(core, dec_rd_take[core], cycle + chan_latency(core),
                                 int'(dec_rd_bank[core]), int'(dec_rd_col[core]),
                                 dec_rd_written[core], int'(dec_rd_lo[core]), int'(dec_rd_hi[core]),
                                 decoder_open[core]);
        end
      end

      // the combine write goes first, so the fill write wins a clash on one column
      if (port_wr_en[COMB]) begin
        reference.write(COMB, int'(port_core[COMB]), int'(port_wr_bank[COMB]),
                        int'(port_wr_col[COMB]), port_wr_data[COMB], write_open[COMB]);
      end
      if (port_wr_en[FILL]) begin
        reference.write(FILL, int'(port_core[FILL]), int'(port_wr_bank[FILL]),
                        int'(port_wr_col[FILL]), port_wr_data[FILL], write_open[FILL]);
      end
    end
  end

  // stimulus helpers, each cycle starts idle
  logic cycle_core[PORTS];
  bit cycle_core_set[PORTS];
  int unsigned now = 0;

  // accesses set after tick n are taken at the clock edge n + 1
  task automatic tick();
    @(posedge clk);
    now++;
    for (int port = 0; port < PORTS; port++) begin
      port_rd_en[port] <= 1'b0;
      port_wr_en[port] <= 1'b0;
      cycle_core_set[port] = 1'b0;
    end
    for (int core = 0; core < CORES; core++) begin
      dec_rd_en[core] <= 1'b0;
    end
    read_open <= '0;
    write_open <= '0;
    decoder_open <= '0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  // one core select per port and cycle
  task automatic select_core(int unsigned port, int unsigned core);
    if (cycle_core_set[port] && cycle_core[port] != 1'(core)) begin
      $display("FAIL: bench drives the %s port to both cores in one cycle", port_name(port));
      $fatal(1);
    end
    cycle_core[port] = 1'(core);
    cycle_core_set[port] = 1'b1;
    port_core[port] <= 1'(core);
  endtask

  task automatic load_read(int unsigned port, int unsigned core, int unsigned bank,
                           int unsigned col);
    select_core(port, core);
    port_rd_en[port]   <= 1'b1;
    port_rd_bank[port] <= 1'(bank);
    port_rd_col[port]  <= COL_W'(col);
  endtask

  task automatic load_write(int unsigned port, int unsigned core, int unsigned bank,
                            int unsigned col);
    select_core(port, core);
    port_wr_en[port]   <= 1'b1;
    port_wr_bank[port] <= 1'(bank);
    port_wr_col[port]  <= COL_W'(col);
    port_wr_data[port] <= stimulus::random_column();
  endtask

  task automatic decoder_read(int unsigned core, int unsigned bank, int unsigned col, bit written);
    int unsigned low;
    int unsigned high;
    stimulus::random_bounds(low, high);
    dec_rd_en[core] <= 1'b1;
    dec_rd_take[core] <= ($urandom_range(3) != 0);
    dec_rd_bank[core] <= 1'(bank);
    dec_rd_col[core] <= COL_W'(col);
    dec_rd_written[core] <= written;
    dec_rd_lo[core] <= FILL_W'(low);
    dec_rd_hi[core] <= FILL_W'(high);
  endtask

  // every column of every bank, the fill port on bank 0 of each core beside the combine port on
  // bank 1
  task automatic load_all_columns();
    for (int core = 0; core < CORES; core++) begin
      for (int col = 0; col < MAX_COLS; col++) begin
        tick();
        load_write(FILL, core, 0, col);
        load_write(COMB, core, 1, col);
      end
    end
    idle(2);
  endtask

  // back-to-back accesses to one column on one port
  task automatic one_column(int unsigned port, int unsigned core, int unsigned bank);
    int unsigned col;
    int unsigned next;
    col  = $urandom_range(MAX_COLS - 1);
    next = (col + 1) % MAX_COLS;
    // read and write every cycle
    for (int step = 0; step < 8; step++) begin
      tick();
      load_read(port, core, bank, col);
      load_write(port, core, bank, col);
    end
    // write, then read in the next cycle
    for (int step = 0; step < 4; step++) begin
      tick();
      load_write(port, core, bank, col);
      tick();
      load_read(port, core, bank, col);
    end
    // two writes in a row, then a read
    tick();
    load_write(port, core, bank, col);
    tick();
    load_write(port, core, bank, col);
    tick();
    load_read(port, core, bank, col);
    // read of one column while its neighbour is written, and the other way round
    for (int step = 0; step < 6; step++) begin
      tick();
      load_read(port, core, bank, (step % 2 == 0) ? col : next);
      load_write(port, core, bank, (step % 2 == 0) ? next : col);
    end
    tick();
    load_read(port, core, bank, col);
    tick();
    load_read(port, core, bank, next);
    idle(2);
  endtask

  // both load ports and both decoders busy at once, on four different banks
  task automatic all_ports_busy(int unsigned cycles, int unsigned fill_core, int unsigned fill_bank,
                                int unsigned comb_core, int unsigned comb_bank, bit same_column);
    for (int step = 0; step < int'(cycles); step++) begin
      int unsigned col;
      col = $urandom_range(MAX_COLS - 1);
      tick();
      load_read(FILL, fill_core, fill_bank, col);
      load_write(FILL, fill_core, fill_bank, same_column ? col : $urandom_range(MAX_COLS - 1));
      load_read(COMB, comb_core, comb_bank, same_column ? col : $urandom_range(MAX_COLS - 1));
      load_write(COMB, comb_core, comb_bank, col);
      for (int core = 0; core < CORES; core++) begin
        int bank;
        bank = -1;
        for (int candidate = 0; candidate < BANKS; candidate++) begin
          if (!(core == int'(fill_core) && candidate == int'(fill_bank)) &&
              !(core == int'(comb_core) && candidate == int'(comb_bank))) begin
            bank = candidate;
          end
        end
        if (bank >= 0) begin
          decoder_read(core, bank, same_column ? col : $urandom_range(MAX_COLS - 1), $urandom_range(
                       3) != 0);
        end
      end
    end
    idle(2);
  endtask

  // a bank passed from the fill port to the combine port and on to the decoder in the first
  // cycle each may use it, and back to the fill port in the cycle after the last decoder read
  task automatic handover(int unsigned core, int unsigned bank);
    int unsigned col;
    col = $urandom_range(MAX_COLS - 1);
    tick();
    load_write(FILL, core, bank, col);
    tick();
    tick();
    load_read(COMB, core, bank, col);
    load_write(COMB, core, bank, col);
    tick();
    load_read(COMB, core, bank, col);
    tick();
    decoder_read(core, bank, col, 1'b1);
    tick();
    decoder_read(core, bank, col, 1'b1);
    tick();
    load_write(FILL, core, bank, col);
    tick();
    load_read(FILL, core, bank, col);
    idle(chan_latency(core) + 1);
    decoder_read(core, bank, col, 1'b1);
    idle(chan_latency(core) + 1);
  endtask

  // random traffic: each bank goes from free to the fill port, optionally to the combine port,
  // to its core's decoder and back to free
  typedef enum int {
    BANK_FREE,
    BANK_FILL,
    BANK_FILLED,
    BANK_COMB,
    BANK_LOADED,
    BANK_DECODE
  } bank_state_e;

  bank_state_e bank_state[CORES][BANKS];
  int unsigned bank_free_at[CORES][BANKS];
  int unsigned bank_until[CORES][BANKS];
  int port_core_owned[PORTS];
  int port_bank_owned[PORTS];
  int unsigned port_last_read[PORTS];
  int unsigned port_last_col[PORTS];
  int unsigned port_read_col[PORTS];
  int decoder_bank[CORES];
  int unsigned handovers;

  function automatic void random_reset_state();
    for (int core = 0; core < CORES; core++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_state[core][bank]   = BANK_FREE;
        bank_free_at[core][bank] = now;
      end
      decoder_bank[core] = -1;
    end
    for (int port = 0; port < PORTS; port++) begin
      port_core_owned[port] = -1;
      port_bank_owned[port] = -1;
      port_last_read[port]  = 0;
    end
  endfunction

  // release and take banks, then issue this cycle's accesses
  task automatic random_cycle();
    tick();
    for (int port = 0; port < PORTS; port++) begin
      if (port_core_owned[port] >= 0) begin
        int core = port_core_owned[port];
        int bank = port_bank_owned[port];
        if (now >= bank_until[core][bank]) begin
          bit to_comb;
          to_comb = (port == FILL) && ($urandom_range(2) != 0);
          bank_state[core][bank] = (port == FILL) ? (to_comb ? BANK_FILLED : BANK_LOADED) :
              BANK_LOADED;
          // the last write, set at tick now - 1 at the latest, lands one edge after its own
          bank_free_at[core][bank] = now + 1;
          port_core_owned[port] = -1;
          port_bank_owned[port] = -1;
          handovers++;
        end
      end
    end
    for (int core = 0; core < CORES; core++) begin
      if (decoder_bank[core] >= 0 && now >= bank_until[core][decoder_bank[core]]) begin
        bank_state[core][decoder_bank[core]] = BANK_FREE;
        bank_free_at[core][decoder_bank[core]] = now + 1;
        decoder_bank[core] = -1;
        handovers++;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (port_core_owned[port] < 0) begin
        bank_state_e wanted;
        int start;
        wanted = (port == FILL) ? BANK_FREE : BANK_FILLED;
        start  = $urandom_range(CORES * BANKS - 1);
        for (int offset = 0; offset < CORES * BANKS; offset++) begin
          int core = ((start + offset) / BANKS) % CORES;
          int bank = (start + offset) % BANKS;
          // a read must have returned before the core select moves
          if (bank_state[core][bank] == wanted && now >= bank_free_at[core][bank] &&
              (port_last_read[port] + 2 <= now || port_core[port] == 1'(core))) begin
            bank_state[core][bank] = (port == FILL) ? BANK_FILL : BANK_COMB;
            bank_until[core][bank] = now + $urandom_range(10, 90);
            port_core_owned[port]  = core;
            port_bank_owned[port]  = bank;
            break;
          end
        end
      end
    end
    for (int core = 0; core < CORES; core++) begin
      if (decoder_bank[core] < 0) begin
        int first = $urandom_range(BANKS - 1);
        for (int offset = 0; offset < BANKS; offset++) begin
          int bank = (first + offset) % BANKS;
          if (bank_state[core][bank] == BANK_LOADED && now >= bank_free_at[core][bank]) begin
            bank_state[core][bank] = BANK_DECODE;
            bank_until[core][bank] = now + $urandom_range(10, 120);
            decoder_bank[core] = bank;
            break;
          end
        end
      end
    end

    for (int port = 0; port < PORTS; port++) begin
      if (port_core_owned[port] >= 0) begin
        int core = port_core_owned[port];
        int bank = port_bank_owned[port];
        bit read_now;
        bit write_now;
        read_now  = ($urandom_range(4) < 3);
        write_now = ($urandom_range(4) < 3);
        if (read_now) begin
          int unsigned col;
          col = ($urandom_range(2) == 0) ? port_last_col[port] : $urandom_range(MAX_COLS - 1);
          load_read(port, core, bank, col);
          port_last_read[port] = now;
          port_read_col[port]  = col;
        end
        if (write_now) begin
          int unsigned col;
          case ($urandom_range(
              3
          ))
            0: col = port_read_col[port];
            1: col = port_last_col[port];
            default: col = $urandom_range(MAX_COLS - 1);
          endcase
          load_write(port, core, bank, col);
          port_last_col[port] = col;
        end
      end
    end
    for (int core = 0; core < CORES; core++) begin
      if (decoder_bank[core] >= 0 && $urandom_range(9) < 7) begin
        decoder_read(core, decoder_bank[core], $urandom_range(MAX_COLS - 1), $urandom_range(3
                     ) != 0);
      end
    end
  endtask

  task automatic random_traffic(int unsigned cycles);
    random_reset_state();
    for (int unsigned step = 0; step < cycles; step++) begin
      random_cycle();
    end
    idle(chan_latency(CORES - 1) + 2);
  endtask

  // reset in mid-traffic, then accesses on every port in the first cycle after it
  task automatic reset_in_traffic();
    random_reset_state();
    repeat (40) random_cycle();
    rst_n <= 1'b0;
    tick();
    idle(RESET_CYCLES - 1);
    tick();
    rst_n <= 1'b1;
    load_write(FILL, 0, 0, 3);
    load_read(FILL, 0, 0, 4);
    load_write(COMB, 1, 1, 3);
    load_read(COMB, 1, 1, 4);
    decoder_read(0, 1, 5, 1'b0);
    decoder_read(1, 0, 5, 1'b0);
    tick();
    load_read(FILL, 0, 0, 3);
    load_read(COMB, 1, 1, 3);
    idle(chan_latency(CORES - 1) + 2);
  endtask

  // clashes with the bound checker switched off: the fill side wins, the losing access has no
  // stated outcome
  task automatic clashes_fill_wins();
    for (int core = 0; core < CORES; core++) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        int unsigned col;
        int unsigned other;
        col   = $urandom_range(MAX_COLS - 1);
        other = (col + 7) % MAX_COLS;

        // both load ports write one column
        tick();
        load_write(FILL, core, bank, col);
        load_write(COMB, core, bank, col);
        write_open[COMB] <= 1'b1;
        idle(2);
        load_read(FILL, core, bank, col);
        idle(2);

        // both load ports write one bank, the fill column must land
        load_write(FILL, core, bank, col);
        load_write(COMB, core, bank, other);
        write_open[COMB] <= 1'b1;
        idle(2);
        load_read(FILL, core, bank, col);
        idle(2);

        // both load ports read one bank
        load_read(FILL, core, bank, col);
        load_read(COMB, core, bank, other);
        read_open[COMB] <= 1'b1;
        idle(2);

        // the fill port and the decoder read one bank
        load_read(FILL, core, bank, col);
        decoder_read(core, bank, other, 1'b1);
        decoder_open[core] <= 1'b1;
        idle(chan_latency(core) + 1);

        // the fill port writes the bank the decoder reads
        load_write(FILL, core, bank, col);
        decoder_read(core, bank, col, 1'b1);
        decoder_open[core] <= 1'b1;
        idle(chan_latency(core) + 1);
        load_read(FILL, core, bank, col);
        idle(2);
      end
    end
  endtask

  // one clash for the bound checker to flag, on columns written before it, with the losing access
  // left unchecked
  task automatic clash_for_checker(int unsigned kind);
    int unsigned core;
    core = kind % CORES;
    for (int col = 0; col < 4; col++) begin
      tick();
      load_write(FILL, core, 0, col);
      load_write(COMB, core, 1, col);
    end
    idle(3);
    case (kind)
      1: begin
        load_read(FILL, core, 0, 1);
        load_read(COMB, core, 0, 2);
        read_open[COMB] <= 1'b1;
      end
      2: begin
        load_write(FILL, core, 0, 1);
        load_write(COMB, core, 0, 2);
        write_open[COMB] <= 1'b1;
      end
      3: begin
        load_read(FILL, core, 0, 1);
        decoder_read(core, 0, 2, 1'b1);
        decoder_open[core] <= 1'b1;
      end
      4: begin
        load_write(FILL, core, 0, 1);
        decoder_read(core, 0, 2, 1'b1);
        decoder_open[core] <= 1'b1;
      end
      5: begin
        load_write(FILL, core, 0, 1);
        tick();
        decoder_read(core, 0, 2, 1'b1);
        decoder_open[core] <= 1'b1;
      end
      6: begin
        load_write(COMB, core, 0, 1);
        tick();
        decoder_read(core, 0, 2, 1'b1);
        decoder_open[core] <= 1'b1;
      end
      7: begin
        load_write(FILL, core, 0, 1);
        tick();
        load_read(COMB, core, 0, 2);
        read_open[COMB] <= 1'b1;
      end
      8: begin
        load_write(COMB, core, 0, 1);
        tick();
        load_read(FILL, core, 0, 2);
        read_open[FILL] <= 1'b1;
      end
      9: begin
        load_read(COMB, core, 0, 1);
        decoder_read(core, 0, 2, 1'b1);
        read_open[COMB] <= 1'b1;
        decoder_open[core] <= 1'b1;
      end
      10: begin
        load_write(COMB, core, 0, 1);
        decoder_read(core, 0, 2, 1'b1);
        write_open[COMB]   <= 1'b1;
        decoder_open[core] <= 1'b1;
      end
      default: begin
        $display("FAIL: unknown clash %0d", kind);
        $fatal(1);
      end
    endcase
    idle(8);
  endtask

  function automatic void summary(string phase);
    $display("chan lanes %0d %s: %0d errors", LANES, phase, errors);
    for (int port = 0; port < PORTS; port++) begin
      $display("  %s port: %0d writes, %0d reads, %0d reads checked", port_name(port),
               reference.load_writes[port], reference.load_reads[port],
               reference.load_checked[port]);
    end
    $display("  decoders: %0d reads, %0d checked, %0d lanes checked",
             reference.decoder_reads[0] + reference.decoder_reads[1],
             reference.decoder_checked[0] + reference.decoder_checked[1],
             reference.decoder_lanes_checked);
    $display("  decoders: %0d reads not taken, %0d cycles checked for a held word",
             reference.decoder_dropped[0] + reference.decoder_dropped[1],
             reference.decoder_holds_checked);
    $display("  %0d load-port returns checked for zero, %0d bank handovers",
             reference.idle_checked, handovers);
  endfunction

  function automatic void expect_all_returned();
    for (int core = 0; core < CORES; core++) begin
      if (reference.decoder_outstanding(core) != 0) begin
        report(
            $sformatf(
            "core %0d: %0d decoder reads never returned", core, reference.decoder_outstanding(core)
            ));
      end
    end
  endfunction

  initial begin
    process::self().srandom(SEED);
    cycle = 0;
    legal_done = 1'b0;
    done = 1'b0;
    errors = 0;
    handovers = 0;
    for (int port = 0; port < PORTS; port++) begin
      port_core[port] = 1'b0;
      port_rd_en[port] = 1'b0;
      port_rd_bank[port] = 1'b0;
      port_rd_col[port] = '0;
      port_wr_en[port] = 1'b0;
      port_wr_bank[port] = 1'b0;
      port_wr_col[port] = '0;
      port_wr_data[port] = '0;
      port_last_col[port] = 0;
      port_read_col[port] = 0;
    end
    for (int core = 0; core < CORES; core++) begin
      dec_rd_en[core] = 1'b0;
      dec_rd_take[core] = 1'b0;
      dec_rd_bank[core] = 1'b0;
      dec_rd_col[core] = '0;
      dec_rd_written[core] = 1'b0;
      dec_rd_lo[core] = '0;
      dec_rd_hi[core] = '0;
    end
    read_open = '0;
    write_open = '0;
    decoder_open = '0;

    idle(4);
    rst_n <= 1'b1;

    if (clash_kind != 0) begin
      clash_for_checker(clash_kind);
      legal_done = 1'b1;
      done = 1'b1;
    end else begin
      load_all_columns();
      for (int port = 0; port < PORTS; port++) begin
        for (int core = 0; core < CORES; core++) begin
          for (int bank = 0; bank < BANKS; bank++) begin
            one_column(port, core, bank);
          end
        end
      end
      all_ports_busy(40, 0, 0, 0, 1, 1'b1);
      all_ports_busy(40, 1, 1, 0, 1, 1'b0);
      all_ports_busy(40, 1, 0, 0, 0, 1'b1);
      for (int core = 0; core < CORES; core++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          handover(core, bank);
        end
      end
      random_traffic(RANDOM_CYCLES / 2);
      reset_in_traffic();
      load_all_columns();
      random_traffic(RANDOM_CYCLES / 2);
      // the last returns are checked at the edge this process also wakes on
      idle(2);
      expect_all_returned();
      summary("legal traffic");
      legal_done = 1'b1;

      wait (clash_go === 1'b1);
      clashes_fill_wins();
      idle(2);
      expect_all_returned();
      summary("after the clashes");
      done = 1'b1;
    end
  end

endmodule

`default_nettype wire
