`default_nettype none
bind uln_qc_shifter uln_datapath_chk_shifter #(
    .LANES (LANES),
    .WIDTH (WIDTH),
    .TAG_W (TAG_W),
    .STAGES(STAGES)
) u_datapath_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_data(in_data),
    .in_shift(in_shift),
    .in_zc(in_zc),
    .in_tag(in_tag),
    .out_valid(out_valid),
    .out_data(out_data),
    .out_tag(out_tag)
);

bind uln_cnu_min uln_datapath_chk_cnu_min #(
    .LANES(LANES),
    .TAG_W(TAG_W),
    .MIN_LATENCY(MIN_LATENCY),
    .RES_LATENCY(RES_LATENCY)
) u_datapath_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_first(in_first),
    .in_last(in_last),
    .in_edge(in_edge),
    .in_app(in_app),
    .in_r_old(in_r_old),
    .in_offset(in_offset),
    .in_tag(in_tag),
    .q_valid(q_valid),
    .q_data(q_data),
    .q_hd(q_hd),
    .q_edge(q_edge),
    .q_tag(q_tag),
    .res_valid(res_valid),
    .res_min1(res_min1),
    .res_min2(res_min2),
    .res_idx(res_idx),
    .res_parity(res_parity),
    .res_tag(res_tag)
);

bind uln_cnu_upd uln_datapath_chk_cnu_upd #(
    .LANES(LANES),
    .TAG_W(TAG_W),
    .UPD_LATENCY(UPD_LATENCY)
) u_datapath_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_q(in_q),
    .in_edge(in_edge),
    .in_min1(in_min1),
    .in_min2(in_min2),
    .in_idx(in_idx),
    .in_parity(in_parity),
    .in_tag(in_tag),
    .early_valid(early_valid),
    .early_tag(early_tag),
    .out_valid(out_valid),
    .out_app(out_app),
    .out_r_sign(out_r_sign),
    .out_hd(out_hd),
    .out_tag(out_tag)
);

bind uln_chan_mem uln_datapath_chk_chan #(
    .LANES(LANES),
    .CHAN_LATENCY(CHAN_LATENCY)
) u_datapath_chk (
    .clk(clk),
    .rst_n(rst_n),
    .core_id(core_id),
    .fill_core(fill.core),
    .fill_rd_en(fill.rd_en),
    .fill_rd_bank(fill.rd_bank),
    .fill_rd_col(fill.rd_col),
    .fill_rd_data(fill.rd_data),
    .fill_wr_en(fill.wr_en),
    .fill_wr_bank(fill.wr_bank),
    .fill_wr_col(fill.wr_col),
    .fill_wr_data(fill.wr_data),
    .comb_core(comb.core),
    .comb_rd_en(comb.rd_en),
    .comb_rd_bank(comb.rd_bank),
    .comb_rd_data(comb.rd_data),
    .comb_wr_en(comb.wr_en),
    .comb_wr_bank(comb.wr_bank),
    .fill_wq_valid(fill_wq_valid),
    .fill_wq_bank(fill_wq_bank),
    .comb_wq_valid(comb_wq_valid),
    .comb_wq_bank(comb_wq_bank),
    .rd_en(rd_en),
    .rd_take(rd_take),
    .rd_bank(rd_bank),
    .rd_col(rd_col),
    .rd_written(rd_written),
    .rd_lo(rd_lo),
    .rd_hi(rd_hi),
    .rd_data(rd_data)
);
`default_nettype wire
