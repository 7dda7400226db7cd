`default_nettype none
module uln_datapath_chk_cnu_min
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned TAG_W = 1,
    parameter int unsigned MIN_LATENCY = 2,
    parameter int unsigned RES_LATENCY = 2,
    localparam int unsigned RANK_W = $clog2(MAX_ROW_DEGREE)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic in_last,
    input logic [RANK_W-1:0] in_edge,
    input logic [LANES-1:0][APP_W-1:0] in_app,
    input logic [LANES-1:0][CH_LLR_W-1:0] in_r_old,
    input logic [OFFSET_W-1:0] in_offset,
    input logic [TAG_W-1:0] in_tag,
    input logic q_valid,
    input logic [LANES-1:0][Q_W-1:0] q_data,
    input logic [LANES-1:0] q_hd,
    input logic [RANK_W-1:0] q_edge,
    input logic [TAG_W-1:0] q_tag,
    input logic res_valid,
    input logic [LANES-1:0][CM_MAG_W-1:0] res_min1,
    input logic [LANES-1:0][CM_MAG_W-1:0] res_min2,
    input logic [LANES-1:0][RANK_W-1:0] res_idx,
    input logic [LANES-1:0] res_parity,
    input logic [TAG_W-1:0] res_tag
);

  localparam int unsigned MIN_ROW_DEGREE = 3;
  localparam logic [APP_W-1:0] APP_WRAP = {1'b1, {(APP_W - 1) {1'b0}}};
  localparam logic [Q_W-1:0] Q_WRAP = {1'b1, {(Q_W - 1) {1'b0}}};
  logic [LANES-1:0] app_wrap;
  logic [LANES-1:0] q_wrap;
  logic [LANES-1:0] q_negative;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int r_value;
      r_value = int'(in_r_old[lane][CM_MAG_W-1:0]);
      if (in_r_old[lane][CM_MAG_W]) begin
        r_value = -r_value;
      end
      app_wrap[lane] = (in_app[lane] == APP_WRAP);
      q_wrap[lane] = (q_data[lane] == Q_WRAP);
      q_negative[lane] = (int'($signed(in_app[lane])) - r_value < 0);
    end
  end

  // layer framing
  logic layer_open;
  logic [RANK_W-1:0] edge_count;
  logic [OFFSET_W-1:0] layer_offset;
  logic [MAX_ROW_DEGREE-1:0] ranks_seen;
  logic [LANES-1:0] layer_parity;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layer_open   <= 1'b0;
      edge_count   <= '0;
      layer_offset <= '0;
      ranks_seen   <= '0;
      layer_parity <= '0;
    end else if (in_valid) begin
      layer_open   <= !in_last;
      edge_count   <= in_first ? RANK_W'(1) : edge_count + 1'b1;
      layer_offset <= in_offset;
      ranks_seen   <= (in_first ? '0 : ranks_seen) | (MAX_ROW_DEGREE'(1) << in_edge);
      layer_parity <= (in_first ? '0 : layer_parity) ^ q_negative;
    end
  end

  a_first_closed :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> !layer_open);

  a_column_in_layer :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_first |-> layer_open);

  a_degree_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_last |-> !in_first && (edge_count >= RANK_W'(MIN_ROW_DEGREE - 1)));

  a_degree_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_first |-> edge_count < RANK_W'(MAX_ROW_DEGREE));

  a_edge_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_edge < RANK_W'(MAX_ROW_DEGREE));

  a_edge_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_first |-> !ranks_seen[in_edge]);

  a_offset_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_first |-> in_offset == layer_offset);

  a_app_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> app_wrap == '0);

  // q side
  logic [MIN_LATENCY-1:0] q_valid_pipe;
  logic [RANK_W-1:0] q_edge_pipe[MIN_LATENCY];
  logic [TAG_W-1:0] q_tag_pipe[MIN_LATENCY];
  logic [LANES-1:0] q_hd_pipe[MIN_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_valid_pipe <= '0;
    end else begin
      q_valid_pipe <= (MIN_LATENCY)'({q_valid_pipe, in_valid});
    end
  end

  always_ff @(posedge clk) begin
    q_edge_pipe[0] <= in_edge;
    q_tag_pipe[0]  <= in_tag;
    for (int lane = 0; lane < LANES; lane++) begin
      q_hd_pipe[0][lane] <= in_app[lane][APP_W-1];
    end
    for (int step = 1; step < MIN_LATENCY; step++) begin
      q_edge_pipe[step] <= q_edge_pipe[step-1];
      q_tag_pipe[step]  <= q_tag_pipe[step-1];
      q_hd_pipe[step]   <= q_hd_pipe[step-1];
    end
  end

  a_q_latency :
  assert property (@(posedge clk) disable iff (!rst_n) q_valid == q_valid_pipe[MIN_LATENCY-1]);

  a_q_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_valid |-> (q_edge == q_edge_pipe[MIN_LATENCY-1]) && (q_tag == q_tag_pipe[MIN_LATENCY-1]));

  a_q_hd :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_valid |-> q_hd == q_hd_pipe[MIN_LATENCY-1]);

  a_q_range :
  assert property (@(posedge clk) disable iff (!rst_n) q_valid |-> q_wrap == '0);

  // result side
  logic [RES_LATENCY-1:0] res_valid_pipe;
  logic [TAG_W-1:0] res_tag_pipe[RES_LATENCY];
  logic [OFFSET_W-1:0] res_offset_pipe[RES_LATENCY];
  logic [MAX_ROW_DEGREE-1:0] res_ranks_pipe[RES_LATENCY];
  logic [LANES-1:0] res_parity_pipe[RES_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid_pipe <= '0;
    end else begin
      res_valid_pipe <= (RES_LATENCY)'({res_valid_pipe, in_valid && in_last});
    end
  end

  always_ff @(posedge clk) begin
    res_tag_pipe[0] <= in_tag;
    res_offset_pipe[0] <= in_offset;
    res_ranks_pipe[0] <= ranks_seen | (MAX_ROW_DEGREE'(1) << in_edge);
    res_parity_pipe[0] <= (in_first ? '0 : layer_parity) ^ q_negative;
    for (int step = 1; step < RES_LATENCY; step++) begin
      res_tag_pipe[step] <= res_tag_pipe[step-1];
      res_offset_pipe[step] <= res_offset_pipe[step-1];
      res_ranks_pipe[step] <= res_ranks_pipe[step-1];
      res_parity_pipe[step] <= res_parity_pipe[step-1];
    end
  end

  logic [LANES-1:0] res_ordered;
  logic [LANES-1:0] res_in_layer;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      res_ordered[lane] = (res_min1[lane] <= res_min2[lane])
          && (res_min2[lane] <= ~res_offset_pipe[RES_LATENCY-1]);
      res_in_layer[lane] = (res_idx[lane] < RANK_W'(MAX_ROW_DEGREE))
          && res_ranks_pipe[RES_LATENCY-1][res_idx[lane]];
    end
  end

  a_res_latency :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid == res_valid_pipe[RES_LATENCY-1]);

  a_res_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_tag == res_tag_pipe[RES_LATENCY-1]);

  a_res_minima :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> &res_ordered);

  a_res_index :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> &res_in_layer);

  a_res_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_parity == res_parity_pipe[RES_LATENCY-1]);

endmodule
`default_nettype wire
