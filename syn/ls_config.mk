# the bus controller's settings serve for the corners, placement hooks,
# timing repair, fill and sign-off report; the block has no RAM macro, so
# the macro, its placement and its supply grid are dropped
LS_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
export SYNTH_NETLIST_FILES ?= $(LS_SYN_DIR)/../build/ls-synth/ep_lockstep.v

include $(LS_SYN_DIR)/config.mk

export DESIGN_NAME = ep_lockstep
export DESIGN_NICKNAME = ep_lockstep
export SDC_FILE = $(LS_SYN_DIR)/ep_lockstep.sdc

# no macro
export ADDITIONAL_LEFS =
export ADDITIONAL_GDS =
export ADDITIONAL_SLOW_LIBS =
export ADDITIONAL_TYP_LIBS =
export ADDITIONAL_FAST_LIBS =
export MACRO_PLACEMENT_TCL =
export PDN_TCL = $(PLATFORM_DIR)/pdn.tcl
export PLACE_PINS_ARGS =

# floorplan
export DIE_AREA = 0 0 1340 1340
export CORE_AREA = 20 20 1320 1320
