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
