module uln_formal_core_issue_chk
  import uln_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic fired,
    input logic app_rd_en,
    input logic [COL_W-1:0] app_rd_col,
    input logic wr_valid,
    input logic [COL_W-1:0] wr_col,
    input logic [LANES-1:0][APP_W-1:0] wr_app,
    input logic shift_valid,
    input logic [LANES-1:0][APP_W-1:0] shift_data
);

  // reads in flight and column values
  logic [MAX_COLS-1:0] in_flight;
  logic [MAX_COLS-1:0] holds_value;
  logic [LANES-1:0][APP_W-1:0] app_value[MAX_COLS];
  logic check_value;
  logic [LANES-1:0][APP_W-1:0] expected;
  logic write_hit;

  assign write_hit = wr_valid && (wr_col == app_rd_col);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_flight   <= '0;
      holds_value <= '0;
    end else begin
      if (wr_valid) begin
        in_flight[wr_col]   <= 1'b0;
        holds_value[wr_col] <= 1'b1;
      end
      if (fired) begin
        in_flight[app_rd_col] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      app_value[wr_col] <= wr_app;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_value <= 1'b0;
    end else begin
      check_value <= app_rd_en && !flush && (holds_value[app_rd_col] || write_hit);
    end
  end

  always_ff @(posedge clk) begin
    if (app_rd_en) begin
      expected <= write_hit ? wr_app : app_value[app_rd_col];
    end
  end

  a_no_read_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      fired |-> !in_flight[app_rd_col] || write_hit);

  a_read_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_valid && check_value |-> shift_data == expected);

endmodule
