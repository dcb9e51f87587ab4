# one unit of the layout build per run, named by its module without the prefix
TSN_UNIT ?= safety
TSN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
TSN_PLATFORM := $(FLOW_HOME)/platforms/asap7

export PLATFORM = asap7
export DESIGN_NAME = tsn_$(TSN_UNIT)
export DESIGN_NICKNAME = $(TSN_UNIT)

# sources of the full build, elaborated at the layout configuration
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(TSN_ROOT)/,$(filter %.sv,$(shell cat $(TSN_ROOT)/rtl/full.f)))
export VERILOG_INCLUDE_DIRS = $(TSN_ROOT)/rtl/common
export VERILOG_DEFINES = -D TSN_CFG_LAYOUT
export SYNTH_SLANG_ARGS = -y $(TSN_ROOT)/rtl/macros
export SYNTH_ARGS = -noabc
export SDC_FILE = $(TSN_ROOT)/pnr/constraint.sdc

# The 10G receive FIFO holds 16 x 265 bits in flip-flops, because the macros have one clock, and
# the host receive adapter stages 4 frame entries of 1,132 bits in flip-flops, so the limit is
# raised to the larger of the two arrays.
export SYNTH_MEMORY_MAX_BITS = 4528

# Adders are left to the Kogge-Stone map of the synthesis step, as in make synth.
export ADDER_MAP_FILE =

# macros the RAM wrappers can place
TSN_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram_512x8 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(TSN_MACROS),$(TSN_PLATFORM)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TSN_MACROS),$(TSN_PLATFORM)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The fakeregfile pins sit on M4 every 96 nm along one long edge (about 290 pins on a
# fakeregfile_64x64), so the macros keep the platform halo of 10 um to leave the router room
# to fan the pins out.
export MACRO_PLACE_HALO = 10 10

# slow corner for optimization, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan, sized for the halo and the hold buffers of the port paths
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.55

# The register unit has 5,035 ports, which need a die perimeter of 484 um at the pin pitch of
# the I/O placer, so its die is sized by the ports and not by the cells.
ifeq ($(TSN_UNIT),csr)
export CORE_UTILIZATION = 20
endif

# The host receive adapter fans its 256-bit stream and 4 x 1,132-bit staging into a die of about
# 134 um at 30%, where global route overflows on every layer (1,630 edges), so it gets the area
# of the register unit.
ifeq ($(TSN_UNIT),host_rx)
export CORE_UTILIZATION = 20
endif
