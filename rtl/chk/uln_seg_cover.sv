`default_nettype none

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
    input logic kill_emit,
    input logic [HARQ_FMT_W-1:0] harq_format,
    input logic stride_error,
    input logic [HARQ_FMT_W-1:0] job_format
);

  logic decode_block;
  logic [K_W-1:0] filler;

  assign decode_block = blk_fire && !encode;
  assign filler = blk_params.k - blk_params.k_prime;

  // lifting sizes, each set on both base graphs, one point each because Verilator merges the
  // points of a generate loop into one
  c_set0_bg1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && !blk_params.bg2 && blk_params.set_idx == SET_W'(0));
  c_set0_bg2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && blk_params.bg2 && blk_params.set_idx == SET_W'(0));
  c_set1_bg1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && !blk_params.bg2 && blk_params.set_idx == SET_W'(1));
  c_set1_bg2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && blk_params.bg2 && blk_params.set_idx == SET_W'(1));
  c_set2_bg1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && !blk_params.bg2 && blk_params.set_idx == SET_W'(2));
  c_set2_bg2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && blk_params.bg2 && blk_params.set_idx == SET_W'(2));
  c_set3_bg1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && !blk_params.bg2 && blk_params.set_idx == SET_W'(3));
  c_set3_bg2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && blk_params.bg2 && blk_params.set_idx == SET_W'(3));
  c_set4_bg1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && !blk_params.bg2 && blk_params.set_idx == SET_W'(4));
  c_set4_bg2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && blk_params.bg2 && blk_params.set_idx == SET_W'(4));
  c_set5_bg1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && !blk_params.bg2 && blk_params.set_idx == SET_W'(5));
  c_set5_bg2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && blk_params.bg2 && blk_params.set_idx == SET_W'(5));
  c_set6_bg1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && !blk_params.bg2 && blk_params.set_idx == SET_W'(6));
  c_set6_bg2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && blk_params.bg2 && blk_params.set_idx == SET_W'(6));
  c_set7_bg1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && !blk_params.bg2 && blk_params.set_idx == SET_W'(7));
  c_set7_bg2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && blk_params.bg2 && blk_params.set_idx == SET_W'(7));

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

  // starting position numerator of each RV on both base graphs
  c_k0_rv0_bg1 :
  cover property (@(posedge clk) disable iff (!rst_n) k0_step && !bg2 && rv == 2'd0);
  c_k0_rv0_bg2 :
  cover property (@(posedge clk) disable iff (!rst_n) k0_step && bg2 && rv == 2'd0);
  c_k0_rv1_bg1 :
  cover property (@(posedge clk) disable iff (!rst_n) k0_step && !bg2 && rv == 2'd1);
  c_k0_rv1_bg2 :
  cover property (@(posedge clk) disable iff (!rst_n) k0_step && bg2 && rv == 2'd1);
  c_k0_rv2_bg1 :
  cover property (@(posedge clk) disable iff (!rst_n) k0_step && !bg2 && rv == 2'd2);
  c_k0_rv2_bg2 :
  cover property (@(posedge clk) disable iff (!rst_n) k0_step && bg2 && rv == 2'd2);
  c_k0_rv3_bg1 :
  cover property (@(posedge clk) disable iff (!rst_n) k0_step && !bg2 && rv == 2'd3);
  c_k0_rv3_bg2 :
  cover property (@(posedge clk) disable iff (!rst_n) k0_step && bg2 && rv == 2'd3);

  // descriptor validation, one point per rule in check order
  c_rule_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) rule_error[0]);
  c_rule_unsupported :
  cover property (@(posedge clk) disable iff (!rst_n) rule_error[1]);
  c_rule_tbs :
  cover property (@(posedge clk) disable iff (!rst_n) rule_error[2]);
  c_rule_fields :
  cover property (@(posedge clk) disable iff (!rst_n) rule_error[3]);
  c_rule_zc_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) rule_error[4]);
  c_rule_ncb_filler :
  cover property (@(posedge clk) disable iff (!rst_n) rule_error[5]);
  c_rule_harq_stride :
  cover property (@(posedge clk) disable iff (!rst_n) rule_error[6]);
  c_rule_g_multiple :
  cover property (@(posedge clk) disable iff (!rst_n) rule_error[7]);
  c_rule_e_symbols :
  cover property (@(posedge clk) disable iff (!rst_n) rule_error[8]);
  c_rule_e_range :
  cover property (@(posedge clk) disable iff (!rst_n) rule_error[9]);

  // soft-buffer formats
  logic [HARQ_FMT_W-1:0] last_format;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_format <= '0;
    end else begin
      last_format <= harq_format;
    end
  end

  c_harq_format_change :
  cover property (@(posedge clk) disable iff (!rst_n) harq_format != last_format);
  c_harq_block_6bit :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && blk_params.harq_format == HARQ_FMT_6BIT);
  c_harq_block_4bit :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_block && blk_params.harq_format == HARQ_FMT_4BIT);
  c_rule_harq_stride_6bit :
  cover property (@(posedge clk) disable iff (!rst_n) stride_error && job_format == HARQ_FMT_6BIT);
  c_rule_harq_stride_4bit :
  cover property (@(posedge clk) disable iff (!rst_n) stride_error && job_format == HARQ_FMT_4BIT);

  // kills
  c_kill_calc :
  cover property (@(posedge clk) disable iff (!rst_n) kill_calc);
  c_kill_emit :
  cover property (@(posedge clk) disable iff (!rst_n) kill_emit);

endmodule

`default_nettype wire
