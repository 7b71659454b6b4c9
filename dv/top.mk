# top-level cocotb tests, included from the repository root

TOP_BUILD := build/top
TOP_FILELIST := dv/tb/tb.f
TOP_LEVEL := tb_ep_bc
TOP_SEED ?= $(if $(SEED),$(SEED),1)
TOP_RUN = $(if $(SIM_RUN),$(SIM_RUN),tools/cocotb-run.sh)
TOP_SIM_ARGS = $(SIM_RANDOM_INIT_ARGS)
TOP_MODULES := bc_rt transfers retry health reset random
TOP_TARGETS := $(foreach module,$(TOP_MODULES),test-$(subst _,-,$(module)))

.PHONY: test-top $(TOP_TARGETS)

# every module runs, and the target fails at the end if any of them failed
test-top:
	@status=0; \
	for target in $(TOP_TARGETS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$target || status=1; \
	done; \
	exit $$status

define TOP_RULE
test-$(subst _,-,$(1)):
	$$(TOP_RUN) $(TOP_BUILD)/$(1) $(TOP_LEVEL) test_$(1) $$(TOP_SEED) $(TOP_FILELIST) $$(TOP_SIM_ARGS)
endef

$(foreach module,$(TOP_MODULES),$(eval $(call TOP_RULE,$(module))))
