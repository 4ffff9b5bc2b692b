# OpenROAD flow settings for olive_bsp on sky130hd at 40 MHz, slow and fast corners.
export PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
export DESIGN_NAME = olive_bsp_top
export DESIGN_NICKNAME = olive_bsp
export PLATFORM = sky130hd

export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell cat $(PROJECT_ROOT)/rtl/olive_bsp/olive_bsp.f))
export SDC_FILE = $(PROJECT_ROOT)/constraints/olive_bsp.sdc

# slang reads SystemVerilog packages and structs; the flow's slang call already defines
# SYNTHESIS and ignores assertions
export SYNTH_HDL_FRONTEND = slang
# without -noabc adders map to slow ripple chains on sky130hd
export SYNTH_ARGS = -noabc

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.55
export HOLD_SLACK_MARGIN = 0.15

export SKY130_LIB_DIR = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
export CORNERS = slow fast
export SLOW_LIB_FILES = $(SKY130_LIB_DIR)/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(SKY130_LIB_DIR)/sky130_fd_sc_hd__ff_n40C_1v95.lib
