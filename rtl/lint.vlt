`verilator_config
// The assertion macros read rst_ni in "disable iff", which Verilator counts as a synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET
