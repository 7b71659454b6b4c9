SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export DESIGN_NAME = ep_bc
export DESIGN_NICKNAME = ep_bc
export PLATFORM = ihp-sg13g2

# gate-level netlist from the project's synthesis, given by the caller
export SYNTH_NETLIST_FILES ?= $(SYN_DIR)/../build/synth/ep_bc.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_DIR)/ep_bc.sdc

# message RAM macro
PDK_ROOT ?= /opt/pdk
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_CELL = RM_IHPSG13_1P_2048x64_c2_bm_bist
export ADDITIONAL_LEFS = $(SRAM_DIR)/lef/$(SRAM_CELL).lef
export ADDITIONAL_GDS = $(SRAM_DIR)/gds/$(SRAM_CELL).gds
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM_CELL)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_DIR)/lib/$(SRAM_CELL)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM_CELL)_fast_1p32V_m55C.lib

# sign-off corners
export CORNERS = slow fast

# floorplan
export DIE_AREA = 0 0 1280 1220
export CORE_AREA = 20 20 1260 1200
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(SYN_DIR)/pdn.tcl

# no pins on the top edge, where the macro meets the core boundary
export PLACE_PINS_ARGS = -exclude top:*

# placement
export PLACE_DENSITY = 0.60
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/skip_reset_checks.tcl
export PRE_GLOBAL_PLACE_TCL = $(SYN_DIR)/skip_reset_checks.tcl
export PRE_CTS_TCL = $(SYN_DIR)/time_reset_checks.tcl

# timing repair
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100

# filler and decoupling cells
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2 sg13g2_decap_4 sg13g2_decap_8

# sign-off figures per corner
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff_report.tcl
