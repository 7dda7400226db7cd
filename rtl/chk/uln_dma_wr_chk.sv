`default_nettype none

module uln_dma_wr_chk #(
    parameter int unsigned BUF_BEATS   = 128,
    parameter int unsigned BUF_COUNT_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [BUF_COUNT_W-1:0] free,
    input logic [BUF_COUNT_W-1:0] buffered,
    input logic claim_request,
    input logic claim_grant,
    input logic send_beat,
    input logic send_drop,
    input logic b_valid,
    input logic slot_valid,
    input logic resp_ready,
    input logic retire,
    input logic record_valid,
    input logic dat_ready,
    input logic layout_valid
);

  a_room_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free) + int'(buffered) <= BUF_BEATS);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) claim_grant |-> claim_request);

  a_one_send :
  assert property (@(posedge clk) disable iff (!rst_n) !(send_beat && send_drop));

  a_send_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_beat || send_drop |-> int'(free) + int'(buffered) < BUF_BEATS);

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> slot_valid && resp_ready);

  a_retire :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> record_valid);

  a_data_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) dat_ready |-> layout_valid);

endmodule

`default_nettype wire
