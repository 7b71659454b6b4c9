# tool commands; everything that names a tool stays in this folder

PDK_ROOT ?= /opt/pdk
IHP_STDCELL := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
IHP_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACRO := RM_IHPSG13_1P_2048x64_c2_bm_bist

SIM_RUN := tools/cocotb-run.sh

# cocotb's libraries for poppy, looked up once a make call rather than once a run
ifndef COCOTB_POPPY_VPI
export COCOTB_POPPY_LIBPYTHON := $(shell python3 -m cocotb_tools.config --libpython 2>/dev/null)
export COCOTB_POPPY_ENTRY := $(shell python3 -m cocotb_tools.config --pygpi-entry-point 2>/dev/null)
export COCOTB_POPPY_VPI := $(shell cocotb-config --lib-name-path vpi icarus 2>/dev/null)
endif

# poppy starts every flop of the design from a random two-state value with this
SIM_RANDOM_INIT_ARGS = --two-state=random:$(SEED) --two-state-module ep_bc
# the same random start for the lockstep comparator's top-level runs
LS_SIM_RANDOM_INIT_ARGS = --two-state=random:$(if $(SEED),$(SEED),1) --two-state-module ep_lockstep

ELAB_CMD = gatesyn lint --top ep_bc --rules chip --no-latches --check-all \
  --ours syn/sram_macro_stub.v --empty-blackboxes \
  -I rtl/common/pkg -F rtl/ep_bc.f

SYNTH_DIR := build/synth
SYNTH_LIBS := $(IHP_STDCELL)/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(IHP_SRAM)/lib/$(SRAM_MACRO)_slow_1p08V_125C.lib
SYNTH_LEFS := $(IHP_STDCELL)/lef/sg13g2_tech.lef $(IHP_STDCELL)/lef/sg13g2_stdcell.lef \
  $(IHP_SRAM)/lef/$(SRAM_MACRO).lef
# the bus controller is built for nine tenths of the period, which leaves
# about 1.5 ns of the clock to the wires of a larger die
SYNTH_FIGURES := aim 0.9
SYNTH_CMD = SYNTH_TOP=ep_bc SYNTH_OUT=$(SYNTH_DIR) SYNTH_THREADS=$(NPROC) SYNTH_LIBS="$(SYNTH_LIBS)" \
  SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_FIGURES="$(SYNTH_FIGURES)" SYNTH_SDC=syn/ep_bc.sdc \
  SYNTH_INCLUDE=rtl/common/pkg SYNTH_BLACKBOX=$(SRAM_MACRO) SYNTH_EXTRA_FILES=syn/sram_macro_stub.v \
  SYNTH_FILELIST=rtl/ep_bc.f gatesyn tools/synth.tcl
# the synthesis summary lines: cell count and slack, and the latest paths
SYNTH_SUMMARY_PATTERN := FLOW-040\|^latest path

# layout: the stock OpenROAD flow with laypnr in place of openroad; the flow's
# own synthesis is skipped (-o), and the project's netlist and SDC are taken
FLOW_HOME ?= /opt/orfs/flow
PNR_DIR := build/pnr
PNR_CORES ?= 5
PNR_RESULTS = $(PNR_DIR)/results/ihp-sg13g2/ep_bc/base
PNR_CMD = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(PNR_DIR) \
  OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(SYNTH_DIR)/ep_bc.v \
  -o $(CURDIR)/$(PNR_RESULTS)/1_2_yosys.v -o $(CURDIR)/$(PNR_RESULTS)/1_2_yosys.sdc \
  finish

# synthesis also writes its inner stages, which guide the equivalence check
SYNTH_STAGES := $(SYNTH_DIR)/stages

# equivalence of a netlist with the RTL, the RAM macro compared at its pins
EQUIV_LIBS := $(IHP_STDCELL)/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(IHP_SRAM)/lib/$(SRAM_MACRO)_slow_1p08V_125C.lib
EQUIV_REF_CMD = gatesyn ref --top ep_bc $(addprefix --lib ,$(EQUIV_LIBS)) \
  --blackbox $(SRAM_MACRO) -I rtl/common/pkg syn/sram_macro_stub.v -F rtl/ep_bc.f
EQUIV_RUN := tools/equiv-run.sh
EQUIV_BUDGET_S := 1800

