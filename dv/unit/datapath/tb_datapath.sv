`default_nettype none

// the make rule names the bench module in DATAPATH_BENCH
module tb_datapath #(
    parameter int unsigned SEED = 1,
    parameter bit LARGE = 1'b1
);
  import uln_pkg::*;

  logic small_done;
  logic large_done;
  int unsigned small_errors;
  int unsigned large_errors;

  `DATAPATH_BENCH #(
      .LANES(32),
      .SEED (SEED)
  ) u_small (
      .done  (small_done),
      .errors(small_errors)
  );

  // left out of the 32-lane builds of the mutant runs
  if (LARGE) begin : g_large
    `DATAPATH_BENCH #(
        .LANES(MAX_ZC),
        .SEED (SEED + 10)
    ) u_large (
        .done  (large_done),
        .errors(large_errors)
    );
  end else begin : g_no_large
    assign large_done   = 1'b1;
    assign large_errors = 0;
  end

  bench_verdict u_verdict (.*);

endmodule

`default_nettype wire
