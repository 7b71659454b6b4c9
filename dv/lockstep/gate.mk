# lockstep comparator gate-level runs of the synthesized netlist

LS_GATE_BUILD := build/ls-gate
LS_GATE_FILELIST := dv/lockstep/tb/tb_gate_ls.f
LS_GATE_NETLIST := $(LS_GATE_BUILD)/ep_lockstep.v
LS_GATE_TARGETS := gate-ls-reset gate-ls-smoke

.PHONY: gate-lockstep $(LS_GATE_TARGETS)

# both runs go ahead, and the target fails at the end if either failed
gate-lockstep:
	@status=0; \
	for target in $(LS_GATE_TARGETS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$target || status=1; \
	done; \
	exit $$status

# The testbench top sets Stagger and StateWords on the block, which the
# netlist no longer has, so a copy takes both as parameters and refuses any
# value other than the package defaults it was synthesized with.
$(LS_GATE_NETLIST): $(LS_SYNTH_NETLIST)
	mkdir -p $(LS_GATE_BUILD)
	sed -e '1,/);$$/{' \
	  -e 's/^module ep_lockstep(/module ep_lockstep #(parameter int unsigned Stagger = ep_lockstep_pkg::StaggerDefault, parameter int unsigned StateWords = ep_lockstep_pkg::StateWordsDefault) (/' \
	  -e 's/);$$/);\n  if (Stagger != ep_lockstep_pkg::StaggerDefault || StateWords != ep_lockstep_pkg::StateWordsDefault) begin : gen_netlist_check\n    $$error("the netlist holds the default Stagger and StateWords only");\n  end/' \
	  -e '}' $< > $@
	@test $$(grep -c 'gen_netlist_check' $@) -eq 1 || { echo "FAIL: no parameters added to $@"; exit 1; }

# every control output known from X through reset
gate-ls-reset: $(LS_SYNTH_NETLIST)
	mkdir -p $(LS_GATE_BUILD)/reset
	$(LS_GATE_RESET_CMD) $(LS_SYNTH_NETLIST) > $(LS_GATE_BUILD)/reset/sim.log 2>&1 \
	  || { tail -20 $(LS_GATE_BUILD)/reset/sim.log; exit 1; }
	@grep -e 'reset from X: passed' $(LS_GATE_BUILD)/reset/sim.log || { echo "FAIL: no pass line"; exit 1; }

# the smoke test's random program on the testbench top, with every flop of the block starting from X
gate-ls-smoke: $(LS_GATE_NETLIST)
	$(LS_TB_ENV) COCOTB_TEST_FILTER=program_end_to_end $(LS_TB_RUN) $(LS_GATE_BUILD)/smoke $(LS_TB_TOP) \
	  test_ls_smoke $(LS_TB_SEED) $(LS_GATE_FILELIST) $(abspath $(LS_GATE_NETLIST)) $(LS_TB_PARAMS) \
	  $(LS_GATE_SIM_ARGS) $(GATE_TOP_ARGS)
