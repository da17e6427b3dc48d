# OpenROAD flow configuration for Neckar-VR on ASAP7
export PLATFORM = asap7
export DESIGN_NAME ?= nvr_top
export DESIGN_NICKNAME = nvr_top

export NVR_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(NVR_ROOT)/,$(shell sed -e 's://.*::' -e '/^[[:space:]]*$$/d' $(NVR_ROOT)/rtl/nvr.f))
export SDC_FILE = $(NVR_ROOT)/syn/constraints.sdc

# Build selection, large for make synth, small for make pnr. A unit that lacks
# NUM_PHASES ignores it. nvr_sync has only a width, which nvr_top sets to the
# phase count, so it gets that here.
export NVR_BUILD ?= large
ifeq ($(NVR_BUILD),small)
NVR_RAILS = 1
NVR_PHASES = 4
else
NVR_RAILS = 2
NVR_PHASES = 12
endif
ifeq ($(DESIGN_NAME),nvr_sync)
export VERILOG_TOP_PARAMS = WIDTH $(NVR_PHASES)
else
export VERILOG_TOP_PARAMS = NUM_RAILS $(NVR_RAILS) NUM_PHASES $(NVR_PHASES)
endif
export FLOW_VARIANT = $(NVR_BUILD)_$(DESIGN_NAME)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold is repaired with a margin because the flow repairs it on its own
# parasitic estimate, and the fast corner with extracted parasitics came out a
# few picoseconds short without one.
export HOLD_SLACK_MARGIN ?= 20

# Hold repair after CTS needs many buffers, because the 50 ps uncertainty also
# applies to hold and a flop loaded straight from an input port sees the 83 ps
# minimum input delay against 90 to 170 ps of clock latency. On nvr_sense that
# came to 1937 buffers, about 21% of the cells and just past the resizer's
# default cap of 20%, so the repair stopped with RSZ-0060. The flow has no
# variable for the cap, so a hook raises it after CTS and after global route.
export NVR_MAX_BUFFER_PERCENT ?= 40
export PRE_CTS_TCL = $(NVR_ROOT)/syn/repair_hook.tcl
export PRE_GLOBAL_ROUTE_TCL = $(NVR_ROOT)/syn/repair_hook.tcl

# Floorplan. nvr_sync is 16 cells in the small build, and a core sized from
# the utilization (about 6 um2) has no room for the hold buffers that CTS adds
# in front of its flops, so detailed placement fails. It gets a fixed die.
ifeq ($(DESIGN_NAME),nvr_sync)
export DIE_AREA = 0 0 10.8 10.8
export CORE_AREA = 1.08 1.08 9.72 9.72
else
export CORE_UTILIZATION = 50
endif
export PLACE_DENSITY = 0.60
