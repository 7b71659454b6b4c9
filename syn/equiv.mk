# equivalence checks of the synthesized and the routed netlist against the RTL

EQUIV_DIR := build/equiv
SYNTH_NETLIST := $(SYNTH_DIR)/ep_bc.v
ROUTED_NETLIST ?=
SYNTH_INPUTS := $(addprefix rtl/,$(shell cat rtl/ep_bc.f)) $(wildcard rtl/common/pkg/*.svh) \
  syn/ep_bc.sdc syn/sram_macro_stub.v

.PHONY: equiv-synth equiv-routed

# a netlist older than its sources, or without stages, is synthesized again
$(SYNTH_NETLIST) $(SYNTH_STAGES)/hints.lec &: $(SYNTH_INPUTS)
	$(MAKE) --no-print-directory synth

# a proof in folder $(1) of netlist $(2) of block $(3) against the RTL that
# reference command $(4) reads, with synthesis stages $(5) as hints
define EQUIV_PROOF
rm -rf $(1) && mkdir -p $(1)/in
$(4) $(call EQUIV_REF_OUT,$(1)/in) > $(1)/ref.log 2>&1 || { tail -20 $(1)/ref.log; exit 1; }
EQUIV_TOP=$(3) $(EQUIV_RUN) $(1) $(2) $(5) $(NPROC) $(EQUIV_BUDGET_S) $(EQUIV_LIBS)
endef

equiv-synth: $(SYNTH_NETLIST) $(SYNTH_STAGES)/hints.lec
	$(call EQUIV_PROOF,$(EQUIV_DIR)/synth,$(SYNTH_NETLIST),ep_bc,$(EQUIV_REF_CMD),$(SYNTH_STAGES))

# the layout flow names its final netlist in ROUTED_NETLIST
equiv-routed: $(SYNTH_STAGES)/hints.lec
	@test -n "$(ROUTED_NETLIST)" || { echo "FAIL: ROUTED_NETLIST is not set"; exit 1; }
	@test -s "$(ROUTED_NETLIST)" || { echo "FAIL: no routed netlist $(ROUTED_NETLIST)"; exit 1; }
	$(call EQUIV_PROOF,$(EQUIV_DIR)/routed,$(ROUTED_NETLIST),ep_bc,$(EQUIV_REF_CMD),$(SYNTH_STAGES))

# one unit alone: UNIT_NETLIST, synthesized by synth-unit from any version of
# the unit's RTL (UNIT_RTL), is proved equal to the unit's RTL in this tree;
# both start from reset, because two versions need not pair their registers
UNIT_TOP ?= ep_mnch_dec
UNIT_RTL ?= rtl
UNIT_INCLUDE = $(UNIT_RTL)/common/pkg
UNIT_FILES = $(UNIT_RTL)/common/pkg/ep_common_pkg.sv $(UNIT_RTL)/common/lib/ep_sync_2ff.sv \
  $(sort $(wildcard $(UNIT_RTL)/common/dec/*.sv))
UNIT_DIR ?= build/unit/$(UNIT_TOP)
UNIT_NETLIST ?= $(UNIT_DIR)/$(UNIT_TOP).v
UNIT_STAGES ?= $(UNIT_DIR)/stages

.PHONY: synth-unit equiv-unit

synth-unit:
	rm -rf $(UNIT_DIR) && mkdir -p $(UNIT_DIR)
	$(UNIT_SYNTH_CMD) > $(UNIT_DIR)/synth.log 2>&1 || { tail -20 $(UNIT_DIR)/synth.log; exit 1; }

equiv-unit:
	@test -s "$(UNIT_NETLIST)" || { echo "FAIL: no unit netlist $(UNIT_NETLIST)"; exit 1; }
	rm -rf $(EQUIV_DIR)/$(UNIT_TOP) && mkdir -p $(EQUIV_DIR)/$(UNIT_TOP)/in
	$(UNIT_REF_CMD) $(call EQUIV_REF_OUT,$(EQUIV_DIR)/$(UNIT_TOP)/in) \
	  > $(EQUIV_DIR)/$(UNIT_TOP)/ref.log 2>&1 || { tail -20 $(EQUIV_DIR)/$(UNIT_TOP)/ref.log; exit 1; }
	EQUIV_TOP=$(UNIT_TOP) EQUIV_RESET=rst_ni $(EQUIV_RUN) $(EQUIV_DIR)/$(UNIT_TOP) $(UNIT_NETLIST) $(UNIT_STAGES) $(NPROC) \
	  $(EQUIV_BUDGET_S) $(UNIT_LIB)
