`default_nettype none

module uln_seq_cover
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic out_of_order,
    input logic both_decoding,
    input logic kill_token,
    input logic kill_loaded,
    input logic kill_item
);

  // a later block of the job at the head finished on the other core first
  c_cores_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) out_of_order);
  c_cores_both_decoding :
  cover property (@(posedge clk) disable iff (!rst_n) both_decoding);

  // kills
  c_kill_token :
  cover property (@(posedge clk) disable iff (!rst_n) kill_token);
  c_kill_loaded :
  cover property (@(posedge clk) disable iff (!rst_n) kill_loaded);
  c_kill_concat :
  cover property (@(posedge clk) disable iff (!rst_n) kill_item);

endmodule

`default_nettype wire
