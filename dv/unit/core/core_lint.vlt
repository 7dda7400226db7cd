`verilator_config
// the core alone is the top here, so the far side of its interfaces is neither driven nor read
lint_off -rule UNDRIVEN -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
