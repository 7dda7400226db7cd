dv/unit/rr/rr_unit_pkg.sv
dv/unit/rr/rr_dma_model.sv
dv/unit/rr/rr_bank_model.sv
dv/unit/rr/tb_rr_unit.sv
