# place and route of one decoder core in the OpenROAD flow (asap7)

PNR_LANES ?= 13
# The memory of detailed routing grows with its thread count, and the 13-lane core on eight
# threads runs into the cap below.
PNR_THREADS ?= 4
PNR_DIR = $(abspath $(BUILD))/pnr
PNR_NAME = uln_core_top_pnr$(PNR_LANES)

# Every process of the flow is capped at 20 GB of address space, so that a runaway step cannot take
# the whole 24 GB machine. Detailed routing is the largest step, and its address space runs above
# its resident size.
PNR_MEMORY_KB ?= 20971520

# Timing-driven global placement is left off to save run time, because the core meets setup with
# several hundred picoseconds to spare before placement. The later timing repairs still run.
# The flow repairs hold for the last time after global routing, against estimated wire loads, and
# the legalization and detailed routing after it move hold slack by a few picoseconds either way.
# Hold is therefore repaired to a margin of 10 ps at the clock tree and at global routing, so that
# the routed result keeps hold slack at or above zero.
PNR_HOLD_MARGIN ?= 10
PNR_VARS = DESIGN_NAME=uln_core_top DESIGN_NICKNAME=$(PNR_NAME) ULN_LANES=$(PNR_LANES) \
	GPL_TIMING_DRIVEN=0 HOLD_SLACK_MARGIN=$(PNR_HOLD_MARGIN)

PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp NUM_CORES=$(PNR_THREADS) \
	$(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(PNR_DIR) $(PNR_VARS)

PNR_REPORTS = $(PNR_DIR)/reports/asap7/$(PNR_NAME)/base
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_NAME)/base
PNR_LOGS = $(PNR_DIR)/logs/asap7/$(PNR_NAME)/base

define pnr_flow
	@mkdir -p $(PNR_DIR)
	ulimit -v $(PNR_MEMORY_KB) && $(PNR_FLOW) finish
endef

# figures per corner, placement and routing state, the reset tree and the stage times, from the
# final database
# PNR_STAGE=4_cts reads the database after the clock tree instead, with placement parasitics.
# The flow's run target has no prerequisites, so the report starts no flow step. Its output,
# worst paths in full included, goes only to its log beside the flow's own.
PNR_STAGE ?= 6_final
PNR_REPORT_LOG = $(PNR_LOGS)/uln_pnr_report_$(PNR_STAGE).log

define pnr_report
	ULN_PNR_STAGE=$(PNR_STAGE) $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report_pnr.tcl \
		RUN_LOG_NAME_STEM=uln_pnr_report_$(PNR_STAGE) > /dev/null || \
		{ tail -n 20 $(PNR_REPORT_LOG); exit 1; }
	@cat $(PNR_REPORTS)/uln_pnr$(if $(filter 6_final,$(PNR_STAGE)),,_$(PNR_STAGE)).rpt
endef

define pnr_check
	$(PYTHON) scripts/pnr_check.py $(PNR_REPORTS) $(PNR_LOGS) --stage $(PNR_STAGE)
endef

.PHONY: pnr pnr-flow pnr-report pnr-check
pnr:
	$(pnr_flow)
	$(pnr_report)
	$(pnr_check)

pnr-flow:
	$(pnr_flow)

pnr-report:
	$(pnr_report)

pnr-check:
	$(pnr_check)
