# OpenROAD flow configuration of the DPC on ASAP7, on the regulator's flow settings
export DESIGN_NAME ?= nvr_dpc_top
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export DESIGN_NICKNAME = nvr_dpc_top
export VERILOG_FILES = $(addprefix $(NVR_ROOT)/,$(shell sed -e 's://.*::' -e '/^[[:space:]]*$$/d' $(NVR_ROOT)/rtl/nvr_dpc.f))
export SDC_FILE = $(NVR_ROOT)/syn/dpc_constraints.sdc

ifeq ($(NVR_BUILD),small)
export VERILOG_TOP_PARAMS = NUM_DOMAINS 1 SENSORS_PER_DOMAIN 2 NUM_EVENTS 8 NUM_RAILS 1
else
export VERILOG_TOP_PARAMS = NUM_DOMAINS 4 SENSORS_PER_DOMAIN 4 NUM_EVENTS 8 NUM_RAILS 2
endif

# The clock-gate wrapper maps to the platform's integrated clock gate
export VERILOG_DEFINES = -D NVR_ASAP7_ICG
