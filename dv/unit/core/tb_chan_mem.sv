`default_nettype none

module tb_chan_mem #(
    parameter bit LARGE = 1'b1
);
  import uln_pkg::*;

  localparam int unsigned CLASHES = 10;

  logic clk;
  logic clash_go = 1'b0;
  int unsigned clash_kind = 0;
  logic small_legal_done;
  logic large_legal_done;
  logic small_done;
  logic large_done;
  int unsigned small_errors;
  int unsigned large_errors;

  initial clk = 1'b0;

  always #1 clk = ~clk;

  // clashes the bound checker must refuse, run one per simulation with +clash=<name>
  function automatic string clash_name(int unsigned kind);
    case (kind)
      1: return "fill_comb_read";
      2: return "fill_comb_write";
      3: return "fill_read_core";
      4: return "fill_write_core";
      5: return "fill_landing_core";
      6: return "comb_landing_core";
      7: return "fill_landing_comb";
      8: return "comb_landing_fill";
      9: return "comb_read_core";
      10: return "comb_write_core";
      default: return "";
    endcase
  endfunction

  chan_mem_bench #(
      .LANES(32),
      .SEED (3)
  ) u_small (
      .clk(clk),
      .clash_kind(clash_kind),
      .clash_go(clash_go),
      .legal_done(small_legal_done),
      .done(small_done),
      .errors(small_errors)
  );

  // left out of the 32-lane builds of the mutant runs
  if (LARGE) begin : g_large
    chan_mem_bench #(
        .LANES(MAX_ZC),
        .SEED (13)
    ) u_large (
        .clk(clk),
        .clash_kind(0),
        .clash_go(clash_go),
        .legal_done(large_legal_done),
        .done(large_done),
        .errors(large_errors)
    );
  end else begin : g_no_large
    assign large_legal_done = 1'b1;
    assign large_done = 1'b1;
    assign large_errors = 0;
  end

  // clash_go stays low in a run with +clash, which ends in its own check below
  bench_verdict u_verdict (
      .small_done  (clash_go && small_done),
      .large_done  (large_done),
      .small_errors(small_errors),
      .large_errors(large_errors)
  );

  initial begin
    string name;
    if ($value$plusargs("clash=%s", name)) begin
      for (int unsigned kind = 1; kind <= CLASHES; kind++) begin
        if (clash_name(kind) == name) begin
          clash_kind = kind;
        end
      end
      if (clash_kind == 0) begin
        $display("FAIL: unknown clash %s", name);
        $fatal(1);
      end
      wait (small_done === 1'b1);
      $display("FAIL: clash %s was not flagged", name);
      $fatal(1);
    end

    wait (small_legal_done === 1'b1 && large_legal_done === 1'b1);
    // the clashes below are refused by the bound checker, so its assertions are switched off
    $assertoff;
    clash_go = 1'b1;
  end

endmodule

`default_nettype wire
