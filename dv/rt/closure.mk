# remote terminal tests aimed at mutant rows and coverage points that the
# other modules do not reach

RT_CLOSURE_MODULES := closure
RT_CLOSURE_TARGETS := $(foreach module,$(RT_CLOSURE_MODULES),test-rt-$(module))

RT_TEST_TARGETS += $(RT_CLOSURE_TARGETS)

# the coverage run takes its module list from here
RT_TB_MODULES += $(RT_CLOSURE_MODULES)

.PHONY: $(RT_CLOSURE_TARGETS) test-rt-closure-open

$(foreach module,$(RT_CLOSURE_MODULES),$(eval $(call RT_TB_RULE,$(module))))

# the open cases, which fail on the block and stay out of CI
test-rt-closure-open:
	PYTHONPATH=$(RT_TB_PATH) RT_CLOSURE_OPEN=1 COCOTB_TEST_FILTER=seven_ends_under_log_restarts $(RT_TB_RUN) \
	  $(RT_TB_BUILD)/closure_open $(RT_TB_TOP) test_rt_closure $(RT_TB_SEED) $(RT_TB_FILELIST) $(RT_TB_SIM_ARGS)
