# One ORFS configuration for every unit and for the whole block; UNIT selects the top module
export PLATFORM = asap7
export DESIGN_NICKNAME = arl
export DESIGN_NAME = $(UNIT)
export ARL_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(shell sed -e 's|^|$(ARL_ROOT)/|' $(ARL_ROOT)/rtl/arl_top.f)
export SDC_FILE = $(ARL_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
# The RAM wrappers build arrays over 4,096 bits from these macros, which synthesis keeps as
# black boxes from their liberty views
export VERILOG_DEFINES = -D ARL_ASAP7_MACROS
ARL_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(ARL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ARL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export SYNTH_ARGS = -noabc
# The result FIFO keeps its 79 by 79 bits in flops, above the flow's 4,096-bit default for
# inferred arrays
export SYNTH_MEMORY_MAX_BITS = 8192
export ADDER_MAP_FILE =
export CORNER = WC
export CORNERS = WC BC
# The corners of the placement steps read the macros' liberty views as well, so that the macro
# pins have timing arcs after synthesis
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
