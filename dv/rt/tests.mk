# remote terminal top-level test targets

RT_TB_BUILD := build/rt_tb
RT_TB_FILELIST := dv/rt/tb/tb.f
RT_TB_TOP := tb_ep_rt
RT_TB_SEED ?= $(if $(SEED),$(SEED),1)
RT_TB_RUN = $(if $(SIM_RUN),$(SIM_RUN),tools/cocotb-run.sh)
# the random start state of the bus controller's runs, applied to this block
RT_TB_SIM_ARGS = $(subst ep_bc,ep_rt,$(SIM_RANDOM_INIT_ARGS))
RT_TB_PATH := $(CURDIR)/dv/rt/tb:$(CURDIR)/dv/rt/tests
RT_TB_MODULES := receive transmit mode legality rtrt supersede timing host reset jitter buffers modes rings meet stuck
RT_TB_TARGETS := $(foreach module,$(RT_TB_MODULES),test-rt-$(module))

RT_TEST_TARGETS += $(RT_TB_TARGETS)

.PHONY: test-rt $(RT_TB_TARGETS) rt-illegal-sweep

test-rt:
	@status=0; \
	for target in $(RT_TB_TARGETS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $$target || status=1; \
	done; \
	exit $$status

define RT_TB_RULE
test-rt-$(1):
	PYTHONPATH=$(RT_TB_PATH) $$(RT_TB_RUN) $(RT_TB_BUILD)/$(1) $(RT_TB_TOP) test_rt_$(1) $$(RT_TB_SEED) \
	  $(RT_TB_FILELIST) $$(RT_TB_SIM_ARGS)
endef

$(foreach module,$(RT_TB_MODULES),$(eval $(call RT_TB_RULE,$(module))))

# every bit of the illegal-command table against the model, outside CI, in
# shares that run in parallel (make -j8 rt-illegal-sweep)
RT_SWEEP_PARTS := 8
RT_SWEEP_TARGETS := $(foreach part,$(shell seq 0 $$(($(RT_SWEEP_PARTS) - 1))),rt-illegal-sweep-$(part))

.PHONY: $(RT_SWEEP_TARGETS)

rt-illegal-sweep: $(RT_SWEEP_TARGETS)

define RT_SWEEP_RULE
rt-illegal-sweep-$(1):
	PYTHONPATH=$(RT_TB_PATH) RT_SWEEP=$(1)/$(RT_SWEEP_PARTS) COCOTB_TEST_FILTER=every_table_bit $$(RT_TB_RUN) \
	  $(RT_TB_BUILD)/illegal_sweep_$(1) $(RT_TB_TOP) test_rt_legality $$(RT_TB_SEED) $(RT_TB_FILELIST) $$(RT_TB_SIM_ARGS)
endef

$(foreach part,$(shell seq 0 $$(($(RT_SWEEP_PARTS) - 1))),$(eval $(call RT_SWEEP_RULE,$(part))))
