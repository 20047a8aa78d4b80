# One ORFS configuration for every unit and for the whole block; UNIT selects the top module
export PLATFORM = asap7
export DESIGN_NICKNAME = arl
export DESIGN_NAME = $(UNIT)
export ARL_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(shell sed -e 's|^|$(ARL_ROOT)/|' $(ARL_ROOT)/rtl/arl_top.f)
export SDC_FILE = $(ARL_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
