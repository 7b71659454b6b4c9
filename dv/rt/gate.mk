# remote terminal gate-level runs of the synthesized netlist

RT_GATE_BUILD := build/rt/gate
RT_GATE_FILELIST := dv/rt/tb/tb_gate_rt.f
RT_GATE_TARGETS := gate-rt-reset gate-rt-message

.PHONY: gate-rt $(RT_GATE_TARGETS)

# both runs go ahead, and the target fails at the end if either failed
gate-rt:
	@status=0; \
	for target in $(RT_GATE_TARGETS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$target || status=1; \
	done; \
	exit $$status

# every control output known from X through reset
gate-rt-reset: $(RT_SYNTH_NETLIST)
	mkdir -p $(RT_GATE_BUILD)/reset
	$(RT_GATE_RESET_CMD) $(RT_SYNTH_NETLIST) > $(RT_GATE_BUILD)/reset/sim.log 2>&1 \
	  || { tail -20 $(RT_GATE_BUILD)/reset/sim.log; exit 1; }
	@grep -e 'reset from X: passed' $(RT_GATE_BUILD)/reset/sim.log || { echo "FAIL: no pass line"; exit 1; }

# a receive and a transmit message against the model, with every flop starting from X
gate-rt-message: $(RT_SYNTH_NETLIST)
	PYTHONPATH=$(RT_TB_PATH) $(RT_TB_RUN) $(RT_GATE_BUILD)/message $(RT_TB_TOP) test_rt_gate $(RT_TB_SEED) \
	  $(RT_GATE_FILELIST) $(abspath $(RT_SYNTH_NETLIST)) $(GATE_SIM_ARGS) $(GATE_TOP_ARGS)
