[tasks]
prove
order
abort_hold
refused

[options]
prove: mode prove
prove: aigsmt none
order: mode prove
order: aigsmt none
refused: mode prove
refused: aigsmt none
abort_hold: mode cover
abort_hold: depth 12

[engines]
# pdr -l did not finish its second frame in ten minutes on this model, plain pdr proves it in seconds
prove: abc pdr
order: abc pdr
refused: abc pdr
abort_hold: smtbmc yices

[script]
prove: read_slang --top uln_formal_harq_lock uln_pkg.sv uln_job_if.sv uln_job_done_if.sv uln_job_table.sv uln_harq_lock.sv uln_formal_harq_lock.sv
order: read_slang -G CHECKS=2 -G JOB_SLOTS=3 --top uln_formal_harq_lock uln_pkg.sv uln_job_if.sv uln_job_done_if.sv uln_job_table.sv uln_harq_lock.sv uln_formal_harq_lock.sv
abort_hold: read_slang -G CHECKS=4 -G JOB_SLOTS=3 --top uln_formal_harq_lock uln_pkg.sv uln_job_if.sv uln_job_done_if.sv uln_job_table.sv uln_harq_lock.sv uln_formal_harq_lock.sv
refused: read_slang -G CHECKS=9 -G RETRY_EN=0 --top uln_formal_harq_lock uln_pkg.sv uln_job_if.sv uln_job_done_if.sv uln_job_table.sv uln_harq_lock.sv uln_formal_harq_lock.sv
prep -top uln_formal_harq_lock
# the slot and table arrays are written in loops and come out as memories with many write ports
memory_map -formal
opt -keepdc -fast
# the job words are split by use and everything outside the cone of the checks is removed, which
# leaves pdr a few hundred flip-flops instead of the whole descriptor store
splitcells
opt_clean
select -set checked t:$check %ci*
delete t:* @checked %d
opt_clean

[files]
rtl/uln_pkg.sv
rtl/if/uln_job_if.sv
rtl/if/uln_job_done_if.sv
rtl/fe/uln_job_table.sv
rtl/fe/uln_harq_lock.sv
formal/uln_formal_harq_lock.sv
