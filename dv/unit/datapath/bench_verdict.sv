`default_nettype none

module bench_verdict
  import uln_pkg::*;
(
    input logic small_done,
    input logic large_done,
    input int unsigned small_errors,
    input int unsigned large_errors
);

  initial begin
    wait (small_done === 1'b1 && large_done === 1'b1);
    if (small_errors != 0 || large_errors != 0) begin
      $display("FAIL: %0d mismatches at 32 lanes, %0d at %0d lanes", small_errors, large_errors,
               MAX_ZC);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule

`default_nettype wire
