# gate-level runs of the synthesized netlist, included from the repository root

GATE_BUILD := build/gate
GATE_NETLIST := $(SYNTH_DIR)/ep_bc.v
GATE_TARGETS := gate-reset gate-bc-rt

.PHONY: gate $(GATE_TARGETS)

# both runs go ahead, and the target fails at the end if either failed
gate:
	@status=0; \
	for target in $(GATE_TARGETS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$target || status=1; \
	done; \
	exit $$status

# one BC-RT message end to end, with every flop starting from X
gate-bc-rt: $(GATE_NETLIST)
	COCOTB_TEST_FILTER=bc_rt_one_message_on_bus_a $(TOP_RUN) $(GATE_BUILD)/bc_rt $(TOP_LEVEL) test_bc_rt $(TOP_SEED) dv/tb/tb_gate.f \
	  $(abspath $(GATE_NETLIST)) $(GATE_SIM_ARGS) $(GATE_TOP_ARGS)

# every control output known from X through reset
gate-reset: $(GATE_NETLIST)
	mkdir -p $(GATE_BUILD)/reset
	$(GATE_RESET_CMD) $(GATE_NETLIST) > $(GATE_BUILD)/reset/sim.log 2>&1 || { tail -20 $(GATE_BUILD)/reset/sim.log; exit 1; }
	@grep -e 'reset from X: passed' $(GATE_BUILD)/reset/sim.log || { echo "FAIL: no pass line"; exit 1; }
