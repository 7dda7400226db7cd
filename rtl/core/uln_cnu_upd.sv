module uln_cnu_upd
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
    output logic early_valid,
    output logic [TAG_W-1:0] early_tag,
    output logic out_valid,
    output logic [LANES-1:0][APP_W-1:0] out_app,
    output logic [LANES-1:0] out_r_sign,
    output logic [LANES-1:0] out_hd,
    output logic [TAG_W-1:0] out_tag
);

  localparam int unsigned SUM_W = APP_W + 1;
  localparam int unsigned R_W = CM_MAG_W + 1;
  localparam logic signed [SUM_W-1:0] APP_LIMIT = SUM_W'(APP_MAX);

  typedef struct packed {
    logic [LANES-1:0][APP_W-1:0] app;
    logic [LANES-1:0] r_sign;
    logic [LANES-1:0] hd;
    logic [TAG_W-1:0] tag;
  } app_word_t;

  if (UPD_LATENCY < 2) begin : g_bad_latency
    $error("uln_cnu_upd needs UPD_LATENCY >= 2");
  end

  // message select
  // the stored term is the one's complement of a negative message, and its carry-in is the sign
  logic select_valid;
  logic [TAG_W-1:0] select_tag;
  logic [LANES-1:0][Q_W-1:0] select_q;
  logic [LANES-1:0][R_W-1:0] select_r;
  logic [LANES-1:0] select_sign;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid <= 1'b0;
    end else begin
      select_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      select_tag <= in_tag;
      select_q   <= in_q;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [CM_MAG_W-1:0] mag;
        logic sign;

        mag  = (in_edge == in_idx[lane]) ? in_min2[lane] : in_min1[lane];
        sign = in_parity[lane] ^ in_q[lane][Q_W-1];
        select_r[lane] <= {1'b0, mag} ^ {R_W{sign}};
        select_sign[lane] <= sign;
      end
    end
  end

  // saturating app add
  app_word_t add_word;

  always_comb begin
    add_word.tag = select_tag;
    add_word.r_sign = select_sign;
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [SUM_W-1:0] sum;

      sum = SUM_W'($signed(select_q[lane])) + SUM_W'($signed(select_r[lane])) +
          SUM_W'(select_sign[lane]);
      if (sum > APP_LIMIT) begin
        add_word.app[lane] = APP_W'(APP_LIMIT);
      end else if (sum < -APP_LIMIT) begin
        add_word.app[lane] = APP_W'(-APP_LIMIT);
      end else begin
        add_word.app[lane] = sum[APP_W-1:0];
      end
      add_word.hd[lane] = sum[SUM_W-1];
    end
  end

  // output delay
  logic [UPD_LATENCY-2:0] out_valid_pipe;
  app_word_t out_pipe[UPD_LATENCY-1];

  for (genvar step = 0; step < UPD_LATENCY - 1; step++) begin : g_out
    logic valid_in;
    app_word_t word_in;

    if (step == 0) begin : g_from_add
      assign valid_in = select_valid;
      assign word_in  = add_word;
    end else begin : g_from_pipe
      assign valid_in = out_valid_pipe[step-1];
      assign word_in  = out_pipe[step-1];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid_pipe[step] <= 1'b0;
      end else begin
        out_valid_pipe[step] <= valid_in;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_in) begin
        out_pipe[step] <= word_in;
      end
    end
  end

  // the word that leaves next cycle, for memories that take their write controls early
  if (UPD_LATENCY == 2) begin : g_early_add
    assign early_valid = select_valid;
    assign early_tag   = select_tag;
  end else begin : g_early_pipe
    assign early_valid = out_valid_pipe[UPD_LATENCY-3];
    assign early_tag   = out_pipe[UPD_LATENCY-3].tag;
  end

  assign out_valid = out_valid_pipe[UPD_LATENCY-2];
  assign out_app = out_pipe[UPD_LATENCY-2].app;
  assign out_r_sign = out_pipe[UPD_LATENCY-2].r_sign;
  assign out_hd = out_pipe[UPD_LATENCY-2].hd;
  assign out_tag = out_pipe[UPD_LATENCY-2].tag;

endmodule
