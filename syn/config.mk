BV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
BV_FLIST ?= rtl/bv.f
BV_FILES := $(shell cat $(BV_ROOT)/$(BV_FLIST))
ifeq ($(BV_FILES),)
  $(error no design files in $(BV_FLIST))
endif

export PLATFORM = asap7
export DESIGN_NAME ?= bv_top
export DESIGN_NICKNAME = belvedere
export FLOW_VARIANT ?= default

export VERILOG_FILES = $(addprefix $(BV_ROOT)/,$(filter-out +%,$(BV_FILES)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(BV_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(BV_FILES))))
export VERILOG_DEFINES = -D BV_ASAP7
export VERILOG_TOP_PARAMS ?= NUM_PORTS 4 NUM_PRIOS 8 NUM_CELLS 16384
export SDC_FILE = $(BV_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
# hold repair keeps a margin for the routed parasitics, which took bv_pwr's
# worst output from the repaired slack to -0.5 ps at BC
export HOLD_SLACK_MARGIN = 20
ifeq ($(DESIGN_NAME),bv_acct)
  # counters, their adders and wide muxes; at 40% the first layout of bv_commit
  # around them still had 6,041 router violations at 80% of the first pass
  export CORE_UTILIZATION = 30
  # hundreds of counter outputs come straight from flops, and at a 20 ps margin
  # the routed parasitics left one of them at -4.1 ps of BC hold
  export HOLD_SLACK_MARGIN = 40
endif
ifneq ($(filter $(DESIGN_NAME),bv_sched_arb bv_sched_top),)
  # outputs straight from flops (the deficits of bv_sched_arb, prdata of
  # bv_sched_top), and at a 20 ps margin the routed parasitics left them at
  # -8.8 ps and -10.5 ps of BC hold
  export HOLD_SLACK_MARGIN = 40
endif
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export NUM_CORES := $(shell nproc)
