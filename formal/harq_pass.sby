[tasks]
lanes4
lanes1
lanes66

[options]
# pdr proves every property for all depths, so no depth is given; the format is a free input
# of each block, so lanes4 and lanes1 cover formats 0, 1 and 2, and lanes66 covers format 0
mode prove
aigsmt none

[engines]
# sby already passes -l to pdr, so a second -l switches the anytime schedule off again,
# because it makes run times vary by an order of magnitude from one run to the next
abc pdr -l

[script]
lanes4: read_slang -D FORMAL -G LANES=4 --top uln_formal_harq_pass uln_pkg.sv uln_chan_fill_if.sv uln_dma_wr_if.sv uln_harq_pkg.sv uln_harq_expand.sv uln_harq_compress.sv uln_harq_pass.sv uln_formal_reset.sv uln_formal_harq_pass.sv
lanes1: read_slang -D FORMAL -G LANES=1 --top uln_formal_harq_pass uln_pkg.sv uln_chan_fill_if.sv uln_dma_wr_if.sv uln_harq_pkg.sv uln_harq_expand.sv uln_harq_compress.sv uln_harq_pass.sv uln_formal_reset.sv uln_formal_harq_pass.sv
lanes66: read_slang -D FORMAL -G LANES=66 -G FORMAT_FREE=0 --top uln_formal_harq_pass uln_pkg.sv uln_chan_fill_if.sv uln_dma_wr_if.sv uln_harq_pkg.sv uln_harq_expand.sv uln_harq_compress.sv uln_harq_pass.sv uln_formal_reset.sv uln_formal_harq_pass.sv
prep -top uln_formal_harq_pass

[files]
rtl/uln_pkg.sv
rtl/if/uln_chan_fill_if.sv
rtl/if/uln_dma_wr_if.sv
rtl/harq/uln_harq_pkg.sv
rtl/harq/uln_harq_expand.sv
rtl/harq/uln_harq_compress.sv
rtl/harq/uln_harq_pass.sv
formal/uln_formal_reset.sv
formal/uln_formal_harq_pass.sv
