module uln_formal_rr_accum_chk
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,
    input logic bank_wr_en,
    input logic [LANES-1:0][SOFT_W-1:0] bank_wr_data
);

  localparam logic [SOFT_W-1:0] SOFT_WRAP = {1'b1, {(SOFT_W - 1) {1'b0}}};

  logic [LANES-1:0] soft_wrap;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      soft_wrap[lane] = (bank_wr_data[lane] == SOFT_WRAP);
    end
  end

  a_soft_range :
  assert property (@(posedge clk) disable iff (!rst_n) bank_wr_en |-> soft_wrap == '0);

endmodule
