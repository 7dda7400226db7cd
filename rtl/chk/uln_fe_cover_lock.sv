`default_nettype none

module uln_fe_cover_lock (
    input logic clk,
    input logic rst_n,
    input logic first_done,
    input logic first_overtaken
);

  // a first transmission whose process stays in the table behind a later killed job
  c_harq_first_kept :
  cover property (@(posedge clk) disable iff (!rst_n) first_done && first_overtaken);

endmodule

`default_nettype wire
