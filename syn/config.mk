export PLATFORM        = asap7
export DESIGN_NAME     = kc_alpm
export DESIGN_NICKNAME = kc_alpm

ifndef KC_ROOT
KC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif

export VERILOG_FILES = $(addprefix $(KC_ROOT)/,$(shell cat $(KC_ROOT)/rtl/kc_alpm.f))
export SDC_FILE      = $(KC_ROOT)/syn/kc_alpm.sdc

# synthesis
# KC_ASAP7_MACROS maps the ram wrappers onto the macros below. SYNTHESIS cannot select them, because
# read_slang defines it for every read, make elab included, which has no macro views.
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES    = -D KC_ASAP7_MACROS
export SYNTH_ARGS         = -noabc

# Modules above the platform's keep size are mapped one at a time. The flow's ABC script computes
# structural choices five times over, and on a flat netlist of thousands of wide equality compares
# (ACL lanes, overflow array) that step did not finish in an hour.
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE    :=

# Every RAM over 4,096 bits is a wrapper macro. The flop arrays below are larger and stay in flops.
# The first five are read whole in one cycle, the settle lanes are a four-row staging buffer, and the
# host queue words are one bit wider than the widest register file. The limit is set to the largest.
#   acl overflow values and masks    256 x 320 = 81,920 bits each
#   alpm l1 pivot keys and pointers  512 x 76, 512 x 57 (twice)
#   acl bank masks                   32 x 320
#   stash keys                       64 x 144
#   acl overflow actions             256 x 24
#   acl settle lane buffer           4 x 1,520
#   host command and receipt queues  64 x 65
export SYNTH_MEMORY_MAX_BITS = 81920

# every macro shape the ram wrappers can pick
KC_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39 \
            fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach m,$(KC_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(KC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# layout
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# make pnr sets KC_LAYOUT_SIZES for the children that are laid out at reduced table sizes
ifeq ($(KC_LAYOUT_SIZES),1)
export VERILOG_DEFINES += -D KC_LAYOUT_SIZES
endif

# floorplan and placement
export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.60
export KC_MIN_CORE_AREA   = 400
export KC_PORT_PITCH      = 0.08

# Pins go on two layers on every edge, about 18 per um at the placer's closest spacing, because a unit laid out
# alone has every bus as ports and the router's memory grows with the core that more edge would need.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PRE_FLOORPLAN_TCL  = $(KC_ROOT)/syn/pnr_floorplan.tcl

# Hold is repaired with a margin, because the repair after global routing sees estimated wires and the
# sign-off sees the extracted ones. Repair takes the worst hold slack over both corners.
export HOLD_SLACK_MARGIN = 20
