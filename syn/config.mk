export PLATFORM = asap7

# The unit comes in as DESIGN_NAME and its netlist as SYNTH_NETLIST_FILES.
# lbo_top of the layout build is laid out flat, not with hardened units. The
# flow takes it whole in minutes at the settings below, a flat layout times
# every path between units after extraction, and the macro placer can put each
# RAM beside its users. Hardened units would need budgets on their own pins.
export DESIGN_NAME ?= lbo_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

SYN_DIR := $(dir $(DESIGN_CONFIG))
RTL_DIR := $(abspath $(SYN_DIR)../rtl)

# The build's list names its configuration package and then the shared list
# of units after -F.
BUILD_LIST = $(filter-out +% #%,$(shell cat $(RTL_DIR)/lbo_layout.f))
export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(filter-out -F %.f,$(BUILD_LIST)) \
  $(filter-out +% #%,$(shell cat $(addprefix $(RTL_DIR)/,$(filter %.f,$(BUILD_LIST))))))
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(SYN_DIR)lbo.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM MACROS
MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
# A unit laid out alone brings every inner bus out as pins (some 6,000 on the
# job sequencer), so pins go on two layers each way at one-track spacing.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Hold is repaired on global-route parasitics, and extraction after detailed
# routing came out a few ps worse on flop-to-macro paths, so repair aims 10 ps
# above zero.
export HOLD_SLACK_MARGIN = 10

# Open nets and slack at both corners after extraction, from the final report
export POST_FINAL_REPORT_TCL = $(SYN_DIR)final_checks.tcl
