# Epernay-BC build and test targets
NPROC ?= $(shell nproc)
SEED ?= 1
export SEED

include tools/tools.mk
include dv/top.mk
include dv/sched.mk
include dv/corners.mk
include dv/unit/dec/dec.mk
include dv/model/model.mk
include dv/formal/formal.mk
include dv/coverage.mk
include dv/gate.mk
include syn/equiv.mk
include dv/rt/rt.mk

RTL_FILES := rtl/ep_bc.f
SRAM_STUB := syn/sram_macro_stub.v

.PHONY: ci lint lint-sim lint-synth elab test test-report synth pnr mutants mutants-ci clean

# the regression's summary is printed again last, so the run closes with its count
ci: lint elab test formal mutants-ci coverage test-report

# lint: both shipped builds, simulation and synthesis
lint: lint-sim lint-synth $(RT_LINT_TARGETS)

lint-sim:
	verilator --lint-only -Wall -Irtl/common/pkg rtl/lint/verilator.vlt -F $(RTL_FILES) --top-module ep_bc
	slang -Irtl/common/pkg -F $(RTL_FILES) --top ep_bc -Werror=default --quiet

# the synthesis build reads the RAM macro's port stub, as synthesis does
lint-synth:
	verilator --lint-only -Wall -DSYNTHESIS -Irtl/common/pkg rtl/lint/verilator.vlt -F $(RTL_FILES) \
	  $(SRAM_STUB) --top-module ep_bc
	slang -DSYNTHESIS -Irtl/common/pkg -F $(RTL_FILES) $(SRAM_STUB) --top ep_bc --quiet

elab: $(RT_ELAB_TARGETS)
	$(ELAB_CMD)

# every test module runs, in parallel, the long ones first; the summary fails on any failure or missing result
TEST_TARGETS = $(SCHED_TEST_TARGETS) $(CORNERS_TARGETS) test-dec $(TOP_TARGETS) $(RT_TEST_TARGETS)
TEST_SUMMARY := build/test-summary.txt

test:
	@mkdir -p build && rm -f $(TEST_SUMMARY)
	@EP_TEST_SUMMARY=$(CURDIR)/$(TEST_SUMMARY) $(MAKE) --no-print-directory -k -j$(NPROC) \
	  --output-sync=target $(TEST_TARGETS) || true
	@python3 dv/summarize.py $(TEST_SUMMARY) $(words $(TEST_TARGETS))

test-report:
	@python3 dv/summarize.py $(TEST_SUMMARY) $(words $(TEST_TARGETS))

synth:
	mkdir -p $(SYNTH_DIR)
	$(SYNTH_CMD) > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -e '$(SYNTH_SUMMARY_PATTERN)' $(SYNTH_DIR)/synth.log || { echo "no synthesis summary"; exit 1; }

# layout of the whole block from syn/config.mk and syn/ep_bc.sdc; each run starts afresh
pnr: synth
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_RESULTS)
	cp $(SYNTH_DIR)/ep_bc.v $(PNR_RESULTS)/1_2_yosys.v
	cp syn/ep_bc.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(PNR_CMD) > $(PNR_DIR)/flow.log 2>&1 || { tail -30 $(PNR_DIR)/flow.log; exit 1; }
	python3 syn/pnr_report.py $(PNR_DIR)
	$(MAKE) --no-print-directory equiv-routed ROUTED_NETLIST=$(PNR_RESULTS)/6_final.v

# deliberate one-line faults, each on a copy, against the test named in its row
mutants:
	python3 dv/mutants/run.py --jobs $(NPROC) --timeout 1800

# every unit's share
mutants-ci: mutants

clean:
	rm -rf build
