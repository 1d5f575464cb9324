# Suevite-RDC build and check targets
SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
export TMPDIR ?= /tmp

PYTHON ?= python3
# Parallel top-level tests, formal runs and mutants. CI raises them to the machine's core count
# and runs the targets under one make -jN, whose jobserver then caps every runner and every
# Verilator build together at N.
TOP_JOBS ?= 2
FORMAL_JOBS ?= 2
MUTANT_JOBS ?= 3
# Each shipped file list with the top it is linted for
LINT_BUILDS := rtl/srdc.f:srdc_top rtl/srdc_engine.f:srdc_engine rtl/srdc_sova.f:srdc_sova \
	rtl/srdc_eq2d.f:srdc_eq2d rtl/srdc_detector.f:srdc_detector rtl/srdc_frontend.f:srdc_frontend \
	rtl/srdc_seqregs.f:srdc_sequencer rtl/srdc_seqregs.f:srdc_regs

.PHONY: all lint test elab mutants formal coverage fxloss offset-study lms-study slip-study synth pnr pnr-ports gl \
	test-model test-engine test-sova test-eq test-detector test-seqregs test-timing test-ingress test-counters \
	test-offset test-top test-long clean

all: lint test elab

lint:
	@for build in $(LINT_BUILDS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  echo "verilator -Wall $$list ($$top)"; \
	  verilator --lint-only -Wall -Irtl rtl/lint.vlt -f $$list --top-module $$top; \
	  echo "slang $$list ($$top)"; \
	  slang -q -Werror -Irtl -f $$list --top $$top; \
	done

# Every testbench is built with coverage, so the runs that pass or fail the tests also leave the
# coverage data under build/coverage for `make coverage`
test: test-model test-engine test-sova test-eq test-detector test-seqregs test-timing test-ingress test-counters test-offset test-top

test-model:
	$(PYTHON) -m pytest -q dv/model

test-engine:
	$(PYTHON) dv/engine/run_engine.py --coverage

test-sova:
	$(PYTHON) dv/sova/run_sova.py --coverage

test-eq:
	COVERAGE=1 sh dv/eq/run.sh

test-detector:
	$(PYTHON) dv/detector/run.py --coverage

test-seqregs:
	COVERAGE=1 sh dv/seqregs/run.sh

test-timing:
	$(PYTHON) dv/timing/run_timing.py --coverage

test-ingress:
	$(PYTHON) dv/ingress/run_ingress.py --coverage

test-counters:
	$(PYTHON) dv/counters/run_counters.py --coverage

test-offset:
	$(PYTHON) dv/offset/run_offset.py --coverage

test-top:
	$(PYTHON) dv/run_tests.py --coverage -j $(TOP_JOBS)

test-long:
	$(PYTHON) dv/run_tests.py --long -j 2

elab:
	mkdir -p build
	yosys -q -l build/elab.log -s syn/elab.ys

mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANT_JOBS)

formal:
	$(PYTHON) dv/formal/run.py -j $(FORMAL_JOBS)

# Line, branch and cover-point coverage of the RTL from the data that `make test` left
coverage:
	$(PYTHON) dv/coverage.py --report-only

# Synthesis and pre-placement timing on ASAP7, outside CI
SYNTH_FLOW = TERM=xterm $(MAKE) -C build/synth -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(PNR_CORES)

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p build/synth
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl

