`default_nettype none
module uln_datapath_chk_shifter
  import uln_pkg::*;
#(
    parameter int unsigned LANES  = 384,
    parameter int unsigned WIDTH  = 9,
    parameter int unsigned TAG_W  = 1,
    parameter int unsigned STAGES = 3
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [LANES-1:0][WIDTH-1:0] in_data,
    input logic [ZC_W-1:0] in_shift,
    input logic [ZC_W-1:0] in_zc,
    input logic [TAG_W-1:0] in_tag,
    input logic out_valid,
    input logic [LANES-1:0][WIDTH-1:0] out_data,
    input logic [TAG_W-1:0] out_tag
);

  // caller contract
  a_zc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (in_zc >= ZC_W'(2)) && (in_zc <= ZC_W'(LANES)));

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_shift < in_zc);

  // expected lanes 0 and zc - 1
  logic [STAGES-1:0] valid_pipe;
  logic [TAG_W-1:0] tag_pipe[STAGES];
  logic [ZC_W-1:0] zc_pipe[STAGES];
  logic [WIDTH-1:0] low_pipe[STAGES];
  logic [WIDTH-1:0] high_pipe[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[0]  <= in_tag;
    zc_pipe[0]   <= in_zc;
    low_pipe[0]  <= in_data[in_shift];
    high_pipe[0] <= (in_shift == '0) ? in_data[in_zc-1'b1] : in_data[in_shift-1'b1];
    for (int step = 1; step < STAGES; step++) begin
      tag_pipe[step]  <= tag_pipe[step-1];
      zc_pipe[step]   <= zc_pipe[step-1];
      low_pipe[step]  <= low_pipe[step-1];
      high_pipe[step] <= high_pipe[step-1];
    end
  end

  logic upper_clear;

  always_comb begin
    upper_clear = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (ZC_W'(lane) >= zc_pipe[STAGES-1] && out_data[lane] != '0) begin
        upper_clear = 1'b0;
      end
    end
  end

  // latency and contents
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_pipe[STAGES-1]);

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_tag == tag_pipe[STAGES-1]);

  a_lane_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_data[0] == low_pipe[STAGES-1]);

  a_lane_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_data[zc_pipe[STAGES-1]-1'b1] == high_pipe[STAGES-1]);

  a_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> upper_clear);

endmodule
`default_nettype wire
