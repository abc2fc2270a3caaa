# OpenROAD flow settings for kl_top on ASAP7 at the reduced layout build
# (LANES 8, EDGES 2048, MSG_W 4). Call the flow's Makefile with
# DESIGN_CONFIG pointing here and SYNTH_NETLIST_FILES naming the netlist.

KL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
KL_RTL := $(KL_ROOT)/rtl

export PLATFORM = asap7
export DESIGN_NAME = kl_top
export DESIGN_NICKNAME = kl_top_l8

# sources, taken from the synthesizable file list
export VERILOG_FILES := $(addprefix $(KL_RTL)/,$(filter-out +incdir+% -% //%,$(shell cat $(KL_RTL)/files.f)))
export VERILOG_INCLUDE_DIRS = $(KL_RTL) $(KL_RTL)/common
export VERILOG_TOP_PARAMS = LANES 8 EDGES 2048 MSG_W 4
export SDC_FILE = $(KL_ROOT)/syn/kl_top.sdc

# SRAM macros that the RAM wrappers can pick
KL_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(KL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# The read fetch buffers are register files with every pin on one edge, and
# at a 2 um halo the placer set two of them 4.9 um apart with their pin edges
# facing, where the router could not clear its last spacing faults. A 5 um
# halo keeps every channel between macros at least 10 um wide.
export MACRO_PLACE_HALO = 5 5

# Repairs keep 20 ps of hold slack and a tenth of the slew and load limits in
# hand. The flow's own hold repair sees both corners, but it leaves BC at
# exactly the margin on global route estimates, puts in hold buffers after its
# last slew repair, and repairs nothing after detailed routing, where BC had
# fallen below zero. The hooks run the hold repair again with each corner in
# turn as the scene of commands, after the clock tree and after global
# routing, and repair slews after it. After detailed routing they extract the
# wires, and where hold or a limit is missed at any corner they repair once
# more and route the changes. The route stage drops HOLD_SLACK_MARGIN, so the
# hooks read a copy.
export HOLD_SLACK_MARGIN = 20
export SLEW_MARGIN = 10
export CAP_MARGIN = 10
export KL_HOLD_MARGIN = $(HOLD_SLACK_MARGIN)
export POST_CTS_TCL = $(KL_ROOT)/syn/cts_hold.tcl
export POST_GLOBAL_ROUTE_TCL = $(KL_ROOT)/syn/grt_hold.tcl
export POST_DETAIL_ROUTE_TCL = $(KL_ROOT)/syn/route_hold.tcl

# figures for the release check, written after the final extraction
export POST_FINAL_REPORT_TCL = $(KL_ROOT)/syn/layout_report.tcl
