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
SYN_LANES ?= 384
SYN_REST_NAME = uln_top_rest$(if $(filter 384,$(SYN_LANES)),,_$(SYN_LANES))
SYN_REST = DESIGN_NAME=uln_top DESIGN_NICKNAME=$(SYN_REST_NAME) ULN_LANES=$(SYN_LANES) \
	SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/blackbox_cores.tcl
SYN_REST_DIR = $(abspath $(BUILD))/flow/%s/asap7/$(SYN_REST_NAME)/base

.PHONY: synth-top-rest synth-rest-netlist
synth-rest-netlist:
	@mkdir -p $(abspath $(BUILD))/flow
	$(ORFS) WORK_HOME=$(abspath $(BUILD))/flow $(SYN_REST) $(subst %s,results,$(SYN_REST_DIR))/1_2_yosys.v

synth-top-rest: synth-rest-netlist
	WC_LIB_FILES="$$($(ORFS) $(SYN_REST) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
		RESULTS_DIR=$(subst %s,results,$(SYN_REST_DIR)) REPORTS_DIR=$(subst %s,reports,$(SYN_REST_DIR)) \
		DESIGN_NAME=uln_top sta -no_splash -exit syn/report_rest.tcl > $(abspath $(BUILD))/flow/$(SYN_REST_NAME).log
	@cat $(subst %s,reports,$(SYN_REST_DIR))/uln_synth.rpt
	@grep -qx "setup met" $(subst %s,reports,$(SYN_REST_DIR))/uln_synth.rpt

# decode_one on the macro branch of the RAM wrappers, with the macro models in syn/models
.PHONY: run-tb_ram_macros
run-tb_ram_macros:
	$(MAKE) --no-print-directory BUILD=$(BUILD)/ram_macros \
		VFLAGS="$(filter-out --Mdir,$(VFLAGS)) +define+SYNTHESIS $(wildcard syn/models/*.sv) --Mdir" \
		run-tb_decode_one

# the full two-core build
# The core and the top without cores are synthesized on their own at SYN_LANES lanes. Each netlist
# is buffered by repair_design -pre_placement, as the core report does, and OpenSTA links the two
# into uln_top and times every path across the core ports. synth-link does the last part alone, on
# the netlists given as SYN_CORE_NETLIST and SYN_REST_NETLIST.
SYN_CORE_NAME = uln_core_top_$(SYN_LANES)
SYN_CORE = DESIGN_NAME=uln_core_top DESIGN_NICKNAME=$(SYN_CORE_NAME) ULN_LANES=$(SYN_LANES)
SYN_CORE_DIR = $(abspath $(BUILD))/flow/%s/asap7/$(SYN_CORE_NAME)/base
SYN_CORE_NETLIST ?= $(subst %s,results,$(SYN_CORE_DIR))/1_2_yosys.v
SYN_REST_NETLIST ?= $(subst %s,results,$(SYN_REST_DIR))/1_2_yosys.v

SYN_LINK_NAME = uln_top_linked_$(SYN_LANES)
SYN_LINK = DESIGN_NAME=uln_top DESIGN_NICKNAME=$(SYN_LINK_NAME) ULN_LANES=$(SYN_LANES)
SYN_LINK_RESULTS = $(abspath $(BUILD))/flow/results/asap7/$(SYN_LINK_NAME)/base
SYN_LINK_REPORT = $(abspath $(BUILD))/flow/reports/asap7/$(SYN_LINK_NAME)/base/uln_synth.rpt

# $(1) core or rest, $(2) netlist read
define syn_buffer
	@rm -f $(SYN_LINK_RESULTS)/$(1)_buffered.v
	ULN_BUFFER=$(1) ULN_NETLIST=$(2) ULN_CORE_BUFFERED=$(SYN_LINK_RESULTS)/core_buffered.v \
		ULN_OUTPUT=$(SYN_LINK_RESULTS)/$(1)_buffered.v \
		$(ORFS) WORK_HOME=$(abspath $(BUILD))/flow $(SYN_LINK) run RUN_SCRIPT=$(CURDIR)/syn/buffer_netlist.tcl \
		RUN_LOG_NAME_STEM=uln_buffer_$(1) > $(abspath $(BUILD))/flow/$(SYN_LINK_NAME)_$(1).log
	@test -s $(SYN_LINK_RESULTS)/$(1)_buffered.v || { echo "FAIL: no buffered $(1) netlist"; exit 1; }
endef

define syn_link
	@for netlist in $(SYN_CORE_NETLIST) $(SYN_REST_NETLIST); do \
		test -s $$netlist || { echo "FAIL: no netlist $$netlist"; exit 1; }; \
	done
	@mkdir -p $(SYN_LINK_RESULTS) $(dir $(SYN_LINK_REPORT))
	$(call syn_buffer,core,$(SYN_CORE_NETLIST))
	$(call syn_buffer,rest,$(SYN_REST_NETLIST))
	@rm -f $(SYN_LINK_REPORT)
	WC_LIB_FILES="$$($(ORFS) $(SYN_LINK) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
		CORE_NETLIST=$(SYN_LINK_RESULTS)/core_buffered.v REST_NETLIST=$(SYN_LINK_RESULTS)/rest_buffered.v \
		CORE_SOURCE=$(SYN_CORE_NETLIST) REST_SOURCE=$(SYN_REST_NETLIST) \
		RESULTS_DIR=$(SYN_LINK_RESULTS) REPORT_FILE=$(SYN_LINK_REPORT) \
		SDC_FILE=$(CURDIR)/syn/constraint.sdc DESIGN_NAME=uln_top \
		sta -no_splash -exit syn/report_link.tcl > $(abspath $(BUILD))/flow/$(SYN_LINK_NAME).log
	@cat $(SYN_LINK_REPORT)
	@grep -qx "setup met" $(SYN_LINK_REPORT)
endef

.PHONY: synth synth-link synth-core-netlist
synth-core-netlist:
	@mkdir -p $(abspath $(BUILD))/flow
	$(ORFS) WORK_HOME=$(abspath $(BUILD))/flow $(SYN_CORE) $(subst %s,results,$(SYN_CORE_DIR))/1_2_yosys.v

synth: synth-core-netlist synth-rest-netlist
	$(syn_link)

synth-link:
	$(syn_link)
