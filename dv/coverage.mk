# line, branch and cover point coverage of the top-level tests under Verilator,
# included from the repository root or run alone with make -f dv/coverage.mk

COV_BUILD := build/cov
COV_JOBS ?= $(shell nproc)
COV_SEED ?= $(if $(SEED),$(SEED),1)
COV_GOAL := 90
COV_TEST_MAKEFILES := dv/top.mk dv/sched.mk dv/corners.mk

# the longest runs, started first
COV_FIRST = test_sched+$(SCHED_LONG_sched) test_closure test_aperiodic test_retry test_corners \
  test_random test_jitter

.PHONY: coverage coverage-build coverage-modules

# the tops are built before any module runs
coverage-build:
	@mkdir -p $(COV_BUILD)
	@$(MAKE) --no-print-directory -s $(addprefix -f ,$(COV_TEST_MAKEFILES)) -f dv/coverage.mk \
	  coverage-modules > $(COV_BUILD)/modules.txt
	@python3 dv/coverage/run.py --stage build --build $(COV_BUILD) --modules $(COV_BUILD)/modules.txt \
	  --jobs $(COV_JOBS)

# every module runs and the report is written, then any failure fails the target
coverage: coverage-build
	@status=0; \
	python3 dv/coverage/run.py --stage run --build $(COV_BUILD) --modules $(COV_BUILD)/modules.txt \
	  --jobs $(COV_JOBS) --seed $(COV_SEED) --first "$(COV_FIRST)" || status=1; \
	python3 dv/coverage/report.py --build $(COV_BUILD) --modules $(COV_BUILD)/modules.txt \
	  --exclusions dv/coverage/exclusions.txt --plan doc/testplan.rst --goal $(COV_GOAL) || status=1; \
	exit $$status

# a module whose longest case make test runs apart is run here in two parts
# too, module+case and module-case (every other case)
COV_SCHED_RUNS = $(if $(SCHED_LONG_$(1)),test_$(1)+$(SCHED_LONG_$(1)) test_$(1)-$(SCHED_LONG_$(1)),test_$(1))

# one line per run: module, testbench top and file list, from the test makefiles
coverage-modules:
	@$(foreach module,$(TOP_MODULES),echo "test_$(module) $(TOP_LEVEL) $(TOP_FILELIST)";)
	@$(foreach module,$(SCHED_MODULES),$(foreach run,$(call COV_SCHED_RUNS,$(module)),\
	  echo "$(run) $(call SCHED_TOP,$(module)) $(call SCHED_FILELIST,$(module))";))
	@$(foreach module,$(CORNERS_MODULES),echo "test_$(module) $(CORNERS_TOP) $(CORNERS_FILELIST)";)
