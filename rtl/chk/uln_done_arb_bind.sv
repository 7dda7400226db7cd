`default_nettype none

bind uln_done_arb uln_done_arb_chk u_done_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dec_valid(dec.valid),
    .dec_ready(dec.ready),
    .dec_slot(dec.slot),
    .dec_result(dec.result),
    .enc_valid(enc.valid),
    .enc_ready(enc.ready),
    .enc_slot(enc.slot),
    .enc_result(enc.result),
    .done_valid(done.valid),
    .done_ready(done.ready),
    .done_slot(done.slot),
    .done_result(done.result)
);

`default_nettype wire
