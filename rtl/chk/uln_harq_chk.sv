`default_nettype none

module uln_harq_chk
  import uln_pkg::*;
  import uln_harq_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,

    // sequencer side
    input logic cmd_valid,
    input logic cmd_ready,
    input logic cmd_core,
    input logic cmd_bank,
    input logic done_valid,
    input logic done_core,
    input logic done_bank,

    // input path side
    input logic out_cmd_valid,
    input logic out_cmd_ready,
    input logic [SLOT_W-1:0] out_cmd_slot,
    input logic out_cmd_core,
    input logic out_cmd_bank,
    input uln_blk_params_t out_cmd_params,
    input logic loaded_valid,
    input logic loaded_push_ready,

    // bank port
    input logic bank_rd_en,
    input logic bank_wr_en,
    input logic bank_core,
    input logic [COL_W-1:0] bank_wr_col,
    input logic [LANES-1:0][SOFT_W-1:0] bank_wr_data,

    // harq clients
    input logic rd_req_valid,
    input logic rd_req_ready,
    input logic [AXI_ADDR_W-1:0] rd_req_addr,
    input logic [DMA_LEN_W-1:0] rd_req_len,
    input logic [SLOT_W-1:0] rd_req_slot,
    input logic rd_rsp_ready,
    input logic wr_req_valid,
    input logic wr_req_ready,
    input logic [AXI_ADDR_W-1:0] wr_req_addr,
    input logic [DMA_LEN_W-1:0] wr_req_len,
    input logic [SLOT_W-1:0] wr_req_slot,
    input logic wr_dat_valid,
    input logic wr_dat_ready,
    input logic [AXI_DATA_W-1:0] wr_dat_data,
    input logic [BEAT_COUNT_W-1:0] wr_dat_count,
    input logic wr_dat_last,
    input logic [HARQ_FMT_W-1:0] wr_format,
    input logic [LANE_COUNT_W-1:0] wr_lanes,

    // combine stage
    input logic combine_valid,
    input logic [LANES-1:0] combine_lane_valid,
    input logic [LANES-1:0] combine_filler,
    input logic [LANES-1:0][SOFT_W-1:0] combine_h,
    input logic [LANES-1:0][SOFT_W-1:0] combine_x,
    input logic [LANES-1:0][SOFT_W-1:0] combine_sum,

    // pass stages and the column written into a write-back entry
    input logic stage1_valid,
    input logic [LANES-1:0] stage1_lane_valid,
    input logic [LANE_COUNT_W-1:0] stage1_lanes,
    input logic [LANE_COUNT_W-1:0] stage2_lanes,
    input logic stage3_valid,
    input logic [LANES-1:0][SOFT_W-1:0] stage3_sum,
    input logic [LANE_COUNT_W-1:0] stage3_lanes,
    input logic [HARQ_FMT_W-1:0] entry_format,
    input logic [LANES*SOFT_W-1:0] entry_column,

    input logic [MAX_JOB_SLOTS-1:0] kill
);

  localparam logic [SOFT_W-1:0] SOFT_WRAP = {1'b1, {(SOFT_W - 1) {1'b0}}};
  localparam int unsigned GROUPS = (LANES + AXI_BYTES - 1) / AXI_BYTES;

  // nothing is accepted or issued in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !cmd_ready && !out_cmd_valid);

  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> !rd_req_valid && !wr_req_valid && !wr_dat_valid
      && !rd_rsp_ready && !bank_rd_en && !bank_wr_en && !done_valid);

  // handshakes hold until taken
  a_out_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_cmd_valid && !out_cmd_ready |=>
      out_cmd_valid && $stable(
      {out_cmd_slot, out_cmd_core, out_cmd_bank, out_cmd_params}
  ));

  a_rd_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid && !rd_req_ready |=>
      rd_req_valid && $stable(
      {rd_req_addr, rd_req_len, rd_req_slot}
  ));

  a_wr_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid && !wr_req_ready |=>
      wr_req_valid && $stable(
      {wr_req_addr, wr_req_len, wr_req_slot}
  ));

  a_wr_dat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr_dat_valid && !wr_dat_ready |=>
      wr_dat_valid && $stable(
      {wr_dat_data, wr_dat_count, wr_dat_last}
  ));

  // a request for a killed slot is never newly shown
  logic rd_req_held;
  logic wr_req_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_req_held <= 1'b0;
      wr_req_held <= 1'b0;
    end else begin
      rd_req_held <= rd_req_valid && !rd_req_ready;
      wr_req_held <= wr_req_valid && !wr_req_ready;
    end
  end

  a_rd_req_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_held |-> !kill[rd_req_slot]);

  a_wr_req_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_held |-> !kill[wr_req_slot]);

  // one column per request, never empty
  a_rd_req_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> (rd_req_len != '0) && (rd_req_len <= DMA_LEN_W'(LANES)));

  a_wr_req_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid |-> (wr_req_len != '0) && (wr_req_len <= DMA_LEN_W'(LANES)));

  // input path reports never find the queue full
  a_loaded_room :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_valid |-> loaded_push_ready);

  // completions in command order, with at most one block per bank outstanding
  logic [1:0] order_core[BLOCKS_IN_FLIGHT];
  logic [IN_FLIGHT_W-1:0] outstanding;
  logic [$clog2(BLOCKS_IN_FLIGHT)-1:0] order_head;
  logic [$clog2(BLOCKS_IN_FLIGHT)-1:0] order_tail;
  logic cmd_take;

  assign cmd_take = cmd_valid && cmd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      order_head  <= '0;
      order_tail  <= '0;
    end else begin
      outstanding <= outstanding + IN_FLIGHT_W'(cmd_take) - IN_FLIGHT_W'(done_valid);
      if (cmd_take) begin
        order_core[order_tail] <= {cmd_core, cmd_bank};
        order_tail <= order_tail + 1'b1;
      end
      if (done_valid) begin
        order_head <= order_head + 1'b1;
      end
    end
  end

  a_done_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> outstanding != '0);

  a_done_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> {done_core, done_bank} == order_core[order_head]);

  a_in_flight_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding <= IN_FLIGHT_W'(BLOCKS_IN_FLIGHT));

  // columns of a pass are written in order from column 2
  logic [COL_W-1:0] next_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_col <= COL_W'(2);
    end else if (done_valid) begin
      next_col <= COL_W'(2);
    end else if (bank_wr_en) begin
      next_col <= bank_wr_col + 1'b1;
    end
  end

  a_column_order :
  assert property (@(posedge clk) disable iff (!rst_n) bank_wr_en |-> bank_wr_col == next_col);

  a_column_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_wr_en |-> bank_wr_col < COL_W'(MAX_COLS));

  // soft values stay symmetric and saturate without wrapping
  logic bank_wrap;
  logic sum_wrong;

  always_comb begin
    bank_wrap = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      bank_wrap = bank_wrap || (bank_wr_data[lane] == SOFT_WRAP);
    end
  end

  // Write-back columns, judged per lane in the entry's format. A 6-bit lane can start in one beat
  // and end in the next, so each lane is taken when its last bit arrives, from this beat and the
  // one before.
  logic [$clog2(GROUPS+1)-1:0] wr_beat;
  logic [AXI_DATA_W-1:0] wr_previous;
  logic [2*AXI_DATA_W+SOFT_W-1:0] wr_window;
  logic harq_wrap;
  logic harq_unused_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_beat <= '0;
    end else if (wr_dat_valid && wr_dat_ready) begin
      wr_beat <= wr_dat_last ? '0 : wr_beat + 1'b1;
      wr_previous <= wr_dat_data;
    end
  end

  assign wr_window = {{SOFT_W{1'b0}}, wr_dat_data, wr_previous};

  always_comb begin
    int width;
    int beat_start;
    int bytes_end;
    logic [SOFT_W-1:0] wrap;
    logic [SOFT_W-1:0] mask;
    width = harq_code_w(wr_format);
    beat_start = int'(wr_beat) * AXI_DATA_W;
    wrap = SOFT_W'(1) << (width - 1);
    mask = SOFT_W'((1 << width) - 1);
    harq_wrap = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      int first;
      int last;
      first = width * lane;
      last  = first + width - 1;
      if ((lane < int'(wr_lanes)) && (last >= beat_start) && (last < beat_start + AXI_DATA_W) &&
          ((wr_window[first-beat_start+AXI_DATA_W+:SOFT_W] & mask) == wrap)) begin
        harq_wrap = 1'b1;
      end
    end
    bytes_end = beat_start + 8 * int'(wr_dat_count);
    harq_unused_set = 1'b0;
    for (int bit_index = 0; bit_index < AXI_DATA_W; bit_index++) begin
      if ((beat_start + bit_index >= width * int'(wr_lanes)) &&
          (beat_start + bit_index < bytes_end) && wr_dat_data[bit_index]) begin
        harq_unused_set = 1'b1;
      end
    end
  end

  always_comb begin
    sum_wrong = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      int exact;
      int limited;
      exact = int'($signed(combine_h[lane])) + int'($signed(combine_x[lane]));
      limited = (exact > int'(SOFT_MAX)) ? int'(SOFT_MAX) :
          (exact < -int'(SOFT_MAX)) ? -int'(SOFT_MAX) : exact;
      if (combine_lane_valid[lane] && !combine_filler[lane] && (int'($signed(
              combine_sum[lane]
          )) != limited)) begin
        sum_wrong = 1'b1;
      end
    end
  end

  a_bank_range :
  assert property (@(posedge clk) disable iff (!rst_n) bank_wr_en |-> !bank_wrap);

  a_harq_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_dat_valid |-> !harq_wrap);

  a_harq_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n) wr_dat_valid |-> !harq_unused_set);

  // lane masks follow the lane counts, and a column entering an entry already meets the
  // write-back rules
  logic stage1_mask_wrong;
  logic stage2_mask_wrong;
  logic stage3_tail_set;
  logic entry_wrap;
  logic entry_unused_set;

  always_comb begin
    int width;
    logic [SOFT_W-1:0] wrap;
    logic [SOFT_W-1:0] mask;
    stage1_mask_wrong = 1'b0;
    stage2_mask_wrong = 1'b0;
    stage3_tail_set   = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      stage1_mask_wrong = stage1_mask_wrong ||
          (stage1_lane_valid[lane] != (lane < int'(stage1_lanes)));
      stage2_mask_wrong = stage2_mask_wrong ||
          (combine_lane_valid[lane] != (lane < int'(stage2_lanes)));
      stage3_tail_set = stage3_tail_set ||
          ((lane >= int'(stage3_lanes)) && (stage3_sum[lane] != '0));
    end
    width = harq_code_w(entry_format);
    wrap = SOFT_W'(1) << (width - 1);
    mask = SOFT_W'((1 << width) - 1);
    entry_wrap = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      entry_wrap = entry_wrap || ((lane < int'(stage3_lanes)) &&
                                  ((SOFT_W'(entry_column >> (width * lane)) & mask) == wrap));
    end
    entry_unused_set = 1'b0;
    for (int bit_index = 0; bit_index < LANES * SOFT_W; bit_index++) begin
      entry_unused_set = entry_unused_set ||
          ((bit_index >= width * int'(stage3_lanes)) && entry_column[bit_index]);
    end
  end

  a_stage1_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) stage1_valid |-> !stage1_mask_wrong);

  a_stage2_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) combine_valid |-> !stage2_mask_wrong);

  a_stage3_tail :
  assert property (@(posedge clk) disable iff (!rst_n) stage3_valid |-> !stage3_tail_set);

  a_entry_rules :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage3_valid |-> !entry_wrap && !entry_unused_set);

  a_saturating_sum :
  assert property (@(posedge clk) disable iff (!rst_n) combine_valid |-> !sum_wrong);

  // the bank port stays on one core while a read is outstanding
  logic read_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= bank_rd_en;
    end
  end

  a_core_stable :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> $stable(bank_core));

endmodule

`default_nettype wire
