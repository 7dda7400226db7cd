dv/unit/dma/uln_dma_tb_mem.sv
dv/unit/harq/harq_unit_pkg.sv
dv/unit/harq/tb_harq_unit.sv
