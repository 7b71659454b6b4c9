# remote terminal layout and equivalence checks, included from dv/rt/rt.mk

RT_SYNTH_NETLIST := $(RT_SYNTH_DIR)/ep_rt.v
RT_ROUTED_NETLIST = $(RT_PNR_RESULTS)/6_final.v
RT_EQUIV_DIR := build/rt/equiv
RT_SYNTH_INPUTS := $(addprefix rtl/,$(shell cat $(RT_FILES))) $(wildcard rtl/common/pkg/*.svh) \
  syn/ep_rt.sdc $(SRAM_STUB)

.PHONY: pnr-rt equiv-synth-rt equiv-routed-rt

$(RT_SYNTH_NETLIST) $(RT_SYNTH_STAGES)/hints.lec &: $(RT_SYNTH_INPUTS)
	$(MAKE) --no-print-directory synth-rt

# layout of the whole block from syn/rt_config.mk and syn/ep_rt.sdc; each run starts afresh
pnr-rt: synth-rt
	rm -rf $(RT_PNR_DIR)
	mkdir -p $(RT_PNR_RESULTS)
	cp $(RT_SYNTH_NETLIST) $(RT_PNR_RESULTS)/1_2_yosys.v
	cp syn/ep_rt.sdc $(RT_PNR_RESULTS)/1_2_yosys.sdc
	$(RT_PNR_CMD) > $(RT_PNR_DIR)/flow.log 2>&1 || { tail -30 $(RT_PNR_DIR)/flow.log; exit 1; }
	python3 syn/pnr_report.py $(RT_PNR_DIR) ep_rt
	$(MAKE) --no-print-directory equiv-routed-rt

equiv-synth-rt: $(RT_SYNTH_NETLIST) $(RT_SYNTH_STAGES)/hints.lec
	$(call EQUIV_PROOF,$(RT_EQUIV_DIR)/synth,$(RT_SYNTH_NETLIST),ep_rt,$(RT_EQUIV_REF_CMD),$(RT_SYNTH_STAGES))

equiv-routed-rt: $(RT_SYNTH_STAGES)/hints.lec
	@test -s "$(RT_ROUTED_NETLIST)" || { echo "FAIL: no routed netlist $(RT_ROUTED_NETLIST)"; exit 1; }
	$(call EQUIV_PROOF,$(RT_EQUIV_DIR)/routed,$(RT_ROUTED_NETLIST),ep_rt,$(RT_EQUIV_REF_CMD),$(RT_SYNTH_STAGES))
