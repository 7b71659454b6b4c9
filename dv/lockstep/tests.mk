# lockstep comparator top-level test targets

LS_TB_BUILD ?= build/ls-tb
LS_TB_FILELIST ?= dv/lockstep/tb/tb.f
LS_TB_TOP := tb_ep_lockstep
LS_TB_SEED ?= $(if $(SEED),$(SEED),1)
LS_TB_RUN = $(if $(SIM_RUN),$(SIM_RUN),tools/cocotb-run.sh)
LS_TB_PATH := $(CURDIR)/dv/lockstep/tb:$(CURDIR)/dv/lockstep/tests

# one build of the top per stagger, 1 to 4 (make LS_STAGGER=3 test-ls-smoke)
LS_STAGGER ?= 2
LS_STATE_WORDS ?= 40
LS_LATENCY ?= 8
LS_HALT_BOUND ?= 64
LS_TB_PARAMS := -GStagger=$(LS_STAGGER) -GStateWords=$(LS_STATE_WORDS) -GLatency=$(LS_LATENCY) \
  -GHaltBound=$(LS_HALT_BOUND)
LS_TB_ENV = LS_STAGGER=$(LS_STAGGER) LS_STATE_WORDS=$(LS_STATE_WORDS) LS_LATENCY=$(LS_LATENCY) \
  LS_HALT_BOUND=$(LS_HALT_BOUND) PYTHONPATH=$(LS_TB_PATH)
LS_TB_SIM_ARGS = $(LS_SIM_RANDOM_INIT_ARGS) $(LS_TB_PARAMS)

# a module test_ls_NAME.py runs as test-ls-NAME
LS_TEST_MODULES := smoke memory device rollback checkpoint ports campaign host enable reset random timing faults \
  full pipeline meets
LS_TEST_TARGETS := $(foreach module,$(LS_TEST_MODULES),test-ls-$(module))

# the stagger module at every Stagger, whatever LS_STAGGER the run was given
LS_STAGGERS := 1 2 3 4
LS_TEST_TARGETS += $(foreach stagger,$(LS_STAGGERS),test-ls-stagger$(stagger))

.PHONY: test-ls test-ls-stagger $(LS_TEST_TARGETS)

test-ls:
	@status=0; \
	for target in $(LS_TEST_TARGETS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$target || status=1; \
	done; \
	exit $$status

define LS_TEST_RULE
test-ls-$(1):
	$$(LS_TB_ENV) $$(LS_TB_RUN) $$(LS_TB_BUILD)/stagger$$(LS_STAGGER)/$(1) $(LS_TB_TOP) test_ls_$(1) \
	  $$(LS_TB_SEED) $$(LS_TB_FILELIST) $$(LS_TB_SIM_ARGS)
endef

$(foreach module,$(LS_TEST_MODULES) stagger,$(eval $(call LS_TEST_RULE,$(module))))

define LS_STAGGER_RULE
test-ls-stagger$(1):
	$$(MAKE) --no-print-directory -f $$(firstword $$(MAKEFILE_LIST)) LS_STAGGER=$(1) test-ls-stagger
endef

$(foreach stagger,$(LS_STAGGERS),$(eval $(call LS_STAGGER_RULE,$(stagger))))
