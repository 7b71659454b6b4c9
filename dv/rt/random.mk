# remote terminal constrained-random regression: a few fixed seeds in CI, and
# a soak of many seeds outside it (make rt-soak SOAK_SEEDS=N SOAK_JOBS=2)

RT_RANDOM_SEEDS := 11 23 37
RT_RANDOM_ROUNDS ?= 20
RT_RANDOM_TARGETS := $(foreach seed,$(RT_RANDOM_SEEDS),test-rt-random-$(seed))

RT_TEST_TARGETS += $(RT_RANDOM_TARGETS)

.PHONY: test-rt-random rt-soak $(RT_RANDOM_TARGETS)

test-rt-random: $(RT_RANDOM_TARGETS)

# the seed also draws the block's random start state
define RT_RANDOM_RULE
test-rt-random-$(1): override SEED = $(1)
test-rt-random-$(1):
	PYTHONPATH=$(RT_TB_PATH) RT_RANDOM_ROUNDS=$(RT_RANDOM_ROUNDS) $$(RT_TB_RUN) $(RT_TB_BUILD)/random_$(1) \
	  $(RT_TB_TOP) test_rt_random $(1) $(RT_TB_FILELIST) $$(RT_TB_SIM_ARGS)
endef

$(foreach seed,$(RT_RANDOM_SEEDS),$(eval $(call RT_RANDOM_RULE,$(seed))))

SOAK_SEEDS ?= 20
SOAK_FIRST ?= 1000
SOAK_JOBS ?= 2
SOAK_ROUNDS ?= 30
RT_SOAK_DIR := build/rt_soak
RT_SOAK_TARGETS = $(foreach seed,$(shell seq $(SOAK_FIRST) $$(($(SOAK_FIRST) + $(SOAK_SEEDS) - 1))),rt-soak-$(seed))

rt-soak:
	@rm -rf $(RT_SOAK_DIR) && mkdir -p $(RT_SOAK_DIR)
	@EP_TEST_SUMMARY=$(CURDIR)/$(RT_SOAK_DIR)/summary.txt $(MAKE) --no-print-directory -k -j$(SOAK_JOBS) \
	  --output-sync=target $(RT_SOAK_TARGETS) || true
	@cat $(RT_SOAK_DIR)/*/random_messages.txt 2>/dev/null | \
	  awk '{ seeds++; messages += $$2; mismatches += $$3 } \
	  END { printf "soak: %d seeds, %d messages, %d mismatches\n", seeds, messages, mismatches }'
	@python3 dv/summarize.py $(RT_SOAK_DIR)/summary.txt $(SOAK_SEEDS)

rt-soak-%: override SEED = $*
rt-soak-%:
	PYTHONPATH=$(RT_TB_PATH) RT_RANDOM_ROUNDS=$(SOAK_ROUNDS) $(RT_TB_RUN) $(RT_SOAK_DIR)/$* \
	  $(RT_TB_TOP) test_rt_random $* $(RT_TB_FILELIST) $(RT_TB_SIM_ARGS)

# cases found by the random regression, each a directed test
RT_TEST_TARGETS += test-rt-found

.PHONY: test-rt-found

test-rt-found:
	PYTHONPATH=$(RT_TB_PATH) $(RT_TB_RUN) $(RT_TB_BUILD)/found $(RT_TB_TOP) test_rt_found $(RT_TB_SEED) \
	  $(RT_TB_FILELIST) $(RT_TB_SIM_ARGS)
