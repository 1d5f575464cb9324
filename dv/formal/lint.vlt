`verilator_config
// The wrappers look at the checked signals only and leave the other outputs open
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/srdc_*_formal.sv"
// The stand-ins leave their outputs open for the solver
lint_off -rule UNDRIVEN -file "*dv/formal/srdc_detector_stubs.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/srdc_detector_stubs.sv"
lint_off -rule UNUSEDPARAM -file "*dv/formal/srdc_detector_stubs.sv"
lint_off -rule DECLFILENAME -file "*dv/formal/srdc_detector_stubs.sv"
