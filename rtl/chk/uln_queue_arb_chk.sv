`default_nettype none

module uln_queue_arb_chk
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_QUEUES-1:0] request,
    input logic grant_valid,
    input logic [QUEUE_W-1:0] grant_queue,
    input logic grant_take
);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> request[grant_queue]);

  a_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (request != '0));

  // a grant not taken keeps its queue, so a later request cannot replace it
  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid && !grant_take |=>
      grant_valid && $stable(
      grant_queue
  ));

endmodule

`default_nettype wire
