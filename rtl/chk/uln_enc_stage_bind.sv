`default_nettype none

bind uln_enc_path uln_enc_stage_chk u_enc_stage_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run_valid(run_valid),
    .run_ready(run_ready),
    .run(run),
    .beat_valid(beat_valid),
    .beat_ready(beat_ready),
    .beat(beat),
    .group_valid(group_valid),
    .group_ready(group_ready),
    .group_len(group_len)
);

`default_nettype wire
