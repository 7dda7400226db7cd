`default_nettype none

module uln_dma_rd_chk #(
    parameter int unsigned BUF_BEATS   = 128,
    parameter int unsigned OUT_DEPTH   = 6,
    parameter int unsigned BUF_COUNT_W = 8,
    parameter int unsigned OUT_COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [BUF_COUNT_W-1:0] free,
    input logic [BUF_COUNT_W-1:0] stored,
    input logic [OUT_COUNT_W-1:0] reserved,
    input logic [OUT_COUNT_W-1:0] out_count,
    input logic ar_request,
    input logic ar_grant,
    input logic cand_take,
    input logic queue_ready,
    input logic r_valid,
    input logic r_last,
    input logic slot_valid,
    input logic out_push,
    input logic out_ready,
    input logic head_pop,
    input logic head_valid,
    input logic read_real
);

  // room is reserved before any beat of a burst arrives
  a_room_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free) + int'(stored) <= BUF_BEATS);

  a_beat_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid |-> int'(free) + int'(stored) < BUF_BEATS);

  a_burst_known :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && r_last |-> slot_valid);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ar_grant |-> ar_request);

  a_burst_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) cand_take |-> queue_ready);

  a_read_has_data :
  assert property (@(posedge clk) disable iff (!rst_n) read_real |-> stored != '0);

  a_head_pop :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);

  // output credits cover the fifo
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready);

  a_credit_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reserved) <= OUT_DEPTH && out_count <= reserved);

endmodule

`default_nettype wire
