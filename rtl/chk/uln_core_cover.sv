`default_nettype none
module uln_core_cover
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stop,
    input logic [ITER_W-1:0] iterations,
    input logic retry_start,
    input logic kill_start,
    input logic kill_decode,
    input logic kill_unload,
    input logic chan_read
);

  logic stop_before;

  always_ff @(posedge clk) begin
    stop_before <= stop;
  end

  // early termination inside the first sweep
  c_stop_first_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) stop && !stop_before && iterations == ITER_W'(1));
  c_stop_later_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) stop && !stop_before && iterations > ITER_W'(1));

  // second attempt with the retry offset
  c_retry :
  cover property (@(posedge clk) disable iff (!rst_n) retry_start);

  // kills
  c_kill_start :
  cover property (@(posedge clk) disable iff (!rst_n) kill_start);
  c_kill_decode :
  cover property (@(posedge clk) disable iff (!rst_n) kill_decode);
  c_kill_unload :
  cover property (@(posedge clk) disable iff (!rst_n) kill_unload);

  // one-cycle reset while a decoder read of the channel bank is in flight
  c_reset_chan_read :
  cover property (@(posedge clk) rst_n && $past(!rst_n) && $past(rst_n, 2) && $past(chan_read, 2));

endmodule
`default_nettype wire
