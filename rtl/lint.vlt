`verilator_config
// The assertion macros read rst_ni in "disable iff", which Verilator counts as a synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET
// The shared packages serve every unit, so a unit linted alone leaves most of their parameters unused
lint_off -rule UNUSEDPARAM -file "*rtl/srdc_*pkg.sv"
