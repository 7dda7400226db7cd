[tasks]
lanes4
lanes1

[options]
mode prove
aigsmt none

[engines]
abc pdr

[script]
lanes4: read_slang -G LANES=4 --top uln_formal_cnu_min uln_pkg.sv uln_cnu_min.sv uln_formal_cnu_min.sv
lanes1: read_slang -G LANES=1 -G MIN_LATENCY=3 -G RES_LATENCY=3 --top uln_formal_cnu_min uln_pkg.sv uln_cnu_min.sv uln_formal_cnu_min.sv
prep -top uln_formal_cnu_min

[files]
rtl/uln_pkg.sv
rtl/core/uln_cnu_min.sv
formal/uln_formal_cnu_min.sv
