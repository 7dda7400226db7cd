`default_nettype none

bind uln_llr_scale uln_llr_scale_chk u_scale_chk (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .llr_data(llr_data),
    .s0_valid(stage_valid[0]),
    .s0_mag(s0_mag),
    .s2_prod(s2_prod),
    .s3_valid(stage_valid[3]),
    .s3_sign(s3_sign),
    .s3_mag(s3_mag),
    .out_valid(out_valid),
    .out_llr(out_beat.llr)
);

`default_nettype wire
