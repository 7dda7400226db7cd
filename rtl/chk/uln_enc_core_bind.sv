`default_nettype none

bind uln_enc_core uln_enc_core_chk #(
    .LANES(LANES)
) u_enc_core_chk (
    .clk(clk),
    .rst_n(rst_n),
    .load_valid(load_valid),
    .load_ready(load_ready),
    .load_data(load_data),
    .load_last(load_last),
    .load_params(load_params),
    .load_col(load_col),
    .fill_params(buf_params[wr_ptr]),
    .cw_valid(cw_valid),
    .cw_params(cw_params),
    .cw_slot(cw_slot),
    .cw_rd_en(cw_rd_en),
    .cw_release(cw_release),
    .state0(buf_state[0]),
    .state1(buf_state[1]),
    .wr_ptr(wr_ptr),
    .enc_ptr(enc_ptr),
    .rd_ptr(rd_ptr),
    .enc_busy(enc_busy),
    .enc_bg2(enc_bg2),
    .step_rd_en(step_rd_en),
    .step_rd_col(step_rd_col),
    .wr_en(wr_en),
    .wr_col(rot_tag.dest),
    .block_done(block_done)
);

`default_nettype wire
