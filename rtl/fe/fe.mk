# job front end: lint on its own and the register-level unit test

FE_BUILD := $(BUILD)/fe_unit
FE_LISTS := rtl/uln.f rtl/fe/fe.f rtl/chk/uln_fe_chk.f
FE_TB := dv/unit/fe/uln_job_fe_tb.sv
FE_SOURCES := $(FE_LISTS) $(shell cat $(FE_LISTS) 2>/dev/null) $(FE_TB) rtl/fe/fe_lint.vlt
FE_SLOTS := 8 1
FE_SEED := 1

TESTS += fe_unit

.PHONY: lint-fe run-fe_unit build-fe_unit
lint: lint-fe

# the testbench is the lint top, so every interface port has both ends
lint-fe:
	$(VERILATOR) --lint-only -Wall --timing -Irtl -Iinclude rtl/fe/fe_lint.vlt $(addprefix -f ,$(FE_LISTS)) \
	  $(FE_TB) --top-module uln_job_fe_tb
	$(SLANG) -q --allow-toplevel-iface-ports -Irtl -Iinclude $(addprefix -f ,$(FE_LISTS)) --top uln_job_fe
	$(SLANG) -q -Irtl -Iinclude $(addprefix -f ,$(FE_LISTS)) $(FE_TB) --top uln_job_fe_tb

# the bench runs in well under a second, so the C++ is built without optimization
define fe_unit_build
$(FE_BUILD)/slots$(1)/Vuln_job_fe_tb: $(FE_SOURCES)
	@mkdir -p $(FE_BUILD)
	$(VERILATOR) $(VFLAGS) $(FE_BUILD)/slots$(1) rtl/fe/fe_lint.vlt $(addprefix -f ,$(FE_LISTS)) $(FE_TB) \
	  --top-module uln_job_fe_tb -GJOB_SLOTS=$(1) -CFLAGS -O0 -o Vuln_job_fe_tb \
	  > $(FE_BUILD)/slots$(1).build.log 2>&1 \
	  || { tail -n 30 $(FE_BUILD)/slots$(1).build.log; exit 1; }
endef

$(foreach slots,$(FE_SLOTS),$(eval $(call fe_unit_build,$(slots))))

build-fe_unit: $(foreach slots,$(FE_SLOTS),$(FE_BUILD)/slots$(slots)/Vuln_job_fe_tb)

run-fe_unit: $(foreach slots,$(FE_SLOTS),$(FE_BUILD)/slots$(slots)/Vuln_job_fe_tb)
	set -o pipefail; for slots in $(FE_SLOTS); do \
	  $(FE_BUILD)/slots$$slots/Vuln_job_fe_tb +verilator+seed+$(FE_SEED) $(UNIT_PLUSARGS) | tee $(FE_BUILD)/slots$$slots.log; \
	  grep -qx PASS $(FE_BUILD)/slots$$slots.log || exit 1; \
	done
