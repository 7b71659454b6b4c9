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

# a second argument gives the work folder, build/formal by default
define FORMAL_RULE
formal-$(1):
	@mkdir -p $(or $(2),$(FORMAL_BUILD))
	@echo "formal $(1)"
	@cd dv/formal && sby -f --prefix $$(abspath $(or $(2),$(FORMAL_BUILD)))/$(1) $(1).sby \
	  > $$(abspath $(or $(2),$(FORMAL_BUILD)))/$(1).log 2>&1; \
	  status=$$$$?; grep -h "DONE\|failed assertion\|[Uu]nreached" \
	  $$(abspath $(or $(2),$(FORMAL_BUILD)))/$(1).log; exit $$$$status
endef

$(foreach proof,$(FORMAL_PROOFS),$(eval $(call FORMAL_RULE,$(proof))))

formal-sva:
	PYTHONPATH=$(abspath dv/formal/sim) $(FORMAL_RUN) $(FORMAL_BUILD)/sva tb_formal test_formal \
	  $(FORMAL_SEED) dv/formal/sim/formal.f

# lockstep comparator, kept apart so that its share can run on its own
LS_FORMAL_BUILD := build/ls-formal
LS_FORMAL_PROOFS := ls_compare ls_drain ls_forward ls_device ls_ckpt
LS_FORMAL_TARGETS := $(addprefix formal-,$(LS_FORMAL_PROOFS)) formal-sva-lockstep

.PHONY: formal-ls $(LS_FORMAL_TARGETS)

formal-ls:
	@$(MAKE) --no-print-directory -k -j$(NPROC) --output-sync=target \
	  -f $(firstword $(MAKEFILE_LIST)) $(LS_FORMAL_TARGETS)

$(foreach proof,$(LS_FORMAL_PROOFS),$(eval $(call FORMAL_RULE,$(proof),$(LS_FORMAL_BUILD))))

formal-sva-lockstep:
	PYTHONPATH=$(abspath dv/formal/sim) $(FORMAL_RUN) $(LS_FORMAL_BUILD)/sva ls_tb_formal ls_test_formal \
	  $(FORMAL_SEED) dv/formal/sim/ls_formal.f

