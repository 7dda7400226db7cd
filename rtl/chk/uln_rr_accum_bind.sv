`default_nettype none

bind uln_rr_accum uln_formal_rr_accum_chk #(
    .LANES(LANES)
) u_accum_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bank_wr_en(bank.wr_en),
    .bank_wr_data(bank.wr_data)
);

`default_nettype wire
