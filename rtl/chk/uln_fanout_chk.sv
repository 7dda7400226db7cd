`default_nettype none

module uln_fanout_chk
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned NUM_CORES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic fill_rd_en,
    input logic fill_core,
    input logic [LANES-1:0][SOFT_W-1:0] fill_part[NUM_CORES],
    input logic comb_rd_en,
    input logic comb_core,
    input logic [LANES-1:0][SOFT_W-1:0] comb_part[NUM_CORES]
);

  // the read data of both load ports is the OR of every core's part, so only the core addressed
  // by the read of the cycle before may return anything but zero
  logic [NUM_CORES-1:0] fill_addressed;
  logic [NUM_CORES-1:0] comb_addressed;
  logic [NUM_CORES-1:0] fill_returned;
  logic [NUM_CORES-1:0] comb_returned;

  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_CORES; index++) begin
      fill_addressed[index] <= fill_rd_en && (fill_core == index[0]);
      comb_addressed[index] <= comb_rd_en && (comb_core == index[0]);
    end
  end

  always_comb begin
    for (int index = 0; index < NUM_CORES; index++) begin
      fill_returned[index] = (fill_part[index] != '0);
      comb_returned[index] = (comb_part[index] != '0);
    end
  end

  a_fill_part :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_returned & ~fill_addressed) == '0);

  a_comb_part :
  assert property (@(posedge clk) disable iff (!rst_n) (comb_returned & ~comb_addressed) == '0);

endmodule

`default_nettype wire
