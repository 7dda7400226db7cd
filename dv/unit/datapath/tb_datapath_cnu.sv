`default_nettype none

module tb_datapath_cnu #(
    parameter bit LARGE = 1'b1
);
  import uln_pkg::*;

  logic small_done;
  logic large_done;
  int unsigned small_errors;
  int unsigned large_errors;

  datapath_cnu_bench #(
      .LANES(32),
      .SEED (2)
  ) u_small (
      .done  (small_done),
      .errors(small_errors)
  );

  // left out of the 32-lane builds of the mutant runs
  if (LARGE) begin : g_large
    datapath_cnu_bench #(
        .LANES(MAX_ZC),
        .SEED (12)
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
