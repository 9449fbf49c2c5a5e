# OpenROAD flow settings for ASAP7

BSR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BSR_BUILD ?= 200g
BSR_UNIT ?= bsr_top
BSR_SIZE ?=

export DESIGN_NAME = $(BSR_UNIT)
export DESIGN_NICKNAME = bsr_$(BSR_BUILD)_$(patsubst bsr_%,%,$(BSR_UNIT))$(if $(BSR_SIZE),_$(BSR_SIZE))
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(BSR_ROOT)/,$(shell grep -E '\.s?v$$' $(BSR_ROOT)/rtl/bsr_$(BSR_BUILD).f))
export VERILOG_INCLUDE_DIRS = $(BSR_ROOT)/rtl
ifeq ($(BSR_BUILD),400g)
export VERILOG_DEFINES = -D BSR_BUILD_400G
endif
export SDC_FILE = $(BSR_ROOT)/syn/bsr.sdc

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
BSR_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
             fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
             fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(BSR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BSR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement
BSR_SMALL_UNITS = bsr_cmd_merge bsr_timer_code bsr_chk_mux
ifneq ($(filter $(BSR_UNIT),$(BSR_SMALL_UNITS)),)
# Give the smallest units a fixed die, because their port buffers and pins
# need more room than a die sized by their logic.
export DIE_AREA = 0 0 30 30
export CORE_AREA = 2 2 28 28
else ifeq ($(BSR_UNIT),bsr_resp_rx)
# The macros with their halos take 57 % of a 40 % die and leave its rows 9 %
# full, so a denser die only shortens the wires and the clock tree.
export CORE_UTILIZATION = 50
else
export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.60

# Timing repair
# The 50 ps clock uncertainty also applies to hold, so most short register
# paths need a buffer, and the flow's repair stops at its buffer cap. A
# second repair after clock tree synthesis may add more. The margins cover
# the change from the estimated wires of the last repair to routed wires,
# which took up to 20 ps of BC hold in the units with macros.
export HOLD_SLACK_MARGIN = 25
export SETUP_SLACK_MARGIN = 20
export BSR_HOLD_BUFFER_PERCENT = 60
# The encapsulation unit pads about 3,000 input bits for hold by about the
# clock tree latency each, and its second repair ran out of buffers at 60 %
# of the instances with the 25 ps margin.
ifeq ($(BSR_UNIT),bsr_tx_encap)
export BSR_HOLD_BUFFER_PERCENT = 100
endif
# The routed wires of the parser's RAM write paths took 27 ps of BC hold
# from the repair's estimate, so its repair keeps a larger margin.
ifeq ($(BSR_UNIT),bsr_rx_parse)
export HOLD_SLACK_MARGIN = 40
endif
export POST_CTS_TCL = $(BSR_ROOT)/syn/pnr_hold.tcl

# Reports
export POST_FINAL_REPORT_TCL = $(BSR_ROOT)/syn/pnr_figures.tcl
