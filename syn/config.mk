# OpenROAD flow configuration for the large build on ASAP7
export PLATFORM = asap7
export DESIGN_NAME = nvr_top
export DESIGN_NICKNAME = nvr_top

export NVR_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(NVR_ROOT)/,$(shell sed -e 's://.*::' -e '/^[[:space:]]*$$/d' $(NVR_ROOT)/rtl/nvr.f))
export SDC_FILE = $(NVR_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
