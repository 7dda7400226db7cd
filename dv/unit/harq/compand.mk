# soft-buffer lane converters, every code and every value against the model

COMPAND_BUILD := $(BUILD)/compand_unit
COMPAND_SOURCES := rtl/uln_pkg.sv rtl/harq/uln_harq_pkg.sv rtl/harq/uln_harq_expand.sv \
  rtl/harq/uln_harq_compress.sv dv/unit/harq/tb_compand_unit.sv

TESTS += compand_unit

.PHONY: run-compand_unit build-compand_unit

$(COMPAND_BUILD)/compand.cases: dv/unit/harq/gen_compand_unit.py $(wildcard dv/model/*.py)
	$(PYTHON) dv/unit/harq/gen_compand_unit.py --out $@

build-compand_unit: $(COMPAND_BUILD)/Vtb

$(COMPAND_BUILD)/Vtb: $(COMPAND_SOURCES)
	@mkdir -p $(COMPAND_BUILD)
	$(VERILATOR) $(VFLAGS) $(COMPAND_BUILD) $(COMPAND_SOURCES) --top-module tb_compand_unit -o Vtb \
	  > $(COMPAND_BUILD)/build.log 2>&1 || { tail -n 30 $(COMPAND_BUILD)/build.log; exit 1; }

run-compand_unit: $(COMPAND_BUILD)/Vtb $(COMPAND_BUILD)/compand.cases
	set -o pipefail; $< +verilator+quiet +cases=$(COMPAND_BUILD)/compand.cases $(UNIT_PLUSARGS) \
	  | tee $(COMPAND_BUILD)/run.log
	grep -qx PASS $(COMPAND_BUILD)/run.log
	! grep -q "%Error" $(COMPAND_BUILD)/run.log

# the bench is read by slang too, with the lint target
.PHONY: lint-tb-compand
lint: lint-tb-compand

lint-tb-compand:
	$(SLANG) -q -Irtl -Iinclude $(COMPAND_SOURCES) --top tb_compand_unit
