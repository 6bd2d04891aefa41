# BUILD
# SDL_BLOCK names one unit to be taken alone for layout, with its default parameters, which
# are those of the large build. Without it the whole build top is taken.
SDL_BUILD ?= large
SDL_BLOCK ?=
SDL_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
ifeq ($(SDL_BLOCK),)
export DESIGN_NAME = sdl_codec_$(SDL_BUILD)
else
export DESIGN_NAME = $(SDL_BLOCK)
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)

# REDUCED BLOCKS
# sdl_vcb has about 85,000 cells with eight VCs, past the 40,000 that one layout takes
# whole. It is laid out with one VC and the large build's buffer sizes.
ifeq ($(SDL_BLOCK),sdl_vcb)
export VERILOG_TOP_PARAMS = CFG '{num_lanes:4,dp_words:2,num_vcs:1,retry_words:1024,rx_vc_words:512,tx_vc_words:256,seq_w:7,d_window:63,desc_entries:64,b_window:4}
endif

# SOURCES
export VERILOG_FILES = $(addprefix $(SDL_ROOT)/rtl/,$(filter %.sv,$(shell cat $(SDL_ROOT)/rtl/sdl.f)))
export VERILOG_INCLUDE_DIRS = $(SDL_ROOT)/rtl
export SDC_FILE = $(SDL_ROOT)/syn/constraint.sdc

# SYNTHESIS
# Without abc in the generic pass, adders keep the flow's own fast structures.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# MEMORY MACROS
# Every one-port and register file macro of the platform is offered. The RAM wrappers pick
# from them, and a macro that is not instantiated costs nothing.
SDL_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_128x64 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_64x256 fakeram7_256x256 \
             fakeram7_2048x39 fakeram_32x46 fakeram_64x20 fakeram_64x22 \
             fakeram_256x64 fakeram_256x128 fakeram_512x8 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(SDL_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SDL_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# POWER GRID
export PDN_TCL = $(SDL_ROOT)/syn/pdn.tcl

# TIMING REPAIR
# Raises the buffer cap of hold repair after clock tree synthesis and after global routing.
export PRE_CTS_TCL = $(SDL_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SDL_ROOT)/syn/repair.tcl

# Hold is repaired to 20 ps in sdl_rtx. Repaired to zero, the write data of its retry RAM
# macros ended at -1.9 ps at the fast corner after detailed routing.
ifeq ($(SDL_BLOCK),sdl_rtx)
export HOLD_SLACK_MARGIN = 20
endif

# Hold is repaired to 30 ps in the other blocks, whose fast-corner clock trees are below
# the 150 ps minimum arrival of their outputs to other units. Repaired to zero, such outputs
# ended at -15.6 ps (sdl_lane), -9.7 ps (sdl_rrx) and -6.7 ps (sdl_mgmt) at the fast corner
# after detailed routing.
ifneq ($(SDL_BLOCK),sdl_rtx)
export HOLD_SLACK_MARGIN = 30
endif

# In sdl_vcb the broadcast request registers take the broadcast port's data with the 50 ps
# minimum of a codec port and bc_take from sdl_rtx, whose maximum arrival leaves about
# 120 ps. Hold repair at the fast corner also put buffers on the shared D pins, and bc_take
# then missed setup at the slow corner by 29.9 ps after routing. Hold repair keeps 60 ps of
# setup slack on every pin it touches.
ifeq ($(SDL_BLOCK),sdl_vcb)
export SETUP_SLACK_MARGIN = 60
endif
