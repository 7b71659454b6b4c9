# reset and corner-case tests at the top level, included from the repository root

CORNERS_BUILD := build/corners_tb
CORNERS_SEED ?= $(if $(SEED),$(SEED),1)
CORNERS_RUN = $(if $(SIM_RUN),$(SIM_RUN),tools/cocotb-run.sh)
CORNERS_SIM_ARGS = $(SIM_RANDOM_INIT_ARGS)
CORNERS_TOP := tb_ep_bc
CORNERS_FILELIST := dv/tb/tb.f
CORNERS_MODULES := resets corners closure jitter
CORNERS_TARGETS := $(foreach module,$(CORNERS_MODULES),test-$(module))
CORNERS_CMD = $(CORNERS_RUN) $(CORNERS_BUILD)/$(1) $(CORNERS_TOP) test_$(1) $(CORNERS_SEED) \
  $(CORNERS_FILELIST) $(CORNERS_SIM_ARGS)

.PHONY: test-corners-all $(CORNERS_TARGETS)

# every module runs, and the target fails at the end if any failed
test-corners-all:
	@status=0; \
	$(foreach module,$(CORNERS_MODULES),$(call CORNERS_CMD,$(module)) || status=1;) \
	exit $$status

$(foreach module,$(CORNERS_MODULES),$(eval test-$(module): ; $$(call CORNERS_CMD,$(module))))
