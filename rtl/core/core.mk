CODE_ROM_GEN := scripts/gen_code_rom.py
CODE_ROM_OUT := rtl/core/uln_code_rom_pkg.sv rtl/core/uln_code_schedule.txt

.PHONY: code-rom run-code_rom_check lint-core

# both generated files come from one run of the generator
code-rom:
	$(PYTHON) $(CODE_ROM_GEN) --out-dir rtl/core

TESTS += code_rom_check

run-code_rom_check:
	@mkdir -p $(BUILD)/code_rom_check
	$(PYTHON) $(CODE_ROM_GEN) --out-dir $(BUILD)/code_rom_check
	@for f in $(CODE_ROM_OUT); do \
	  if ! diff -q $$f $(BUILD)/code_rom_check/$$(basename $$f) > /dev/null; then \
	    echo "FAIL: $$f differs from a fresh generation, run make code-rom"; exit 1; \
	  fi; \
	done; echo PASS

lint-core:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint.vlt dv/unit/core/core_lint.vlt -f rtl/uln.f -f rtl/core/datapath.f -f rtl/core/core.f \
		--top-module uln_dec_core
	$(SLANG) -q -f rtl/uln.f -f rtl/core/datapath.f -f rtl/core/core.f --top uln_dec_core --allow-toplevel-iface-ports
