`verilator_config
// the unit is linted as top, so its interface ports have no driver or load outside it
lint_off -rule UNDRIVEN -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
