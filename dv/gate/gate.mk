# gate-level runs of the make pnr netlists in Icarus, outside CI because the netlists are not kept

IVERILOG ?= iverilog
VVP ?= vvp
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_BLOCKS ?= dv/tests/cases/lanes32.blk
# blocks run, 0 for every block of the file that fits the lanes
GATE_COUNT ?= 0

# $(1) run name, $(2) netlist
# Icarus has no timing for the cell models' edge paths and warns once per cell type, so those
# "sorry" lines are dropped from the build log and any other message fails the build.
define gate_run
	@mkdir -p $(BUILD)/$(1)
	@test -s $(2) || { echo "FAIL: no netlist $(2), run make pnr first"; exit 1; }
	$(IVERILOG) -g2012 -o $(BUILD)/$(1)/sim.vvp -s tb_core_gate -P tb_core_gate.LANES=$(PNR_LANES) \
		-Irtl -Iinclude rtl/uln_pkg.sv dv/gate/tb_core_gate.sv $(2) $(wildcard syn/models/*.sv) \
		$(GATE_CELLS) > $(BUILD)/$(1)/build.log 2>&1 || { tail -n 20 $(BUILD)/$(1)/build.log; exit 1; }
	@if grep -v "sorry: ifnone with an edge-sensitive path" $(BUILD)/$(1)/build.log | grep -q .; then \
	  grep -v "sorry: ifnone" $(BUILD)/$(1)/build.log | head -n 20; echo "FAIL: $(1) build messages"; exit 1; \
	fi
	@$(VVP) -n $(BUILD)/$(1)/sim.vvp +blocks=$(GATE_BLOCKS) +count=$(GATE_COUNT) \
		> $(BUILD)/$(1)/sim.log 2>&1; status=$$?; \
	grep -E '^(reset|payload|block|ERROR|[0-9]+ blocks)' $(BUILD)/$(1)/sim.log; \
	if [ $$status -eq 0 ] && grep -qx PASS $(BUILD)/$(1)/sim.log; then \
	  echo PASS; \
	else \
	  tail -n 5 $(BUILD)/$(1)/sim.log; echo "FAIL: $(1) (exit $$status)"; exit 1; \
	fi
endef

# routed netlist and the synthesized one it was built from
.PHONY: pnr-gate pnr-gate-synth
pnr-gate:
	$(call gate_run,pnr_gate,$(PNR_RESULTS)/6_final.v)

pnr-gate-synth:
	$(call gate_run,pnr_gate_synth,$(PNR_RESULTS)/1_2_yosys.v)

# the same blocks on the RTL core at the layout's lane count, in Verilator
.PHONY: pnr-rtl
pnr-rtl:
	$(MAKE) --no-print-directory $(MODEL_CODE_SIZES) $(BUILD)/pnr_rtl/Vtb_core
	$(call core_tb_run,pnr_rtl,+blocks=$(GATE_BLOCKS))

$(BUILD)/pnr_rtl/Vtb_core: dv/tb/uln_tb_code_pkg.sv dv/unit/core/tb_core.sv dv/tb/uln_tb_dpi.c include/uln_regs.h \
    $(shell $(PYTHON) scripts/flist.py rtl/uln.f) $(shell cat rtl/core/datapath.f rtl/core/core.f)
	$(call core_tb_build,$(PNR_LANES))
