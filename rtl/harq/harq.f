rtl/harq/uln_harq_combine.sv
