`default_nettype none

module bench_clock #(
    parameter int unsigned LANES = 32,
    parameter int unsigned WATCHDOG_CYCLES = 100000
) (
    output logic clk,
    output int unsigned cycle
);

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

endmodule

`default_nettype wire
