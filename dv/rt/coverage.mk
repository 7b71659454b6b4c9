# line and branch coverage of the remote terminal's top-level tests under Verilator

RT_COV_BUILD := build/cov_rt
RT_COV_JOBS ?= $(NPROC)
RT_COV_SEED ?= $(RT_TB_SEED)
RT_COV_GOAL := 90

RT_COV_ARGS = --build $(RT_COV_BUILD) --modules $(RT_COV_BUILD)/modules.txt --jobs $(RT_COV_JOBS) \
  --cover-source '' --control dv/coverage/rt_verilator.vlt --test-paths dv/rt/tb:dv/rt/tests:dv/tb:dv/tests:dv/unit

.PHONY: coverage-rt coverage-rt-build

# make coverage covers both blocks
coverage: coverage-rt

# the top is built before any module runs, as for the bus controller
coverage-rt-build:
	@mkdir -p $(RT_COV_BUILD)
	@printf '%s\n' $(foreach module,$(RT_TB_MODULES),"test_rt_$(module) $(RT_TB_TOP) $(RT_TB_FILELIST)") \
	  > $(RT_COV_BUILD)/modules.txt
	@python3 dv/coverage/run.py --stage build $(RT_COV_ARGS)

# every module runs and the report is written, then any failure fails the target
coverage-rt: coverage-rt-build
	@status=0; \
	python3 dv/coverage/run.py --stage run $(RT_COV_ARGS) --seed $(RT_COV_SEED) || status=1; \
	python3 dv/coverage/report.py --build $(RT_COV_BUILD) --modules $(RT_COV_BUILD)/modules.txt \
	  --exclusions dv/coverage/rt_exclusions.txt --plan doc/rt/testplan.rst --goal $(RT_COV_GOAL) \
	  --rtl rtl/rt/ --also rtl/common/ --cover-log || status=1; \
	exit $$status
