module uln_core_unload
  import uln_pkg::*;
  import uln_core_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [ZC_W-1:0] zc,
    input logic [K_W-1:0] k_prime,
    input logic [LANES-1:0] lane_mask,

    input logic rot_wr_en,
    input logic [COL_W-1:0] rot_wr_col,
    input logic [shift_width(LANES)-1:0] rot_wr_shift,

    output logic app_rd_en,
    output logic [COL_W-1:0] app_rd_col,
    input logic [LANES-1:0][APP_W-1:0] app_rd_data,

    output logic shift_valid,
    output logic [LANES-1:0][APP_W-1:0] shift_data,
    output logic [ZC_W-1:0] shift_amount,
    input logic back_valid,
    input logic [LANES-1:0][APP_W-1:0] back_data,

    output logic crc_valid,
    output logic [LANES-1:0] crc_bits,
    output logic done,

    input logic res_rd_en,
    input logic [RESULT_COL_W-1:0] res_rd_col,
    output logic [LANES-1:0] res_rd_data
);

  // K' is at most the information columns times the lanes, and the count ends below zero
  localparam int unsigned REM_W = $clog2(RESULT_COLS * LANES + 1) + 1;
  localparam int unsigned SHIFT_W = shift_width(LANES);

  logic running;
  logic [COL_W-1:0] col;
  logic signed [REM_W-1:0] remaining;
  logic [SHIFT_W-1:0] rotation[MAX_COLS];

  // rotation each column is stored with
  always_ff @(posedge clk) begin
    if (rot_wr_en) begin
      rotation[rot_wr_col] <= rot_wr_shift;
    end
  end

  // one information column per cycle until K' bits are out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      col <= '0;
      remaining <= '0;
    end else if (start) begin
      running <= 1'b1;
      col <= '0;
      remaining <= REM_W'(k_prime);
    end else if (running) begin
      col <= col + 1'b1;
      remaining <= remaining - $signed(REM_W'(zc));
      running <= (remaining > $signed(REM_W'(zc)));
    end
  end

  // inverse rotation and app read
  logic s1_valid;
  logic [COL_W-1:0] s1_col;
  logic [SHIFT_W-1:0] s1_rotation;
  logic signed [REM_W-1:0] s1_remaining;
  logic s2_valid;
  logic [ZC_W-1:0] s2_amount;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= running;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_col <= col;
    s1_rotation <= rotation[col];
    s1_remaining <= remaining;
    s2_amount <= (s1_rotation == '0) ? '0 : zc - ZC_W'(s1_rotation);
  end

  assign app_rd_en = s1_valid;
  assign app_rd_col = s1_col;

  assign shift_valid = s2_valid;
  assign shift_data = app_rd_data;
  assign shift_amount = s2_amount;

  // the column number and its bit count travel beside the shifter
  localparam int unsigned TRAVEL = SHIFTER_STAGES + 1;
  logic [COL_W-1:0] col_pipe[TRAVEL];
  logic signed [REM_W-1:0] rem_pipe[TRAVEL];

  always_ff @(posedge clk) begin
    col_pipe[0] <= s1_col;
    rem_pipe[0] <= s1_remaining;
    for (int step = 1; step < TRAVEL; step++) begin
      col_pipe[step] <= col_pipe[step-1];
      rem_pipe[step] <= rem_pipe[step-1];
    end
  end

  // hard decisions into the result buffer and, below K', into the crc
  logic [LANES-1:0] hard;
  logic [LANES-1:0] below_k;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      hard[lane] = back_data[lane][APP_W-1] && lane_mask[lane];
      below_k[lane] = $signed((REM_W)'(lane)) < rem_pipe[TRAVEL-1];
    end
  end

  uln_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(RESULT_COLS)
  ) u_result_buffer (
      .clk(clk),
      .rd_en(res_rd_en),
      .rd_addr(res_rd_col),
      .rd_data(res_rd_data),
      .wr_en(back_valid),
      .wr_addr(RESULT_COL_W'(col_pipe[TRAVEL-1])),
      .wr_data(hard)
  );

  // done once the crc has folded the last column
  localparam int unsigned DONE_DELAY = 3;
  logic [DONE_DELAY-1:0] last_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_valid <= 1'b0;
      last_pipe <= '0;
    end else begin
      crc_valid <= back_valid;
      last_pipe <= {
        last_pipe[DONE_DELAY-2:0], back_valid && (rem_pipe[TRAVEL-1] <= $signed(REM_W'(zc)))
      };
    end
  end

  assign done = last_pipe[DONE_DELAY-1];

  always_ff @(posedge clk) begin
    crc_bits <= hard & below_k;
  end

endmodule
