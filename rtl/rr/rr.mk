# the input path with its bound checker, which the top-level lint does not read

.PHONY: lint-rr
lint: lint-rr

lint-rr:
	$(VERILATOR) --lint-only -Wall -Irtl -Iinclude rtl/lint.vlt dv/unit/rr/rr_lint.vlt -f rtl/uln.f -f rtl/rr/rr.f \
	  -f rtl/chk/uln_rr_chk.f --top-module uln_input_path
	$(SLANG) -q --allow-toplevel-iface-ports -f rtl/uln.f -f rtl/rr/rr.f -f rtl/chk/uln_rr_chk.f --top uln_input_path
