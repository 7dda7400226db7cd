`default_nettype none
module uln_datapath_chk_chan
  import uln_pkg::*;
  import uln_core_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned CHAN_LATENCY = 2,
    localparam int unsigned FILL_W = fill_width(LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic core_id,
    input logic fill_core,
    input logic fill_rd_en,
    input logic fill_rd_bank,
    input logic [COL_W-1:0] fill_rd_col,
    input logic [LANES-1:0][SOFT_W-1:0] fill_rd_data,
    input logic fill_wr_en,
    input logic fill_wr_bank,
    input logic [COL_W-1:0] fill_wr_col,
    input logic [LANES-1:0][SOFT_W-1:0] fill_wr_data,
    input logic comb_core,
    input logic comb_rd_en,
    input logic comb_rd_bank,
    input logic [LANES-1:0][SOFT_W-1:0] comb_rd_data,
    input logic comb_wr_en,
    input logic comb_wr_bank,
    input logic fill_wq_valid,
    input logic fill_wq_bank,
    input logic comb_wq_valid,
    input logic comb_wq_bank,
    input logic rd_en,
    input logic rd_take,
    input logic rd_bank,
    input logic [COL_W-1:0] rd_col,
    input logic rd_written,
    input logic [FILL_W-1:0] rd_lo,
    input logic [FILL_W-1:0] rd_hi,
    input logic [LANES-1:0][SOFT_W-1:0] rd_data
);

  localparam logic [SOFT_W-1:0] SOFT_WRAP = {1'b1, {(SOFT_W - 1) {1'b0}}};
  localparam logic [SOFT_W-1:0] FILLER_VALUE = SOFT_W'(SOFT_MAX);

  logic fill_rd_hit;
  logic fill_wr_hit;

  assign fill_rd_hit = fill_rd_en && (fill_core == core_id);
  assign fill_wr_hit = fill_wr_en && (fill_core == core_id);

  // shared bank port
  a_bank_read_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fill_rd_hit && rd_en && (fill_rd_bank == rd_bank)));

  a_bank_written_while_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fill_wr_hit && rd_en && (fill_wr_bank == rd_bank)));

  // the registered writes land a cycle after the port write
  a_bank_landing_while_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_en && ((fill_wq_valid && fill_wq_bank == rd_bank)
                  || (comb_wq_valid && comb_wq_bank == rd_bank))));

  // the input path and the combiner never meet on one bank
  logic comb_rd_hit;
  logic comb_wr_hit;
  logic [1:0] fill_banks;
  logic [1:0] comb_banks;

  assign comb_rd_hit = comb_rd_en && (comb_core == core_id);
  assign comb_wr_hit = comb_wr_en && (comb_core == core_id);

  always_comb begin
    fill_banks = '0;
    comb_banks = '0;
    if (fill_rd_hit) fill_banks[fill_rd_bank] = 1'b1;
    if (fill_wr_hit) fill_banks[fill_wr_bank] = 1'b1;
    if (comb_rd_hit) comb_banks[comb_rd_bank] = 1'b1;
    if (comb_wr_hit) comb_banks[comb_wr_bank] = 1'b1;
    if (fill_wq_valid) fill_banks[fill_wq_bank] = 1'b1;
    if (comb_wq_valid) comb_banks[comb_wq_bank] = 1'b1;
  end

  a_fill_comb_clash :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_banks & comb_banks) == '0);

  a_comb_read_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(comb_rd_hit && rd_en && (comb_rd_bank == rd_bank)));

  a_comb_written_while_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(comb_wr_hit && rd_en && (comb_wr_bank == rd_bank)));

  a_fill_rd_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_rd_hit |-> fill_rd_col < COL_W'(MAX_COLS));

  a_fill_wr_col :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_wr_hit |-> fill_wr_col < COL_W'(MAX_COLS));

  a_rd_col :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_col < COL_W'(MAX_COLS));

  a_filler_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en |-> (rd_lo <= rd_hi) && (rd_hi <= FILL_W'(LANES)));

  // soft values stay symmetric
  logic [LANES-1:0] fill_wrap;
  logic [LANES-1:0] rd_wrap;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fill_wrap[lane] = (fill_wr_data[lane] == SOFT_WRAP);
      rd_wrap[lane]   = (rd_data[lane] == SOFT_WRAP);
    end
  end

  a_fill_wr_range :
  assert property (@(posedge clk) disable iff (!rst_n) fill_wr_hit |-> fill_wrap == '0);

  // fill read return
  logic fill_rd_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_rd_pending <= 1'b0;
    end else begin
      fill_rd_pending <= fill_rd_hit;
    end
  end

  a_fill_rd_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_rd_pending |-> fill_rd_data == '0);

  // combine read return
  logic comb_rd_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      comb_rd_pending <= 1'b0;
    end else begin
      comb_rd_pending <= comb_rd_hit;
    end
  end

  a_comb_rd_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !comb_rd_pending |-> comb_rd_data == '0);

  // decoder read return
  logic [CHAN_LATENCY-1:0] rd_valid_pipe;
  logic rd_written_pipe[CHAN_LATENCY];
  logic [FILL_W-1:0] rd_lo_pipe[CHAN_LATENCY];
  logic [FILL_W-1:0] rd_hi_pipe[CHAN_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_pipe <= '0;
    end else begin
      rd_valid_pipe <= (CHAN_LATENCY)'({rd_valid_pipe, rd_en && rd_take});
    end
  end

  always_ff @(posedge clk) begin
    rd_written_pipe[0] <= rd_written;
    rd_lo_pipe[0] <= rd_lo;
    rd_hi_pipe[0] <= rd_hi;
    for (int step = 1; step < CHAN_LATENCY; step++) begin
      rd_written_pipe[step] <= rd_written_pipe[step-1];
      rd_lo_pipe[step] <= rd_lo_pipe[step-1];
      rd_hi_pipe[step] <= rd_hi_pipe[step-1];
    end
  end

  logic [LANES-1:0] rd_lane_ok;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (FILL_W'(lane) >= rd_lo_pipe[CHAN_LATENCY-1] && FILL_W'(lane) < rd_hi_pipe[CHAN_LATENCY-1]) begin
        rd_lane_ok[lane] = (rd_data[lane] == FILLER_VALUE);
      end else if (!rd_written_pipe[CHAN_LATENCY-1]) begin
        rd_lane_ok[lane] = (rd_data[lane] == '0);
      end else begin
        rd_lane_ok[lane] = !rd_wrap[lane];
      end
    end
  end

  a_rd_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid_pipe[CHAN_LATENCY-1] |-> &rd_lane_ok);

  // a read that is not taken leaves the decoder word as it was. A read in flight when a reset of
  // one cycle comes still moves the unreset output stage, so the cycle after a reset is left out.
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rd_valid_pipe[CHAN_LATENCY-1] && $past(rst_n) |-> $stable(rd_data));

endmodule
`default_nettype wire
