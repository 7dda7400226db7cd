`default_nettype none

module uln_dma_arb_chk #(
    parameter int unsigned NUM = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM-1:0] request,
    input logic enable,
    input logic [NUM-1:0] grant
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);

  a_grant_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> grant == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) enable && request != '0 |-> grant != '0);

  // a waiting requester is passed over at most NUM - 1 times
  for (genvar index = 0; index < NUM; index++) begin : g_wait
    int unsigned passed;

    always_ff @(posedge clk) begin
      if (!rst_n || !request[index] || grant[index]) begin
        passed <= 0;
      end else if (grant != '0) begin
        passed <= passed + 1;
      end
    end

    a_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n) passed < NUM);
  end

endmodule

`default_nettype wire
