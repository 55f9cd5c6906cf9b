COMMIT_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = bv_commit
export DESIGN_NICKNAME = bv_commit

export VERILOG_FILES = $(addprefix $(COMMIT_ROOT)/,$(filter-out +incdir+%,$(shell cat $(COMMIT_ROOT)/rtl/commit.f)))
export VERILOG_INCLUDE_DIRS = $(COMMIT_ROOT)/rtl/include
export VERILOG_DEFINES = -D BV_ASAP7
export SDC_FILE = $(COMMIT_ROOT)/syn/commit/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export NUM_CORES ?= $(shell nproc)
