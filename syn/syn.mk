# timed synthesis in the OpenROAD flow (asap7)

FLOW_HOME ?= /opt/orfs/flow
SYN_CORE_LANES ?= 32
SYN_THREADS ?= 2

# the flow gets a clean make environment so that this project's variables do not leak into it
ORFS = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp NUM_CORES=$(SYN_THREADS) \
	$(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk

define syn_run
	@mkdir -p $(abspath $(BUILD))/flow
	$(ORFS) WORK_HOME=$(abspath $(BUILD))/flow $(1) synth
	$(ORFS) WORK_HOME=$(abspath $(BUILD))/flow $(1) run RUN_SCRIPT=$(CURDIR)/syn/report_synth.tcl \
		RUN_LOG_NAME_STEM=uln_synth_report > $(abspath $(BUILD))/flow/$(2).log
	@grep -A1000 "^== cells" $(abspath $(BUILD))/flow/reports/asap7/$(2)/base/uln_synth.rpt
	@grep -qx "setup met" $(abspath $(BUILD))/flow/reports/asap7/$(2)/base/uln_synth.rpt
endef

.PHONY: synth synth-flat synth-core
# the flat two-core build, which needs more memory than the machines here have
synth-flat:
	$(call syn_run,DESIGN_NAME=uln_top ULN_LANES=384,uln_top)

synth-core:
	$(call syn_run,DESIGN_NAME=uln_core_top DESIGN_NICKNAME=uln_core_top_$(SYN_CORE_LANES) \
		ULN_LANES=$(SYN_CORE_LANES),uln_core_top_$(SYN_CORE_LANES))

# the full top with both cores as black boxes, for when the two-core build does not fit the machine
# The flow's database cannot hold a black box, so the netlist is timed in OpenSTA instead.
SYN_REST = DESIGN_NAME=uln_top DESIGN_NICKNAME=uln_top_rest ULN_LANES=384 \
	SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/blackbox_cores.tcl
SYN_REST_DIR = $(abspath $(BUILD))/flow/%s/asap7/uln_top_rest/base

.PHONY: synth-top-rest
synth-top-rest:
	@mkdir -p $(abspath $(BUILD))/flow
	$(ORFS) WORK_HOME=$(abspath $(BUILD))/flow $(SYN_REST) $(subst %s,results,$(SYN_REST_DIR))/1_2_yosys.v
	WC_LIB_FILES="$$($(ORFS) $(SYN_REST) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
		RESULTS_DIR=$(subst %s,results,$(SYN_REST_DIR)) REPORTS_DIR=$(subst %s,reports,$(SYN_REST_DIR)) \
		DESIGN_NAME=uln_top sta -no_splash -exit syn/report_rest.tcl > $(abspath $(BUILD))/flow/uln_top_rest.log
	@grep -A1000 "^== cells" $(subst %s,reports,$(SYN_REST_DIR))/uln_synth.rpt
	@grep -qx "setup met" $(subst %s,reports,$(SYN_REST_DIR))/uln_synth.rpt

# decode_one on the macro branch of the RAM wrappers, with the macro models in syn/models
.PHONY: run-tb_ram_macros
run-tb_ram_macros:
	$(MAKE) --no-print-directory BUILD=$(BUILD)/ram_macros \
		VFLAGS="$(filter-out --Mdir,$(VFLAGS)) +define+SYNTHESIS $(wildcard syn/models/*.sv) --Mdir" \
		run-tb_decode_one

# the full two-core build: the 384-lane core and the top without cores are synthesized on their
# own, and OpenSTA links both netlists into uln_top and times every path across the core ports
SYN_LINK_CORE = DESIGN_NAME=uln_core_top DESIGN_NICKNAME=uln_core_top_384 ULN_LANES=384
SYN_LINK_CORE_DIR = $(abspath $(BUILD))/flow/%s/asap7/uln_core_top_384/base
SYN_LINK_DIR = $(abspath $(BUILD))/flow/%s/asap7/uln_top_linked/base

synth:
	@mkdir -p $(abspath $(BUILD))/flow $(subst %s,results,$(SYN_LINK_DIR)) $(subst %s,reports,$(SYN_LINK_DIR))
	$(ORFS) WORK_HOME=$(abspath $(BUILD))/flow $(SYN_LINK_CORE) $(subst %s,results,$(SYN_LINK_CORE_DIR))/1_2_yosys.v
	$(ORFS) WORK_HOME=$(abspath $(BUILD))/flow $(SYN_REST) $(subst %s,results,$(SYN_REST_DIR))/1_2_yosys.v
	WC_LIB_FILES="$$($(ORFS) $(SYN_REST) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
		CORE_NETLIST=$(subst %s,results,$(SYN_LINK_CORE_DIR))/1_2_yosys.v \
		REST_NETLIST=$(subst %s,results,$(SYN_REST_DIR))/1_2_yosys.v \
		RESULTS_DIR=$(subst %s,results,$(SYN_LINK_DIR)) REPORTS_DIR=$(subst %s,reports,$(SYN_LINK_DIR)) \
		SDC_FILE=$(CURDIR)/syn/constraint.sdc DESIGN_NAME=uln_top \
		sta -no_splash -exit syn/report_link.tcl > $(abspath $(BUILD))/flow/uln_top_linked.log
	@grep -A1000 "^== cells" $(subst %s,reports,$(SYN_LINK_DIR))/uln_synth.rpt
	@grep -qx "setup met" $(subst %s,reports,$(SYN_LINK_DIR))/uln_synth.rpt
