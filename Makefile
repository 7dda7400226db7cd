# Uelen-LDPC build and test entry points

SHELL := /bin/bash
PYTHON ?= python3
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

export TMPDIR ?= /tmp

# common verilator options for simulation builds
VFLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
	-j $(JOBS) -Irtl -Iinclude --Mdir

TESTS :=
KNOWN_FAILING := $(shell sed -e 's/\#.*//' dv/known_failing.txt 2>/dev/null)

.PHONY: all lint test elab clean
all: lint test elab

include $(sort $(wildcard rtl/*/*.mk dv/*/*.mk dv/unit/*/*.mk syn/*.mk))

# every registered test runs, a known failing one is reported but does not fail the target
test:
	@mkdir -p $(BUILD)/results; pass=0; fail=0; known=0; \
	for t in $(TESTS); do \
	  if $(MAKE) --no-print-directory run-$$t > $(BUILD)/results/$$t.log 2>&1; then \
	    echo "PASS $$t"; pass=$$((pass+1)); \
	  elif echo " $(KNOWN_FAILING) " | grep -q " $$t "; then \
	    echo "FAIL $$t (known issue)"; tail -n 5 $(BUILD)/results/$$t.log; known=$$((known+1)); \
	  else \
	    echo "FAIL $$t"; tail -n 20 $(BUILD)/results/$$t.log; fail=$$((fail+1)); \
	  fi; \
	done; \
	echo "known issues failing: $$known (listed in dv/known_failing.txt)"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$((pass+fail+known)) -gt 0 ]

clean:
	rm -rf $(BUILD)

# shipped builds: default and each option left out
BUILDS := default no_encoder no_harq no_retry
PARAMS_default :=
PARAMS_no_encoder := ENCODER_EN=0
PARAMS_no_harq := HARQ_EN=0
PARAMS_no_retry := RETRY_EN=0
RTL_FILES = $(shell $(PYTHON) scripts/flist.py rtl/uln_top.f)

.PHONY: lint $(addprefix lint-,$(BUILDS))
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall -Irtl -Iinclude rtl/lint.vlt $(wildcard rtl/*/*.vlt) -f rtl/uln_top.f --top-module uln_top $(addprefix -G,$(PARAMS_$*))
	$(SLANG) -q -f rtl/uln_top.f --top uln_top $(addprefix -G,$(PARAMS_$*))

# yosys reads the design and refuses latches, loops, undriven and multiply driven nets; CI reads the
# 32-lane build because the flattened 384-lane check takes over a quarter of an hour
ELAB_LANES ?= 32
# yosys defines SYNTHESIS, so the RAM wrappers take their macro branch and the macro models are read
ELAB_MODELS = $(wildcard syn/models/*.sv)
.PHONY: elab
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys_$(ELAB_LANES).log -p "read_slang $(RTL_FILES) $(ELAB_MODELS) --top uln_top -G LANES=$(ELAB_LANES); hierarchy -check -top uln_top; proc; flatten; opt_clean; check -assert -noinit; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr"
	@echo "elab (LANES=$(ELAB_LANES)): no latch, loop, undriven or multiply driven net"
