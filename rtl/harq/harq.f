rtl/harq/uln_harq_pkg.sv
rtl/harq/uln_harq_expand.sv
rtl/harq/uln_harq_compress.sv
rtl/harq/uln_harq_region.sv
rtl/harq/uln_harq_reader.sv
rtl/harq/uln_harq_pass.sv
rtl/harq/uln_harq_combine.sv
