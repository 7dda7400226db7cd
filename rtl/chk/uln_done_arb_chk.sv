`default_nettype none

module uln_done_arb_chk
  import uln_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dec_valid,
    input logic dec_ready,
    input logic [SLOT_W-1:0] dec_slot,
    input uln_job_result_t dec_result,
    input logic enc_valid,
    input logic enc_ready,
    input logic [SLOT_W-1:0] enc_slot,
    input uln_job_result_t enc_result,
    input logic done_valid,
    input logic done_ready,
    input logic [SLOT_W-1:0] done_slot,
    input uln_job_result_t done_result
);

  // both sources hold their result until it is taken
  a_dec_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && !dec_ready |=>
      dec_valid && $stable(
      {dec_slot, dec_result}
  ));

  a_enc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) enc_valid && !enc_ready |=>
      enc_valid && $stable(
      {enc_slot, enc_result}
  ));

  // merged result held until taken
  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && !done_ready |=>
      done_valid && $stable(
      {done_slot, done_result}
  ));

  // one source per taken result, and the result is that source's
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(dec_ready && enc_ready));

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_ready |-> (dec_valid && dec_ready) != (enc_valid && enc_ready));

  a_grant_payload :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && done_ready |->
      (enc_ready && {done_slot, done_result} == {enc_slot, enc_result})
      || (!enc_ready && {done_slot, done_result} == {dec_slot, dec_result}));

  a_done_merge :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid == (dec_valid || enc_valid));

endmodule

`default_nettype wire
