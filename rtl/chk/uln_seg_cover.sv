module uln_seg_cover
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic blk_fire,
    input uln_blk_params_t blk_params,
    input logic encode,
    input logic k0_step,
    input logic bg2,
    input logic [1:0] rv,
    input logic [9:0] rule_error,
    input logic kill_calc,
    input logic kill_emit
);

  logic decode_block;
  logic [K_W-1:0] filler;

  assign decode_block = blk_fire && !encode;
  assign filler = blk_params.k - blk_params.k_prime;

  // lifting sizes, each set on both base graphs
  for (genvar s = 0; s < 8; s++) begin : g_set
    c_bg1 :
    cover property (@(posedge clk) disable iff (!rst_n)
        decode_block && !blk_params.bg2 && blk_params.set_idx == SET_W'(s));
    c_bg2 :
    cover property (@(posedge clk) disable iff (!rst_n)
        decode_block && blk_params.bg2 && blk_params.set_idx == SET_W'(s));
  end

  // decode corners
  c_zc_min :
  cover property (@(posedge clk) disable iff (!rst_n) decode_block && blk_params.zc == ZC_W'(2));
  c_filler_four_columns :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && 32'(filler) >= 32'(blk_params.zc) * 4);
  c_repetition :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && 32'(blk_params.e) > 32'(blk_params.ncb) - 32'(filler));
  c_multi_block :
  cover property (@(posedge clk) disable iff (!rst_n) decode_block && blk_params.block != '0);
  c_encode_multi_block :
  cover property (@(posedge clk) disable iff (!rst_n) blk_fire && encode && blk_params.block != '0);

  // starting position numerator of each redundancy version on both base graphs
  for (genvar v = 0; v < 4; v++) begin : g_k0
    c_bg1 :
    cover property (@(posedge clk) disable iff (!rst_n) k0_step && !bg2 && rv == 2'(v));
    c_bg2 :
    cover property (@(posedge clk) disable iff (!rst_n) k0_step && bg2 && rv == 2'(v));
  end

  // descriptor validation, one point per rule in check order
  for (genvar r = 0; r < 10; r++) begin : g_rule
    c_error :
    cover property (@(posedge clk) disable iff (!rst_n) rule_error[r]);
  end

  // kills
  c_kill_calc :
  cover property (@(posedge clk) disable iff (!rst_n) kill_calc);
  c_kill_emit :
  cover property (@(posedge clk) disable iff (!rst_n) kill_emit);

endmodule
