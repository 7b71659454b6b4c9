# lockstep comparator lint, elaboration and synthesis, included from the repository root

LS_FILES := rtl/ep_lockstep.f
LS_TOP := ep_lockstep
LS_VLT := rtl/lint/ep_lockstep.vlt

LS_LINT_TARGETS := lint-lockstep
LS_ELAB_TARGETS := elab-lockstep

include dv/lockstep/tests.mk
include dv/lockstep/mutants.mk
include dv/lockstep/coverage.mk
include dv/lockstep/signoff.mk
include dv/lockstep/campaign.mk

.PHONY: lint-lockstep lint-lockstep-sim lint-lockstep-synth elab-lockstep synth-lockstep

lint-lockstep: lint-lockstep-sim lint-lockstep-synth

lint-lockstep-sim:
	verilator --lint-only -Wall -Irtl/common/pkg $(LS_VLT) -F $(LS_FILES) --top-module $(LS_TOP)
	slang -Irtl/common/pkg -F $(LS_FILES) --top $(LS_TOP) -Werror=default --quiet

lint-lockstep-synth:
	verilator --lint-only -Wall -DSYNTHESIS -Irtl/common/pkg $(LS_VLT) -F $(LS_FILES) --top-module $(LS_TOP)
	slang -DSYNTHESIS -Irtl/common/pkg -F $(LS_FILES) --top $(LS_TOP) -Werror=default --quiet

elab-lockstep:
	$(LS_ELAB_CMD)

# at 100 MHz at the slow corner, from syn/ep_lockstep.sdc
synth-lockstep:
	mkdir -p $(LS_SYNTH_DIR)
	$(LS_SYNTH_CMD) > $(LS_SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(LS_SYNTH_DIR)/synth.log; exit 1; }
	@grep -e '$(SYNTH_SUMMARY_PATTERN)' $(LS_SYNTH_DIR)/synth.log || { echo "no synthesis summary"; exit 1; }

# make ci: the lockstep comparator's steps and the test modules its summary counts
CI_STEPS += test-ls mutants-ls formal-ls lint-ls elab-ls
CI_TEST_TARGETS += $(LS_TEST_TARGETS)

.PHONY: ci-test-ls ci-mutants-ls ci-formal-ls ci-lint-ls ci-elab-ls

ci-test-ls: ; +@$(TIMED) test ls -- $(CI_TEST) --output-sync=target $(LS_TEST_TARGETS)
ci-mutants-ls: ; +@$(TIMED) mutants ls -- $(CI_MAKE) mutants-lockstep-ci
ci-formal-ls: ; +@$(TIMED) formal ls -- $(CI_MAKE) --output-sync=target $(LS_FORMAL_TARGETS)
ci-lint-ls: ; +@$(TIMED) lint ls -- $(CI_MAKE) $(LS_LINT_TARGETS)
ci-elab-ls: ; +@$(TIMED) elab ls -- $(CI_MAKE) $(LS_ELAB_TARGETS)
