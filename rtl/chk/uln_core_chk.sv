`default_nettype none
module uln_core_chk
  import uln_pkg::*;
  import uln_core_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk,
    input logic rst_n,

    input logic start_valid,
    input logic start_ready,
    input uln_blk_params_t start_params,
    input logic start_bank,
    input logic bank_release,
    input logic bank_release_id,
    input logic res_valid,
    input logic [BLOCK_W-1:0] res_block,
    input uln_blk_status_t res_status,
    input logic res_done,

    input logic unloading,
    input logic drained,
    input logic stop,

    input logic fired,
    input logic [COL_W-1:0] fired_col,
    input logic fired_app_read,
    input logic [MAX_COLS-1:0] pending,
    input logic cand_valid,
    input logic [COL_W-1:0] cand_col,
    input logic cand_pending,
    input logic [$clog2(Q_SLOTS + 1)-1:0] free_count,
    input logic [$clog2(RESULT_DEPTH + 1)-1:0] credits,
    input logic sched_push,
    input logic sched_full,
    input logic rec_push,
    input logic [$clog2(RESULT_DEPTH + 1)-1:0] rec_count,

    input logic wr_en,
    input logic upd_valid,
    input logic [COL_W-1:0] wr_col,
    input logic [LANES-1:0][APP_W-1:0] wr_app,
    input logic q_valid,
    input logic [Q_SLOT_W-1:0] q_slot,
    input logic [LANES-1:0][Q_W-1:0] q_data,
    input logic q_rd_en,
    input logic [Q_SLOT_W-1:0] q_rd_slot,
    input logic slot_free_valid,
    input logic [Q_SLOT_W-1:0] slot_free,
    input logic res_take,
    input logic [$clog2(RESULT_DEPTH + 1)-1:0] res_count,
    input logic cnu_res_valid,
    input logic chan_rd_en,
    input logic chan_released
);

  localparam int unsigned FREE_W = $clog2(Q_SLOTS + 1);
  localparam int unsigned CREDIT_W = $clog2(RESULT_DEPTH + 1);
  localparam logic [APP_W-1:0] MOST_NEGATIVE = {1'b1, {(APP_W - 1) {1'b0}}};

  function automatic logic any_wrapped(input logic [LANES-1:0][APP_W-1:0] data);
    for (int lane = 0; lane < LANES; lane++) begin
      if (data[lane] == MOST_NEGATIVE) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // an app column is read only once its pending write is done or written in the same cycle
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      fired && fired_app_read |-> !pending[fired_col] || (wr_en && wr_col == fired_col));

  // the early scoreboard lookup agrees with the scoreboard
  a_cand_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid |-> cand_pending == pending[cand_col]);

  a_pending_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> pending[wr_col]);

  // saturating adders never produce the most negative code
  a_app_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !any_wrapped(wr_app));

  a_q_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) q_valid |-> !any_wrapped(q_data));

  // nothing is written once the block has stopped
  a_stop_blocks_write :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !wr_en);

  // everything is released when a block or attempt has drained
  a_clean_scoreboard :
  assert property (@(posedge clk) disable iff (!rst_n)
      drained |-> pending == '0 && free_count == FREE_W'(Q_SLOTS) && credits == CREDIT_W'(RESULT_DEPTH)
          && rec_count == '0 && res_count == '0);

  // queues stay within their depth
  a_sched_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) sched_push |-> !sched_full);

  a_rec_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> rec_count < CREDIT_W'(RESULT_DEPTH));

  a_free_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fired |-> free_count != '0);

  a_free_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free_valid |-> free_count < FREE_W'(Q_SLOTS) || fired);

  a_result_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnu_res_valid |-> res_count < CREDIT_W'(RESULT_DEPTH) || res_take);

  // the drain takes a result from the ram or the one arriving in the same cycle
  a_result_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && res_count == '0 |-> cnu_res_valid);

  // a q slot is read back only after its word was written
  logic [Q_SLOTS-1:0] slot_written;

  always_ff @(posedge clk) begin
    if (!rst_n || drained) begin
      slot_written <= '0;
    end else begin
      if (slot_free_valid) begin
        slot_written[slot_free] <= 1'b0;
      end
      if (q_valid) begin
        slot_written[q_slot] <= 1'b1;
      end
    end
  end

  a_q_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_rd_en && !stop |-> slot_written[q_rd_slot]);

  // no channel read after the bank was handed back
  a_bank_released :
  assert property (@(posedge clk) disable iff (!rst_n) chan_released |-> !chan_rd_en);

  // handshakes at the core port
  a_start_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_ready |=> start_valid && $stable(
      start_params
  ));

  a_res_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_done |=> res_valid && $stable(
      res_block
  ) && $stable(
      res_status
  ));

  a_done_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) res_done |-> res_valid);

  // A bank is released once for each start that handed it over. A kill can release the bank of
  // a start right after the release of the bank before, so releases may come in adjacent cycles.
  logic [1:0] bank_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_held <= '0;
    end else begin
      if (bank_release) begin
        bank_held[bank_release_id] <= 1'b0;
      end
      if (start_valid && start_ready) begin
        bank_held[start_bank] <= 1'b1;
      end
    end
  end

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) bank_release |-> bank_held[bank_release_id]);

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && start_ready |-> !bank_held[start_bank]);

  a_no_unload_over_result :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(unloading) |-> !res_valid);

  // results leave in the order blocks were started
  logic [BLOCK_W-1:0] order[MAX_JOB_SLOTS];
  logic [2:0] order_head;
  logic [2:0] order_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head <= '0;
      order_tail <= '0;
    end else begin
      if (start_valid && start_ready) begin
        order[order_tail] <= start_params.block;
        order_tail <= order_tail + 1'b1;
      end
      if (res_valid && res_done) begin
        order_head <= order_head + 1'b1;
      end
    end
  end

  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> order_head != order_tail && res_block == order[order_head]);

  // writes come only from the drain
  a_write_source :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> upd_valid);

endmodule
`default_nettype wire
