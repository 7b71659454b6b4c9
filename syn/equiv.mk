# equivalence checks of the synthesized and the routed netlist against the RTL

EQUIV_DIR := build/equiv
SYNTH_NETLIST := $(SYNTH_DIR)/ep_bc.v
ROUTED_NETLIST ?=
SYNTH_INPUTS := $(addprefix rtl/,$(shell cat rtl/ep_bc.f)) $(wildcard rtl/common/pkg/*.svh) \
  syn/ep_bc.sdc syn/sram_macro_stub.v

.PHONY: equiv-synth equiv-routed

# a netlist older than its sources, or without stages, is synthesized again
$(SYNTH_NETLIST) $(SYNTH_STAGES)/hints.lec &: $(SYNTH_INPUTS)
	$(MAKE) --no-print-directory synth

equiv-synth: $(SYNTH_NETLIST) $(SYNTH_STAGES)/hints.lec
	rm -rf $(EQUIV_DIR)/synth && mkdir -p $(EQUIV_DIR)/synth/in
	$(EQUIV_REF_CMD) -o $(EQUIV_DIR)/synth/in/ref.v --findings $(EQUIV_DIR)/synth/in/findings.txt \
	  > $(EQUIV_DIR)/synth/ref.log 2>&1 || { tail -20 $(EQUIV_DIR)/synth/ref.log; exit 1; }
	$(EQUIV_RUN) $(EQUIV_DIR)/synth $(SYNTH_NETLIST) $(SYNTH_STAGES) $(NPROC) $(EQUIV_BUDGET_S) $(EQUIV_LIBS)

# the layout flow names its final netlist in ROUTED_NETLIST
equiv-routed: $(SYNTH_STAGES)/hints.lec
	@test -n "$(ROUTED_NETLIST)" || { echo "FAIL: ROUTED_NETLIST is not set"; exit 1; }
	@test -s "$(ROUTED_NETLIST)" || { echo "FAIL: no routed netlist $(ROUTED_NETLIST)"; exit 1; }
	rm -rf $(EQUIV_DIR)/routed && mkdir -p $(EQUIV_DIR)/routed/in
	$(EQUIV_REF_CMD) -o $(EQUIV_DIR)/routed/in/ref.v --findings $(EQUIV_DIR)/routed/in/findings.txt \
	  > $(EQUIV_DIR)/routed/ref.log 2>&1 || { tail -20 $(EQUIV_DIR)/routed/ref.log; exit 1; }
	$(EQUIV_RUN) $(EQUIV_DIR)/routed $(ROUTED_NETLIST) $(SYNTH_STAGES) $(NPROC) $(EQUIV_BUDGET_S) $(EQUIV_LIBS)
