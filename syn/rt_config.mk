# the bus controller's settings serve for the macro, corners, supply grid,
# placement hooks and sign-off report; only the design and floorplan differ
RT_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
export SYNTH_NETLIST_FILES ?= $(RT_SYN_DIR)/../build/rt-host/synth/ep_rt.v

include $(RT_SYN_DIR)/config.mk

export DESIGN_NAME = ep_rt
export DESIGN_NICKNAME = ep_rt
export SDC_FILE = $(RT_SYN_DIR)/ep_rt.sdc

export DIE_AREA = 0 0 1160 1140
export CORE_AREA = 20 20 1140 1120
