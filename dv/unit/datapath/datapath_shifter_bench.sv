module datapath_shifter_bench
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 32,
    parameter int unsigned SEED  = 1
) (
    output logic done,
    output int unsigned errors
);

  // reference models update their state with blocking assignments and narrow int helpers
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned WIDTH = APP_W;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned VARIANTS = 3;
  localparam int unsigned MIN_STAGES = 2;
  localparam int unsigned PER_ZC = 24;
  localparam int unsigned RANDOM_ZC = 24;
  localparam int unsigned MIXED_COLUMNS = 600;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned REPORT_LIMIT = 8;

  typedef logic [LANES-1:0][WIDTH-1:0] column_t;

  typedef struct {
    int unsigned due;
    column_t data;
    logic [TAG_W-1:0] tag;
  } expect_t;

  logic clk;
  logic rst_n = 1'b0;
  int unsigned cycle;
  int unsigned issued = 0;
  int unsigned checked[VARIANTS];

  logic in_valid = 1'b0;
  column_t in_data;
  logic [ZC_W-1:0] in_shift;
  logic [ZC_W-1:0] in_zc;
  logic [TAG_W-1:0] in_tag;

  bench_clock #(
      .LANES(LANES),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_clock (
      .clk  (clk),
      .cycle(cycle)
  );

  // reference from the numerics chapter, lane z takes lane (z + s) mod zc
  function automatic column_t rotate(column_t data, int unsigned shift, int unsigned zc);
    column_t result;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      result[lane] = (lane < zc) ? data[(lane+shift)%zc] : '0;
    end
    return result;
  endfunction

  task automatic report(string what);
    bench_pkg::count_error(errors, REPORT_LIMIT, $sformatf(
                           "lanes %0d cycle %0d: %s", LANES, cycle, what));
  endtask

  // devices under test, one per stage count
  for (genvar variant = 0; variant < VARIANTS; variant++) begin : g_dut
    localparam int unsigned STAGES = MIN_STAGES + variant;

    logic out_valid;
    column_t out_data;
    logic [TAG_W-1:0] out_tag;
    expect_t expected[$];

    uln_qc_shifter #(
        .LANES (LANES),
        .WIDTH (WIDTH),
        .TAG_W (TAG_W),
        .STAGES(STAGES)
    ) u_dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_data(in_data),
        .in_shift(in_shift),
        .in_zc(in_zc),
        .in_tag(in_tag),
        .out_valid(out_valid),
        .out_data(out_data),
        .out_tag(out_tag)
    );

    always @(posedge clk) begin
      if (rst_n) begin
        if (expected.size() > 0 && expected[0].due == cycle) begin
          if (!out_valid) begin
            report($sformatf("stages %0d: output missing", STAGES));
          end else if (out_data !== expected[0].data || out_tag !== expected[0].tag) begin
            report($sformatf(
                   "stages %0d: tag %0d got %h expected %h",
                   STAGES,
                   expected[0].tag,
                   out_data,
                   expected[0].data
                   ));
          end
          void'(expected.pop_front());
          checked[variant]++;
        end else if (out_valid !== 1'b0) begin
          report($sformatf("stages %0d: unexpected output", STAGES));
        end
        if (in_valid) begin
          expected.push_back('{cycle + STAGES, rotate(in_data, int'(in_shift), int'(in_zc)), in_tag
                             });
        end
      end
    end
  end

  // stimulus
  task automatic drive(int unsigned zc, int unsigned shift);
    @(posedge clk);
    in_valid <= 1'b1;
    in_zc <= ZC_W'(zc);
    in_shift <= ZC_W'(shift);
    in_tag <= TAG_W'(issued);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      in_data[lane] <= WIDTH'($urandom);
    end
    issued++;
    if ($urandom_range(3) == 0) begin
      repeat ($urandom_range(
          3, 1
      )) begin
        @(posedge clk);
        in_valid <= 1'b0;
        in_zc <= ZC_W'($urandom);
        in_shift <= ZC_W'($urandom);
      end
    end
  endtask

  int unsigned zc_list[$];

  initial begin
    process::self().srandom(SEED);
    done   = 1'b0;
    errors = 0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      in_data[lane] = WIDTH'($urandom);
    end
    in_shift = '0;
    in_zc = ZC_W'(2);
    in_tag = '0;

    // lifting sizes of every set up to the lanes, then arbitrary sizes
    foreach (checked[variant]) checked[variant] = 0;
    uln_tb_code_pkg::code_sizes_load();
    for (int set = 0; set < uln_tb_code_pkg::uln_tb_set_count(); set++) begin
      for (int index = 0; index < uln_tb_code_pkg::uln_tb_lifting_count(); index++) begin
        int zc;
        zc = uln_tb_code_pkg::uln_tb_lifting_size(index);
        if (uln_tb_code_pkg::uln_tb_lifting_set(zc) == set && zc <= int'(LANES)) begin
          zc_list.push_back(zc);
        end
      end
    end
    if (zc_list.size() == 0) report("no lifting size fits the lanes");
    zc_list.push_back(LANES);
    zc_list.push_back(LANES - 1);
    for (int unsigned count = 0; count < RANDOM_ZC; count++) begin
      zc_list.push_back($urandom_range(LANES, 2));
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    foreach (zc_list[entry]) begin
      int unsigned zc;
      zc = zc_list[entry];
      for (int unsigned count = 0; count < PER_ZC; count++) begin
        if (count == 0) begin
          drive(zc, 0);
        end else if (count == 1) begin
          drive(zc, zc - 1);
        end else begin
          drive(zc, $urandom_range(zc - 1));
        end
      end
    end

    // size and shift change every column
    for (int unsigned count = 0; count < MIXED_COLUMNS; count++) begin
      int unsigned zc;
      zc = $urandom_range(LANES, 2);
      drive(zc, $urandom_range(zc - 1));
    end

    @(posedge clk);
    in_valid <= 1'b0;
    repeat (MIN_STAGES + VARIANTS + 2) @(posedge clk);

    foreach (checked[variant]) begin
      if (checked[variant] != issued) begin
        report($sformatf("variant %0d checked %0d of %0d columns", variant, checked[variant], issued
               ));
      end
    end
    $display("shifter lanes %0d: %0d columns, %0d sizes, stages 2 to %0d", LANES, issued,
             zc_list.size(), MIN_STAGES + VARIANTS - 1);
    done = 1'b1;
  end

endmodule
