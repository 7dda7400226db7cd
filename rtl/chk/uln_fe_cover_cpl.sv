`default_nettype none

module uln_fe_cover_cpl
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ring_full,
    input logic cpl_enable,
    input logic [RING_IDX_W-1:0] cpl_prod,
    input logic [RING_IDX_W-1:0] cpl_cons
);

  // completion ring full
  c_cpl_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_full && cpl_enable && cpl_prod != cpl_cons);

endmodule

`default_nettype wire
