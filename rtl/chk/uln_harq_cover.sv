`default_nettype none

module uln_harq_cover
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,
    input logic block_take,
    input logic block_harq,
    input logic block_first,
    input logic [BLOCK_W-1:0] block_index,
    input logic [HARQ_FMT_W-1:0] block_format,
    input logic [HARQ_FMT_W-1:0] format,
    input logic expand_valid,
    input logic [LANES-1:0] expand_lane_valid,
    input logic [LANES-1:0][SOFT_W-1:0] stored_code,
    input logic combine_valid,
    input logic combining,
    input logic [LANES-1:0] lane_valid,
    input logic [LANES-1:0] lane_filler,
    input logic [LANES-1:0][SOFT_W-1:0] held,
    input logic [LANES-1:0][SOFT_W-1:0] incoming,
    input logic kill_pass,
    input logic kill_writeback
);

  logic saturated;
  logic unused_code;

  always_comb begin
    saturated = 1'b0;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      logic signed [SOFT_W:0] sum;
      sum = $signed({held[lane][SOFT_W-1], held[lane]}) +
          $signed({incoming[lane][SOFT_W-1], incoming[lane]});
      if (lane_valid[lane] && !lane_filler[lane] && (sum > $signed(
              (SOFT_W + 1)'(SOFT_MAX)
          ) || sum < -$signed(
              (SOFT_W + 1)'(SOFT_MAX)
          ))) begin
        saturated = 1'b1;
      end
    end
  end

  // the pattern -2^(W-1) that is never written
  always_comb begin
    unused_code = 1'b0;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      if (expand_lane_valid[lane] &&
          (((format == HARQ_FMT_6BIT) && (stored_code[lane][5:0] == 6'b100000)) ||
           ((format == HARQ_FMT_4BIT) && (stored_code[lane][3:0] == 4'b1000)))) begin
        unused_code = 1'b1;
      end
    end
  end

  // passes
  c_first_transmission :
  cover property (@(posedge clk) disable iff (!rst_n) block_take && block_harq && block_first);
  c_combining :
  cover property (@(posedge clk) disable iff (!rst_n) block_take && block_harq && !block_first);
  c_later_block :
  cover property (@(posedge clk) disable iff (!rst_n) block_take && block_harq && block_index != '0);
  c_combine_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) combine_valid && combining && saturated);

  // stored formats
  for (genvar f = 0; f < 3; f++) begin : g_format
    c_format_first :
    cover property (@(posedge clk) disable iff (!rst_n)
        block_take && block_harq && block_first && (block_format == HARQ_FMT_W'(f)));
    c_format_combined :
    cover property (@(posedge clk) disable iff (!rst_n)
        block_take && block_harq && !block_first && (block_format == HARQ_FMT_W'(f)));
  end

  c_unused_code_read :
  cover property (@(posedge clk) disable iff (!rst_n) expand_valid && unused_code);

  // kills
  c_kill_pass :
  cover property (@(posedge clk) disable iff (!rst_n) kill_pass);
  c_kill_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) kill_writeback);

endmodule

`default_nettype wire
