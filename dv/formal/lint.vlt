`verilator_config
// The wrappers look at the checked signals only and leave the other outputs open
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/srdc_*_formal.sv"
