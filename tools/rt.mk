# remote terminal: synthesis stages, layout, equivalence and gate-level runs

# the synthesis script writes its stages there itself
RT_SYNTH_STAGES := $(RT_SYNTH_DIR)/stages

# layout as for ep_bc, from the remote terminal's own config
RT_PNR_DIR := build/rt/pnr
RT_PNR_RESULTS = $(RT_PNR_DIR)/results/ihp-sg13g2/ep_rt/base
RT_PNR_CMD = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/rt_config.mk WORK_HOME=$(CURDIR)/$(RT_PNR_DIR) \
  OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(RT_SYNTH_DIR)/ep_rt.v \
  -o $(CURDIR)/$(RT_PNR_RESULTS)/1_2_yosys.v -o $(CURDIR)/$(RT_PNR_RESULTS)/1_2_yosys.sdc \
  finish

RT_EQUIV_REF_CMD = gatesyn ref --top ep_rt $(addprefix --lib ,$(EQUIV_LIBS)) \
  --blackbox $(SRAM_MACRO) -I rtl/common/pkg syn/sram_macro_stub.v -F rtl/ep_rt.f

RT_GATE_RESET_CMD = poppy sim -F dv/rt/tb/tb_gate_rt.f --top tb_gate_rt_reset --timescale 1ns/1ps \
  $(GATE_SIM_ARGS)
