# Suevite-RDC synthesis for ASAP7 through the OpenROAD flow

SRDC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SRDC_FILELIST ?= srdc.f
SRDC_TOP ?= srdc_top

export PLATFORM = asap7
export DESIGN_NAME = $(SRDC_TOP)
export DESIGN_NICKNAME = $(SRDC_TOP)

export VERILOG_FILES = $(addprefix $(SRDC_ROOT)/,$(shell grep -v '^\s*\(#\|$$\)' $(SRDC_ROOT)/rtl/$(SRDC_FILELIST))) \
                       $(wildcard $(SRDC_ROOT)/syn/fake*.sv)
export VERILOG_INCLUDE_DIRS = $(SRDC_ROOT)/rtl
export VERILOG_DEFINES = -D SRDC_ASAP7_MACROS
export SDC_FILE = $(SRDC_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 2000
export ADDER_MAP_FILE :=

# One-port fakeram and 1R1W fakeregfile macros behind the RAM wrappers
SRDC_MACROS = $(basename $(notdir $(wildcard $(SRDC_ROOT)/syn/fake*.sv)))
export ADDITIONAL_LEFS = $(foreach m,$(SRDC_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SRDC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# A block with many macros against few cells needs a larger core for the
# macro placer to find a tiling, so it sets its own utilization here.
SRDC_UTILIZATION_srdc_out_fifo = 30
# At 40% the SOVA's four 256-bit survivor macros leave global routing
# congested around their pins.
SRDC_UTILIZATION_srdc_sova = 25
# The FIR's window unit has about 1,660 ports for 3,000 cells, which do not
# fit along the edge of a 40% core.
SRDC_UTILIZATION_srdc_eq_fir_window = 30
# The equalizer control passes 2,500 ports for a few thousand cells.
SRDC_UTILIZATION_srdc_eq_ctrl = 8
export CORE_UTILIZATION = $(or $(SRDC_UTILIZATION_$(SRDC_TOP)),40)

# The output FIFO's macros fill the top of the core edge to edge with their
# halos, and the detailed placer finds no site within reach for the large
# dummy load that CTS puts up there, so this block's tree goes without them.
SRDC_CTS_ARGS_srdc_out_fifo = -sink_clustering_enable -repair_clock_nets -dont_use_dummy_load
ifneq ($(SRDC_CTS_ARGS_$(SRDC_TOP)),)
export CTS_ARGS = $(SRDC_CTS_ARGS_$(SRDC_TOP))
endif
# Endpoint groups that the layout report times on their own, as group=pattern
SRDC_ENDPOINTS_srdc_engine_acs = acs_step=cand_q* acs_step=dec_hot_q* acs_step=pm_hot_q* \
  acs_step=better_q*
export SRDC_ENDPOINT_GROUPS = $(SRDC_ENDPOINTS_$(SRDC_TOP))

# Hold is repaired to 20 ps rather than zero, because detailed routing moves
# the fast corner's hold by a few picoseconds after the last repair. The
# bank's output ports keep about 13 ps of hold after CTS, and lifting each to
# 20 ps takes more buffers than the resizer may insert, so the bank is
# repaired to zero.
SRDC_HOLD_MARGIN_srdc_eq_bank = 0
export HOLD_SLACK_MARGIN = $(or $(SRDC_HOLD_MARGIN_$(SRDC_TOP)),20)

export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
