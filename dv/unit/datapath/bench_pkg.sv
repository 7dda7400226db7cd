`default_nettype none

package bench_pkg;

  // mutant runs stop at the first failed check
  function automatic void count_error(ref int unsigned errors, input int unsigned limit,
                                      input string what);
    errors++;
    if (errors <= limit) begin
      $display("%s", what);
    end
    if ($test$plusargs("first_fail")) $fatal(1, "stopped at the first failed check");
  endfunction

endpackage

`default_nettype wire
