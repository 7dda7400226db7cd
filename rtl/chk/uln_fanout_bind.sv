bind uln_top uln_fanout_chk #(
    .LANES(LANES),
    .NUM_CORES(NUM_CORES)
) u_fanout_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fill_rd_en(bank.rd_en),
    .fill_core(bank.core),
    .fill_part(fill_rd_part),
    .comb_rd_en(comb_bank.rd_en),
    .comb_core(comb_bank.core),
    .comb_part(comb_rd_part)
);
