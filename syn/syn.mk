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
	$(call syn_report,$(1),$(2))
	@cat $(abspath $(BUILD))/flow/reports/asap7/$(2)/base/uln_synth.rpt
	@grep -qx "setup met" $(abspath $(BUILD))/flow/reports/asap7/$(2)/base/uln_synth.rpt
endef

# core report: the netlist timed as synthesized and again after repair_design
SYN_REPORT_SCRIPTS = $(CURDIR)/syn/report_synth.tcl $(CURDIR)/syn/report_procs.tcl
define syn_report
	$(ORFS) WORK_HOME=$(abspath $(BUILD))/flow $(1) run RUN_SCRIPT=$(CURDIR)/syn/report_synth.tcl \
		RUN_LOG_NAME_STEM=uln_synth_report > $(abspath $(BUILD))/flow/$(2).log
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
	@cat $(subst %s,reports,$(SYN_REST_DIR))/uln_synth.rpt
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

SYN_LINK_CORE_REPORT = $(subst %s,reports,$(SYN_LINK_CORE_DIR))/uln_synth.rpt
SYN_LINK_CORE_NETLIST = $(subst %s,results,$(SYN_LINK_CORE_DIR))/1_2_yosys.v

# The core report is made again only when it is older than the core netlist or a report script.
synth:
	@mkdir -p $(abspath $(BUILD))/flow $(subst %s,results,$(SYN_LINK_DIR)) $(subst %s,reports,$(SYN_LINK_DIR))
	$(ORFS) WORK_HOME=$(abspath $(BUILD))/flow $(SYN_LINK_CORE) $(SYN_LINK_CORE_NETLIST)
	@(for newer in $(SYN_LINK_CORE_NETLIST) $(SYN_REPORT_SCRIPTS); do \
		[ $(SYN_LINK_CORE_REPORT) -nt $$newer ] || exit 1; \
	done) || { $(call syn_report,$(SYN_LINK_CORE),uln_core_top_384); }
	$(ORFS) WORK_HOME=$(abspath $(BUILD))/flow $(SYN_REST) $(subst %s,results,$(SYN_REST_DIR))/1_2_yosys.v
	WC_LIB_FILES="$$($(ORFS) $(SYN_REST) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
		CORE_NETLIST=$(SYN_LINK_CORE_NETLIST) CORE_REPORT=$(SYN_LINK_CORE_REPORT) \
		REST_NETLIST=$(subst %s,results,$(SYN_REST_DIR))/1_2_yosys.v \
		RESULTS_DIR=$(subst %s,results,$(SYN_LINK_DIR)) REPORTS_DIR=$(subst %s,reports,$(SYN_LINK_DIR)) \
		SDC_FILE=$(CURDIR)/syn/constraint.sdc DESIGN_NAME=uln_top \
		sta -no_splash -exit syn/report_link.tcl > $(abspath $(BUILD))/flow/uln_top_linked.log
	@cat $(SYN_LINK_CORE_REPORT)
	@cat $(subst %s,reports,$(SYN_LINK_DIR))/uln_synth.rpt
	@grep -qx "setup met" $(SYN_LINK_CORE_REPORT)
	@grep -qx "setup met" $(subst %s,reports,$(SYN_LINK_DIR))/uln_synth.rpt
