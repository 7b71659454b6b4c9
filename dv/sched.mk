# frame scheduler, aperiodic queue and host tests, included from the repository root

SCHED_BUILD := build/sched_tb
SCHED_SEED ?= $(if $(SEED),$(SEED),1)
SCHED_RUN = $(if $(SIM_RUN),$(SIM_RUN),tools/cocotb-run.sh)
SCHED_SIM_ARGS = $(SIM_RANDOM_INIT_ARGS)
SCHED_MODULES := sched aperiodic host four example
SCHED_TARGETS := $(foreach module,$(SCHED_MODULES),test-$(module))

SCHED_TOP_four := tb_ep_bc4
SCHED_FILELIST_four := dv/tb/tb4.f
SCHED_TOP = $(or $(SCHED_TOP_$(1)),tb_ep_bc)
SCHED_FILELIST = $(or $(SCHED_FILELIST_$(1)),dv/tb/tb.f)
SCHED_CMD = $(SCHED_RUN) $(SCHED_BUILD)/$(or $(2),$(1)) $(call SCHED_TOP,$(1)) test_$(1) $(SCHED_SEED) \
  $(call SCHED_FILELIST,$(1)) $(SCHED_SIM_ARGS)

# make test runs the longest case of a module beside the rest of it, each in
# a build folder of its own
SCHED_LONG_sched := large_minor_period_with_a_start_near_the_frame_end
SCHED_TEST_TARGETS := $(foreach module,$(SCHED_MODULES),$(if $(SCHED_LONG_$(module)),test-$(module)-long)) \
  $(foreach module,$(SCHED_MODULES),$(if $(SCHED_LONG_$(module)),test-$(module)-rest,test-$(module)))

.PHONY: test-sched-all $(SCHED_TARGETS) $(SCHED_TEST_TARGETS)

# every module runs, and the target fails at the end if any of them failed
test-sched-all:
	@status=0; \
	$(foreach module,$(SCHED_MODULES),$(call SCHED_CMD,$(module)) || status=1;) \
	exit $$status

$(foreach module,$(SCHED_MODULES),$(eval test-$(module): ; $$(call SCHED_CMD,$(module))))

define SCHED_SPLIT_RULE
test-$(1)-long:
	COCOTB_TEST_FILTER='\.$(SCHED_LONG_$(1))$$$$' $$(call SCHED_CMD,$(1),$(1)-long)

test-$(1)-rest:
	COCOTB_TEST_FILTER='^(?!.*\.$(SCHED_LONG_$(1))$$$$)' $$(call SCHED_CMD,$(1),$(1)-rest)
endef

$(foreach module,$(SCHED_MODULES),$(if $(SCHED_LONG_$(module)),$(eval $(call SCHED_SPLIT_RULE,$(module)))))
