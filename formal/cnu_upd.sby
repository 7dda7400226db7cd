[tasks]
lanes4
lanes1

[options]
mode prove
aigsmt none

[engines]
abc pdr

[script]
lanes4: read_slang -G LANES=4 --top uln_formal_cnu_upd uln_pkg.sv uln_cnu_upd.sv uln_formal_cnu_upd.sv
lanes1: read_slang -G LANES=1 -G UPD_LATENCY=3 --top uln_formal_cnu_upd uln_pkg.sv uln_cnu_upd.sv uln_formal_cnu_upd.sv
prep -top uln_formal_cnu_upd

[files]
rtl/uln_pkg.sv
rtl/core/uln_cnu_upd.sv
formal/uln_formal_cnu_upd.sv
