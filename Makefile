# Epernay-BC build and test targets
NPROC ?= $(shell nproc)
SEED ?= 1
export SEED

# the steps of make ci, each run by a target ci-STEP, and the test modules its
# summary counts; a block's make include appends its own to both
CI_STEPS := test-bc test-rt mutants-bc mutants-rt formal-bc formal-rt lint-bc lint-rt elab-bc elab-rt
CI_TEST_TARGETS = $(TEST_TARGETS)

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
include dv/lockstep/lockstep.mk

RTL_FILES := rtl/ep_bc.f
SRAM_STUB := syn/sram_macro_stub.v

.PHONY: ci ci-steps lint lint-sim lint-synth elab test test-report synth pnr mutants mutants-ci clean

# a make started from a job of make -jN shares its job slots; alone it takes NPROC
PARALLEL = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(NPROC))

# every step of ci draws on one pool of NPROC jobs, in the order of CI_STEPS;
# the step times and then the regression's summary close the run
CI_TIMES := build/ci-times.txt
TIMED = python3 dv/jobs.py time $(CURDIR)/$(CI_TIMES)

ci:
	@mkdir -p build && rm -f $(CI_TIMES) $(TEST_SUMMARY)
	+@status=0; \
	$(TIMED) ci all -- $(MAKE) --no-print-directory -k -j$(NPROC) --output-sync=target ci-steps || status=1; \
	python3 dv/summarize.py --times $(CI_TIMES); \
	python3 dv/summarize.py $(TEST_SUMMARY) $(words $(CI_TEST_TARGETS)) || status=1; \
	exit $$status

.PHONY: $(addprefix ci-,$(CI_STEPS))
ci-steps: $(addprefix ci-,$(CI_STEPS))

# each block's share of a step; the remote terminal's share is what its
# includes add to the step, and the bus controller's is the rest
CI_MAKE = $(MAKE) --no-print-directory -k
CI_TEST = env EP_TEST_SUMMARY=$(CURDIR)/$(TEST_SUMMARY) $(CI_MAKE)
CI_RT_FORMAL = $(filter formal-rt%,$(FORMAL_TARGETS))
CI_BC_TESTS = $(filter-out $(RT_TEST_TARGETS),$(TEST_TARGETS))

ci-lint-bc: ; +@$(TIMED) lint bc -- $(CI_MAKE) $(addprefix -o ,$(RT_LINT_TARGETS)) lint
ci-lint-rt: ; +@$(TIMED) lint rt -- $(CI_MAKE) $(RT_LINT_TARGETS)
ci-elab-bc: ; +@$(TIMED) elab bc -- $(CI_MAKE) $(addprefix -o ,$(RT_ELAB_TARGETS)) elab
ci-elab-rt: ; +@$(TIMED) elab rt -- $(CI_MAKE) $(RT_ELAB_TARGETS)
ci-test-bc: ; +@$(TIMED) test bc -- $(CI_TEST) --output-sync=target $(CI_BC_TESTS)
ci-test-rt: ; +@$(TIMED) test rt -- $(CI_TEST) --output-sync=target $(RT_TEST_TARGETS)
ci-formal-bc: ; +@$(TIMED) formal bc -- $(CI_MAKE) --output-sync=target $(filter-out $(CI_RT_FORMAL),$(FORMAL_TARGETS))
ci-formal-rt: ; +@$(TIMED) formal rt -- $(CI_MAKE) --output-sync=target $(CI_RT_FORMAL)
ci-mutants-bc: ; +@$(TIMED) mutants bc -- $(CI_MAKE) mutants
ci-mutants-rt: ; +@$(TIMED) mutants rt -- $(CI_MAKE) -o mutants mutants-ci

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
FIRST = $(foreach item,$(1),$(filter $(item),$(2))) $(filter-out $(1),$(2))
TEST_FIRST := test-sched-long test-dec test-closure test-aperiodic test-retry test-corners test-random \
  test-jitter test-rt-modes
TEST_TARGETS = $(call FIRST,$(TEST_FIRST),$(SCHED_TEST_TARGETS) $(CORNERS_TARGETS) test-dec $(TOP_TARGETS) \
  $(RT_TEST_TARGETS))
TEST_SUMMARY := build/test-summary.txt

test:
	@mkdir -p build && rm -f $(TEST_SUMMARY)
	+@EP_TEST_SUMMARY=$(CURDIR)/$(TEST_SUMMARY) $(MAKE) --no-print-directory -k $(PARALLEL) \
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
