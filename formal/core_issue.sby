[tasks]
lanes4
lanes1

[options]
mode prove
aigsmt none

[engines]
# sby already passes -l to pdr, so a second -l switches the anytime schedule off again,
# because it makes run times vary by an order of magnitude from one run to the next
abc pdr -l

[script]
lanes4: read_slang -G LANES=4 --top uln_formal_core_issue uln_pkg.sv uln_code_rom_pkg.sv uln_core_pkg.sv uln_ram_1r1w.sv uln_core_issue.sv uln_formal_core_issue.sv
lanes1: read_slang -G LANES=1 --top uln_formal_core_issue uln_pkg.sv uln_code_rom_pkg.sv uln_core_pkg.sv uln_ram_1r1w.sv uln_core_issue.sv uln_formal_core_issue.sv
prep -top uln_formal_core_issue

[files]
rtl/uln_pkg.sv
rtl/core/uln_code_rom_pkg.sv
rtl/core/uln_core_pkg.sv
rtl/lib/uln_ram_1r1w.sv
rtl/core/uln_core_issue.sv
formal/uln_formal_core_issue.sv
