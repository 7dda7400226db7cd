`default_nettype none
module uln_datapath_chk_cnu_upd
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned TAG_W = 1,
    parameter int unsigned UPD_LATENCY = 2,
    localparam int unsigned RANK_W = $clog2(MAX_ROW_DEGREE)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [LANES-1:0][Q_W-1:0] in_q,
    input logic [RANK_W-1:0] in_edge,
    input logic [LANES-1:0][CM_MAG_W-1:0] in_min1,
    input logic [LANES-1:0][CM_MAG_W-1:0] in_min2,
    input logic [LANES-1:0][RANK_W-1:0] in_idx,
    input logic [LANES-1:0] in_parity,
    input logic [TAG_W-1:0] in_tag,
    input logic early_valid,
    input logic [TAG_W-1:0] early_tag,
    input logic out_valid,
    input logic [LANES-1:0][APP_W-1:0] out_app,
    input logic [LANES-1:0] out_r_sign,
    input logic [LANES-1:0] out_hd,
    input logic [TAG_W-1:0] out_tag
);

  localparam logic [Q_W-1:0] Q_WRAP = {1'b1, {(Q_W - 1) {1'b0}}};
  localparam logic [APP_W-1:0] APP_WRAP = {1'b1, {(APP_W - 1) {1'b0}}};

  logic [LANES-1:0] q_wrap;
  logic [LANES-1:0] minima_ordered;
  logic [LANES-1:0] idx_in_range;
  logic [LANES-1:0] app_wrap;
  logic [LANES-1:0] app_sign;
  logic [LANES-1:0] r_sign;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      q_wrap[lane] = (in_q[lane] == Q_WRAP);
      minima_ordered[lane] = (in_min1[lane] <= in_min2[lane]);
      idx_in_range[lane] = (in_idx[lane] < RANK_W'(MAX_ROW_DEGREE));
      app_wrap[lane] = (out_app[lane] == APP_WRAP);
      app_sign[lane] = out_app[lane][APP_W-1];
      r_sign[lane] = in_parity[lane] ^ in_q[lane][Q_W-1];
    end
  end

  // caller contract
  a_q_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> q_wrap == '0);

  a_edge_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_edge < RANK_W'(MAX_ROW_DEGREE));

  a_minima_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> &minima_ordered);

  a_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> &idx_in_range);

  // latency and outputs
  logic [UPD_LATENCY-1:0] valid_pipe;
  logic [TAG_W-1:0] tag_pipe[UPD_LATENCY];
  logic [LANES-1:0] sign_pipe[UPD_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= (UPD_LATENCY)'({valid_pipe, in_valid});
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[0]  <= in_tag;
    sign_pipe[0] <= r_sign;
    for (int step = 1; step < UPD_LATENCY; step++) begin
      tag_pipe[step]  <= tag_pipe[step-1];
      sign_pipe[step] <= sign_pipe[step-1];
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_pipe[UPD_LATENCY-1]);

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_tag == tag_pipe[UPD_LATENCY-1]);

  a_early_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_valid == valid_pipe[UPD_LATENCY-2]);

  a_early_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      early_valid |-> early_tag == tag_pipe[UPD_LATENCY-2]);

  a_r_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_r_sign == sign_pipe[UPD_LATENCY-1]);

  a_app_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> app_wrap == '0);

  a_hd :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_hd == app_sign);

endmodule
`default_nettype wire
