# formal proofs and their concurrent twins, included from the repository root

FORMAL_BUILD := build/formal
FORMAL_PROOFS := enc aper arb retry log
FORMAL_SEED ?= $(if $(SEED),$(SEED),1)
FORMAL_RUN = $(if $(SIM_RUN),$(SIM_RUN),tools/cocotb-run.sh)
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS)) formal-sva

# remote terminal buffer manager
FORMAL_PROOFS += rt_buf
FORMAL_TARGETS += formal-rt_buf

# remote terminal message engine with its command unit and encoders
FORMAL_PROOFS += rt_msg
FORMAL_TARGETS += formal-rt_msg

.PHONY: formal $(FORMAL_TARGETS)

# every proof runs, side by side, and the target fails at the end if any
# failed or was left undecided
formal:
	@$(MAKE) --no-print-directory -k -j$(NPROC) --output-sync=target \
	  -f $(firstword $(MAKEFILE_LIST)) $(FORMAL_TARGETS)

define FORMAL_RULE
formal-$(1):
	@mkdir -p $(FORMAL_BUILD)
	@echo "formal $(1)"
	@cd dv/formal && sby -f --prefix $$(abspath $(FORMAL_BUILD))/$(1) $(1).sby \
	  > $$(abspath $(FORMAL_BUILD))/$(1).log 2>&1; \
	  status=$$$$?; grep -h "DONE\|failed assertion\|[Uu]nreached" \
	  $$(abspath $(FORMAL_BUILD))/$(1).log; exit $$$$status
endef

$(foreach proof,$(FORMAL_PROOFS),$(eval $(call FORMAL_RULE,$(proof))))

formal-sva:
	PYTHONPATH=$(abspath dv/formal/sim) $(FORMAL_RUN) $(FORMAL_BUILD)/sva tb_formal test_formal \
	  $(FORMAL_SEED) dv/formal/sim/formal.f
