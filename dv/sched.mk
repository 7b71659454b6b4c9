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
SCHED_CMD = $(SCHED_RUN) $(SCHED_BUILD)/$(1) $(call SCHED_TOP,$(1)) test_$(1) $(SCHED_SEED) \
  $(call SCHED_FILELIST,$(1)) $(SCHED_SIM_ARGS)

.PHONY: test-sched-all $(SCHED_TARGETS)

# every module runs, and the target fails at the end if any of them failed
test-sched-all:
	@status=0; \
	$(foreach module,$(SCHED_MODULES),$(call SCHED_CMD,$(module)) || status=1;) \
	exit $$status

$(foreach module,$(SCHED_MODULES),$(eval test-$(module): ; $$(call SCHED_CMD,$(module))))
