# lockstep comparator: elaboration check and synthesis of ep_lockstep, as for
# the other blocks; it has no RAM macro, so the standard cells alone are read

LS_ELAB_CMD = gatesyn lint --top ep_lockstep --rules chip --no-latches --check-all \
  -I rtl/common/pkg -F rtl/ep_lockstep.f

LS_SYNTH_DIR := build/ls-synth
LS_SYNTH_LIBS := $(IHP_STDCELL)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
LS_SYNTH_LEFS := $(IHP_STDCELL)/lef/sg13g2_tech.lef $(IHP_STDCELL)/lef/sg13g2_stdcell.lef
LS_SYNTH_CMD = SYNTH_TOP=ep_lockstep SYNTH_OUT=$(LS_SYNTH_DIR) SYNTH_THREADS=$(NPROC) \
  SYNTH_LIBS="$(LS_SYNTH_LIBS)" SYNTH_LEFS="$(LS_SYNTH_LEFS)" SYNTH_FIGURES="$(SYNTH_FIGURES)" \
  SYNTH_SDC=syn/ep_lockstep.sdc SYNTH_INCLUDE=rtl/common/pkg SYNTH_FILELIST=rtl/ep_lockstep.f \
  gatesyn tools/synth.tcl

# the synthesis script writes its stages there itself
LS_SYNTH_STAGES = $(LS_SYNTH_DIR)/stages

# layout as for the other blocks, from the lockstep comparator's own config
LS_PNR_DIR := build/ls-pnr/flow
LS_PNR_RESULTS = $(LS_PNR_DIR)/results/ihp-sg13g2/ep_lockstep/base
LS_PNR_CMD = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/ls_config.mk WORK_HOME=$(CURDIR)/$(LS_PNR_DIR) \
  OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(LS_SYNTH_DIR)/ep_lockstep.v \
  -o $(CURDIR)/$(LS_PNR_RESULTS)/1_2_yosys.v -o $(CURDIR)/$(LS_PNR_RESULTS)/1_2_yosys.sdc \
  finish

LS_EQUIV_REF_CMD = gatesyn ref --top ep_lockstep $(addprefix --lib ,$(LS_SYNTH_LIBS)) \
  -I rtl/common/pkg -F rtl/ep_lockstep.f

# gate-level runs with the kit's cell models alone, timing checks off
LS_GATE_SIM_ARGS = -DFUNCTIONAL -nospecify $(IHP_STDCELL)/verilog/sg13g2_stdcell.v \
  $(IHP_STDCELL)/verilog/sg13g2_udp.v
LS_GATE_RESET_CMD = poppy sim -F dv/lockstep/tb/tb_gate_ls.f --top tb_gate_ls_reset \
  --timescale 1ns/1ps $(LS_GATE_SIM_ARGS)
