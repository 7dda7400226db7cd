`default_nettype none

bind uln_top uln_fanout_chk #(
    .LANES(LANES),
    .NUM_CORES(NUM_CORES)
) u_fanout_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fill_rd_en(load[LOAD_FILL].rd_en),
    .fill_core(load[LOAD_FILL].core),
    .fill_part(load_rd_part[LOAD_FILL]),
    .comb_rd_en(load[LOAD_COMB].rd_en),
    .comb_core(load[LOAD_COMB].core),
    .comb_part(load_rd_part[LOAD_COMB])
);

`default_nettype wire
