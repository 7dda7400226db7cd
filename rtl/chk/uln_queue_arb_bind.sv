`default_nettype none

bind uln_queue_arb uln_queue_arb_chk u_queue_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .request(request),
    .grant_valid(grant_valid),
    .grant_queue(grant_queue),
    .grant_take(grant_take)
);

`default_nettype wire
