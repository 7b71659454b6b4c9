# remote terminal tests aimed at mutant rows and coverage points that the
# other modules do not reach

RT_CLOSURE_MODULES := closure
RT_CLOSURE_TARGETS := $(foreach module,$(RT_CLOSURE_MODULES),test-rt-$(module))

RT_TEST_TARGETS += $(RT_CLOSURE_TARGETS)

# the coverage run takes its module list from here
RT_TB_MODULES += $(RT_CLOSURE_MODULES)

.PHONY: $(RT_CLOSURE_TARGETS)

$(foreach module,$(RT_CLOSURE_MODULES),$(eval $(call RT_TB_RULE,$(module))))

