# lockstep comparator layout and equivalence checks, included from dv/lockstep/signoff.mk

LS_SYNTH_NETLIST = $(LS_SYNTH_DIR)/ep_lockstep.v
LS_ROUTED_NETLIST = $(LS_PNR_RESULTS)/6_final.v
LS_EQUIV_DIR := build/ls-equiv
LS_SYNTH_INPUTS := $(addprefix rtl/,$(shell cat $(LS_FILES))) $(wildcard rtl/common/pkg/*.svh) \
  syn/ep_lockstep.sdc

.PHONY: pnr-lockstep equiv-synth-lockstep equiv-routed-lockstep

$(LS_SYNTH_NETLIST) $(LS_SYNTH_STAGES)/hints.lec &: $(LS_SYNTH_INPUTS)
	$(MAKE) --no-print-directory synth-lockstep

# the whole block from syn/ls_config.mk and syn/ep_lockstep.sdc; each run starts afresh
pnr-lockstep: synth-lockstep
	rm -rf $(LS_PNR_DIR)
	mkdir -p $(LS_PNR_RESULTS)
	cp $(LS_SYNTH_NETLIST) $(LS_PNR_RESULTS)/1_2_yosys.v
	cp syn/ep_lockstep.sdc $(LS_PNR_RESULTS)/1_2_yosys.sdc
	$(LS_PNR_CMD) > $(LS_PNR_DIR)/flow.log 2>&1 || { tail -30 $(LS_PNR_DIR)/flow.log; exit 1; }
	python3 syn/pnr_report.py $(LS_PNR_DIR) ep_lockstep
	$(MAKE) --no-print-directory equiv-routed-lockstep

equiv-synth-lockstep: $(LS_SYNTH_NETLIST) $(LS_SYNTH_STAGES)/hints.lec
	$(call EQUIV_PROOF,$(LS_EQUIV_DIR)/synth,$(LS_SYNTH_NETLIST),ep_lockstep,$(LS_EQUIV_REF_CMD),$(LS_SYNTH_STAGES))

equiv-routed-lockstep: $(LS_SYNTH_STAGES)/hints.lec
	@test -s "$(LS_ROUTED_NETLIST)" || { echo "FAIL: no routed netlist $(LS_ROUTED_NETLIST)"; exit 1; }
	$(call EQUIV_PROOF,$(LS_EQUIV_DIR)/routed,$(LS_ROUTED_NETLIST),ep_lockstep,$(LS_EQUIV_REF_CMD),$(LS_SYNTH_STAGES))
