`default_nettype none

module uln_enc_stage_chk
  import uln_pkg::*;
  import uln_rm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run_valid,
    input logic run_ready,
    input rm_run_t run,
    input logic beat_valid,
    input logic beat_ready,
    input enc_beat_t beat,
    input logic group_valid,
    input logic group_ready,
    input logic [GROUP_LEN_W-1:0] group_len
);

  // streams between the stages hold until taken
  a_run_stable :
  assert property (@(posedge clk) disable iff (!rst_n) run_valid && !run_ready |=>
      run_valid && $stable(
      run
  ));

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=>
      beat_valid && $stable(
      beat
  ));

  a_group_stable :
  assert property (@(posedge clk) disable iff (!rst_n) group_valid && !group_ready |=>
      group_valid && $stable(
      group_len
  ));

endmodule

`default_nettype wire