# Layout of each block, one at a time, outside CI. Each entry is file list,
# top and the last stage: route, or grt or cts for a block too large to route
# here. Every unit with logic of its own is laid out alone. The parents above
# them hold only instances and wiring.
# A grt block is timed inside the global-route step, because its parasitics
# come from the router's live guides.
PNR_BLOCKS ?= \
	srdc_frontend.f:srdc_ingress:route srdc_frontend.f:srdc_timing_ctrl:route \
	srdc_frontend.f:srdc_nco:route srdc_frontend.f:srdc_interp:route \
	srdc_frontend.f:srdc_timing_loop:route srdc_frontend.f:srdc_sync_search:route \
	srdc_frontend.f:srdc_col_assembly:route srdc_offset_est.f:srdc_offset_est:route \
	srdc_eq2d.f:srdc_elastic_buf:route srdc_eq2d.f:srdc_eq_ctrl:route \
	srdc_eq2d.f:srdc_eq_bank:route srdc_eq2d.f:srdc_eq_fir_window:route \
	srdc_eq2d.f:srdc_eq_fir_col:route srdc_eq2d.f:srdc_eq_fir_out:route \
	srdc_eq2d.f:srdc_eq_lms:route srdc_detector.f:srdc_dispatch:route \
	srdc_detector.f:srdc_engine_inbuf:route srdc_engine.f:srdc_engine_ctl:route \
	srdc_engine.f:srdc_engine_bm:route srdc_engine.f:srdc_engine_cand:route \
	srdc_engine.f:srdc_engine_acs:route srdc_engine.f:srdc_engine_runner:route \
	srdc_engine.f:srdc_engine_l2:route srdc_engine.f:srdc_engine_best:route \
	srdc_sova.f:srdc_sova:route srdc_detector.f:srdc_reassembly:route \
	srdc_detector.f:srdc_out_fifo:route srdc_seqregs.f:srdc_sequencer:route \
	srdc_seqregs.f:srdc_regs:route
PNR_CORES ?= 3
PNR_FLOW = env TERM=xterm $(MAKE) -C build/pnr -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(PNR_CORES)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p build/pnr
	status=0; \
	for block in $(PNR_BLOCKS); do \
	  list=$${block%%:*}; rest=$${block#*:}; top=$${rest%%:*}; stage=$${rest##*:}; \
	  flow="$(PNR_FLOW) SRDC_FILELIST=$$list SRDC_TOP=$$top"; \
	  rm -f build/pnr/reports/asap7/$$top/base/srdc_signoff.rpt; \
	  case $$stage in \
	    route) $$flow finish && \
	           $$flow run SRDC_STAGE=route RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl RUN_LOG_NAME_STEM=timing_route \
	           || status=1 ;; \
	    cts) $$flow cts && \
	         $$flow run SRDC_STAGE=cts RUN_SCRIPT=$(CURDIR)/syn/pnr_timing.tcl RUN_LOG_NAME_STEM=timing_cts \
	         || status=1 ;; \
	    grt) $$flow grt SRDC_STAGE=grt POST_GLOBAL_ROUTE_TCL=$(CURDIR)/syn/pnr_timing.tcl \
	           || status=1 ;; \
	    *) echo "$$block: unknown stage $$stage"; status=1 ;; \
	  esac; \
	done; \
	$(PYTHON) syn/pnr_report.py build/pnr \
	  $(foreach block,$(PNR_BLOCKS),$(word 2,$(subst :, ,$(block))):$(word 3,$(subst :, ,$(block)))) \
	  || status=1; \
	exit $$status

# Hold at the ports of each block of PNR_BLOCKS after CTS
pnr-ports:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	for block in $(PNR_BLOCKS); do \
	  list=$${block%%:*}; rest=$${block#*:}; top=$${rest%%:*}; \
	  $(PNR_FLOW) SRDC_FILELIST=$$list SRDC_TOP=$$top run \
	    RUN_SCRIPT=$(CURDIR)/syn/pnr_ports.tcl RUN_LOG_NAME_STEM=ports || exit 1; \
	done

# Each unit's netlist from X in Icarus and in place of its RTL in one top-level test, outside
# CI. GL_UNITS picks units by top name.
GL_CORES ?= 2
GL_UNITS ?=

gl:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(PYTHON) dv/gl/run_gate_top.py -j $(TOP_JOBS) --cores $(GL_CORES) $(GL_UNITS)

fxloss:
	$(PYTHON) dv/model/srdc_float.py

offset-study:
	$(PYTHON) dv/model/offset_study.py

lms-study:
	$(PYTHON) dv/model/lms_study.py

slip-study:
	$(PYTHON) dv/model/slip_study.py
	$(PYTHON) dv/model/slip_study.py --fresh
	$(PYTHON) dv/model/slip_study.py --modes 0 2 --snr 30 --jump 0.55
	$(PYTHON) dv/model/slip_study.py --modes 0 2 --snr 30 --seeds 1 --length 32768

clean:
	rm -rf build
