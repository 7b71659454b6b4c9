# lockstep fault campaign outside CI, in parallel parts of CAMPAIGN_SHARE seeds
# for each Stagger build (make lockstep-campaign CAMPAIGN_SEEDS=400 CAMPAIGN_JOBS=2)

CAMPAIGN_SEEDS ?= 200
CAMPAIGN_FIRST ?= 1000
CAMPAIGN_JOBS ?= 2
CAMPAIGN_SHARE ?= 25
CAMPAIGN_STAGGERS ?= 1 2 3 4
LS_CAMPAIGN_DIR ?= build/ls-campaign

LS_CAMPAIGN_STARTS = $(shell seq $(CAMPAIGN_FIRST) $(CAMPAIGN_SHARE) $$(($(CAMPAIGN_FIRST) + $(CAMPAIGN_SEEDS) - 1)))
LS_CAMPAIGN_PARTS = $(foreach stagger,$(CAMPAIGN_STAGGERS),$(foreach start,$(LS_CAMPAIGN_STARTS),\
  lockstep-campaign-part-$(stagger)-$(start)))

.PHONY: lockstep-campaign

lockstep-campaign:
	@rm -rf $(LS_CAMPAIGN_DIR) && mkdir -p $(LS_CAMPAIGN_DIR)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(CAMPAIGN_JOBS) --output-sync=target \
	  $(LS_CAMPAIGN_PARTS); \
	status=$$?; \
	cat $$(find $(LS_CAMPAIGN_DIR) -name campaign.txt) /dev/null | \
	  awk '{ runs += $$1; faults += $$2; rollbacks += $$3; fatal += $$4; failed += $$5 } \
	  END { printf "lockstep campaign: %d runs, %d faults injected, %d rollbacks, %d fatal, %d failed runs\n", \
	  runs, faults, rollbacks, fatal, failed }'; \
	exit $$status

lockstep-campaign-part-%:
	@stagger=$(word 1,$(subst -, ,$*)); start=$(word 2,$(subst -, ,$*)); \
	last=$$(($(CAMPAIGN_FIRST) + $(CAMPAIGN_SEEDS))); \
	count=$$(( last - start < $(CAMPAIGN_SHARE) ? last - start : $(CAMPAIGN_SHARE) )); \
	LS_CAMPAIGN_FIRST=$$start LS_CAMPAIGN_SEEDS=$$count $(MAKE) --no-print-directory LS_STAGGER=$$stagger \
	  SEED=$$start LS_TB_BUILD=$(LS_CAMPAIGN_DIR)/$$start test-ls-campaign
