`verilator_config
// The unit build takes only part of the shared package and interfaces.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"
