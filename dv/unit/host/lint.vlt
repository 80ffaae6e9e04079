`verilator_config
// The package and the shared wrappers serve every unit, so each unit uses only part of them
lint_off -rule UNUSEDPARAM -file "*csl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/*"
// The bound checkers sample rst_n in disable iff, beside the async resets
lint_off -rule SYNCASYNCNET -file "*csl_host.sv" -match "*rst_n*"
