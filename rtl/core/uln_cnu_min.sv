module uln_cnu_min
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
    output logic q_valid,
    output logic [LANES-1:0][Q_W-1:0] q_data,
    output logic [LANES-1:0] q_hd,
    output logic [RANK_W-1:0] q_edge,
    output logic [TAG_W-1:0] q_tag,
    output logic res_valid,
    output logic [LANES-1:0][CM_MAG_W-1:0] res_min1,
    output logic [LANES-1:0][CM_MAG_W-1:0] res_min2,
    output logic [LANES-1:0][RANK_W-1:0] res_idx,
    output logic [LANES-1:0] res_parity,
    output logic [TAG_W-1:0] res_tag
);

  localparam int unsigned DIFF_W = APP_W + 1;
  localparam logic signed [DIFF_W-1:0] Q_MAX = DIFF_W'(APP_MAX);

  typedef struct packed {
    logic [LANES-1:0][CM_MAG_W-1:0] min1;
    logic [LANES-1:0][CM_MAG_W-1:0] min2;
    logic [LANES-1:0][RANK_W-1:0] idx;
    logic [LANES-1:0] parity;
    logic [TAG_W-1:0] tag;
  } result_t;

  typedef struct packed {
    logic [LANES-1:0][Q_W-1:0] data;
    logic [LANES-1:0] hd;
    logic [RANK_W-1:0] edge_rank;
    logic [TAG_W-1:0] tag;
  } q_word_t;

  if (MIN_LATENCY < 1 || RES_LATENCY < 2) begin : g_bad_latency
    $error("uln_cnu_min needs MIN_LATENCY >= 1 and RES_LATENCY >= 2");
  end

  // subtract old message
  logic absorb_valid;
  logic absorb_first;
  logic absorb_last;
  logic [RANK_W-1:0] absorb_edge;
  logic [OFFSET_W-1:0] absorb_offset;
  logic [TAG_W-1:0] absorb_tag;
  logic [LANES-1:0][Q_W-1:0] absorb_q;
  logic [LANES-1:0] absorb_hd;
  logic [LANES-1:0] absorb_sign;
  logic [LANES-1:0][CM_MAG_W-1:0] absorb_mag;

  logic [LANES-1:0][Q_W-1:0] q_next;
  logic [LANES-1:0] sign_next;
  logic [LANES-1:0][CM_MAG_W-1:0] mag_next;

  // both a - r and r - a are formed side by side so |Q| needs no second carry chain
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [DIFF_W-1:0] app;
      logic signed [DIFF_W-1:0] r_mag;
      logic r_negative;
      logic signed [DIFF_W-1:0] diff;
      logic signed [DIFF_W-1:0] diff_neg;
      logic over;

      app = DIFF_W'($signed(in_app[lane]));
      r_mag = DIFF_W'(in_r_old[lane][CM_MAG_W-1:0]);
      r_negative = in_r_old[lane][CM_MAG_W];

      diff = app + (r_negative ? r_mag : ~r_mag) + DIFF_W'(!r_negative);
      diff_neg = ~app + (r_negative ? ~r_mag : r_mag) + DIFF_W'({r_negative, !r_negative});

      if (diff > Q_MAX) begin
        q_next[lane] = Q_W'(Q_MAX);
      end else if (diff < -Q_MAX) begin
        q_next[lane] = Q_W'(-Q_MAX);
      end else begin
        q_next[lane] = diff[Q_W-1:0];
      end
      sign_next[lane] = diff[DIFF_W-1];

      over = (!diff[DIFF_W-1] && |diff[DIFF_W-2:CM_MAG_W])
          || (!diff_neg[DIFF_W-1] && |diff_neg[DIFF_W-2:CM_MAG_W]);
      if (over) begin
        mag_next[lane] = CM_MAG_W'(CM_MAG_MAX);
      end else if (diff[DIFF_W-1]) begin
        mag_next[lane] = diff_neg[CM_MAG_W-1:0];
      end else begin
        mag_next[lane] = diff[CM_MAG_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      absorb_valid <= 1'b0;
    end else begin
      absorb_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      absorb_first <= in_first;
      absorb_last <= in_last;
      absorb_edge <= in_edge;
      absorb_offset <= in_offset;
      absorb_tag <= in_tag;
      absorb_q <= q_next;
      absorb_sign <= sign_next;
      absorb_mag <= mag_next;
      for (int lane = 0; lane < LANES; lane++) begin
        absorb_hd[lane] <= in_app[lane][APP_W-1];
      end
    end
  end

  // two-minimum search
  // compare raw magnitudes to keep the tie rule of the index, and carry the offset copies
  // alongside because no stage is left for a subtract after the last column
  logic [LANES-1:0][CM_MAG_W-1:0] min1;
  logic [LANES-1:0][CM_MAG_W-1:0] min2;
  logic [LANES-1:0][CM_MAG_W-1:0] min1_off;
  logic [LANES-1:0][CM_MAG_W-1:0] min2_off;
  logic [LANES-1:0][RANK_W-1:0] idx;
  logic [LANES-1:0] parity;
  logic [TAG_W-1:0] layer_tag;
  logic layer_done;

  always_ff @(posedge clk) begin
    if (absorb_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [CM_MAG_W-1:0] mag;
        logic [CM_MAG_W:0] reduced;
        logic [CM_MAG_W-1:0] mag_off;
        logic take;

        mag = absorb_mag[lane];
        reduced = {1'b0, mag} - {1'b0, absorb_offset};
        mag_off = reduced[CM_MAG_W] ? '0 : reduced[CM_MAG_W-1:0];
        take = absorb_first || (mag < min1[lane]) || (mag == min1[lane] && absorb_edge < idx[lane]);

        if (take) begin
          min1[lane] <= mag;
          min1_off[lane] <= mag_off;
          idx[lane] <= absorb_edge;
        end
        if (absorb_first) begin
          min2[lane] <= CM_MAG_W'(CM_MAG_MAX);
          min2_off[lane] <= ~absorb_offset;
        end else if (take) begin
          min2[lane] <= min1[lane];
          min2_off[lane] <= min1_off[lane];
        end else if (mag < min2[lane]) begin
          min2[lane] <= mag;
          min2_off[lane] <= mag_off;
        end
        parity[lane] <= absorb_sign[lane] ^ (parity[lane] && !absorb_first);
      end
    end
    if (absorb_valid && absorb_last) begin
      layer_tag <= absorb_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layer_done <= 1'b0;
    end else begin
      layer_done <= absorb_valid && absorb_last;
    end
  end

  // result delay
  logic [RES_LATENCY-2:0] res_valid_pipe;
  result_t res_pipe[RES_LATENCY-1];

  assign res_pipe[0] = '{
          min1: min1_off,
          min2: min2_off,
          idx: idx,
          parity: parity,
          tag: layer_tag
      };
  assign res_valid_pipe[0] = layer_done;

  for (genvar step = 1; step < RES_LATENCY - 1; step++) begin : g_res_delay
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        res_valid_pipe[step] <= 1'b0;
      end else begin
        res_valid_pipe[step] <= res_valid_pipe[step-1];
      end
    end

    always_ff @(posedge clk) begin
      if (res_valid_pipe[step-1]) begin
        res_pipe[step] <= res_pipe[step-1];
      end
    end
  end

  assign res_valid = res_valid_pipe[RES_LATENCY-2];
  assign res_min1 = res_pipe[RES_LATENCY-2].min1;
  assign res_min2 = res_pipe[RES_LATENCY-2].min2;
  assign res_idx = res_pipe[RES_LATENCY-2].idx;
  assign res_parity = res_pipe[RES_LATENCY-2].parity;
  assign res_tag = res_pipe[RES_LATENCY-2].tag;

  // q delay
  logic [MIN_LATENCY-1:0] q_valid_pipe;
  q_word_t q_pipe[MIN_LATENCY];

  assign q_valid_pipe[0] = absorb_valid;
  assign q_pipe[0] = '{data: absorb_q, hd: absorb_hd, edge_rank: absorb_edge, tag: absorb_tag};

  for (genvar step = 1; step < MIN_LATENCY; step++) begin : g_q_delay
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        q_valid_pipe[step] <= 1'b0;
      end else begin
        q_valid_pipe[step] <= q_valid_pipe[step-1];
      end
    end

    always_ff @(posedge clk) begin
      if (q_valid_pipe[step-1]) begin
        q_pipe[step] <= q_pipe[step-1];
      end
    end
  end

  assign q_valid = q_valid_pipe[MIN_LATENCY-1];
  assign q_data = q_pipe[MIN_LATENCY-1].data;
  assign q_hd = q_pipe[MIN_LATENCY-1].hd;
  assign q_edge = q_pipe[MIN_LATENCY-1].edge_rank;
  assign q_tag = q_pipe[MIN_LATENCY-1].tag;

endmodule