# gate-level simulation: the kit's cell and RAM models, timing checks off
GATE_MODELS := $(IHP_STDCELL)/verilog/sg13g2_stdcell.v $(IHP_STDCELL)/verilog/sg13g2_udp.v \
  $(IHP_SRAM)/verilog/$(SRAM_MACRO).v $(IHP_SRAM)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v
GATE_SIM_ARGS = -DFUNCTIONAL -nospecify $(GATE_MODELS)
# the cocotb runs take two threads, because the simulator runs a netlist far
# slower once cocotb is loaded
GATE_TOP_ARGS := --threads 2
# four-state from X, no random start
GATE_RESET_CMD = poppy sim -F dv/tb/tb_gate.f --top tb_gate_reset --timescale 1ns/1ps $(GATE_SIM_ARGS)

# remote terminal: elaboration checks and synthesis of ep_rt, as for ep_bc
RT_ELAB_CMD = gatesyn lint --top ep_rt --rules chip --no-latches --check-all \
  --ours syn/sram_macro_stub.v --empty-blackboxes \
  -I rtl/common/pkg -F rtl/ep_rt.f

RT_SYNTH_DIR := build/rt-host/synth
# the remote terminal is built from the same script and for the same aim
RT_SYNTH_CMD = SYNTH_TOP=ep_rt SYNTH_OUT=$(RT_SYNTH_DIR) SYNTH_THREADS=$(NPROC) SYNTH_LIBS="$(SYNTH_LIBS)" \
  SYNTH_LEFS="$(SYNTH_LEFS)" SYNTH_FIGURES="$(SYNTH_FIGURES)" SYNTH_SDC=syn/ep_rt.sdc \
  SYNTH_INCLUDE=rtl/common/pkg SYNTH_BLACKBOX=$(SRAM_MACRO) SYNTH_EXTRA_FILES=syn/sram_macro_stub.v \
  SYNTH_FILELIST=rtl/ep_rt.f gatesyn tools/synth.tcl

# one unit as its own top, for an equivalence check of that unit alone; the
# caller sets UNIT_TOP, UNIT_FILES, UNIT_INCLUDE and UNIT_DIR
UNIT_LIB := $(IHP_STDCELL)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
UNIT_SYNTH_CMD = gatesyn --top $(UNIT_TOP) --lib $(UNIT_LIB) \
  --lef $(IHP_STDCELL)/lef/sg13g2_tech.lef --lef $(IHP_STDCELL)/lef/sg13g2_stdcell.lef \
  --sdc syn/ep_bc.sdc --same-polarity --threads $(NPROC) --stages $(UNIT_DIR)/stages \
  -I $(UNIT_INCLUDE) -o $(UNIT_DIR)/$(UNIT_TOP).v $(UNIT_FILES)
UNIT_REF_CMD = gatesyn ref --top $(UNIT_TOP) --lib $(UNIT_LIB) -I $(UNIT_INCLUDE) $(UNIT_FILES)
include tools/rt.mk
include tools/lockstep.mk

# where the equivalence reference command writes the reference and its findings, in folder $(1)
EQUIV_REF_OUT = -o $(1)/ref.v --findings $(1)/findings.txt

# the five worst paths of the synthesized remote terminal and of each of its
# own units (start, end, slack), read from the netlist of make synth-rt
RT_PATHS_CMD = PDK_ROOT=$(PDK_ROOT) gatesyn tools/rt-paths.tcl $(RT_SYNTH_DIR)/ep_rt.v syn/ep_rt.sdc

.PHONY: synth-rt-paths

synth-rt-paths:
	@test -f $(RT_SYNTH_DIR)/ep_rt.v || { echo "no netlist: run make synth-rt first"; exit 1; }
	@$(RT_PATHS_CMD) > $(RT_SYNTH_DIR)/paths.txt 2>&1 || { cat $(RT_SYNTH_DIR)/paths.txt; exit 1; }
	@test $$(grep -c '^Endpoint' $(RT_SYNTH_DIR)/paths.txt) -eq 25 || { cat $(RT_SYNTH_DIR)/paths.txt; echo "path report incomplete"; exit 1; }
	@grep -e '^worst' -e '^Endpoint' $(RT_SYNTH_DIR)/paths.txt

