# line, branch and cover point coverage of the lockstep comparator's top-level tests under Verilator

LS_COV_BUILD := build/ls-cov
LS_COV_JOBS ?= $(NPROC)
LS_COV_SEED ?= $(LS_TB_SEED)
LS_COV_GOAL := 90

# every module of make test-ls, on the default build; the stagger module runs there at Stagger 2 only
LS_COV_MODULES = $(LS_TEST_MODULES) $(if $(LS_STAGGERS),stagger)

LS_COV_ARGS = --build $(LS_COV_BUILD) --modules $(LS_COV_BUILD)/modules.txt --jobs $(LS_COV_JOBS) \
  --cover-source '' --control $(LS_VLT) \
  --test-paths dv/lockstep/tb:dv/lockstep/tests:dv/tb:dv/tests:dv/unit

.PHONY: coverage-lockstep coverage-lockstep-build

# make coverage covers the lockstep comparator too
coverage: coverage-lockstep

coverage-lockstep-build:
	@mkdir -p $(LS_COV_BUILD)
	@printf '%s\n' $(foreach module,$(LS_COV_MODULES),"test_ls_$(module) $(LS_TB_TOP) $(LS_TB_FILELIST)") \
	  > $(LS_COV_BUILD)/modules.txt
	@python3 dv/coverage/run.py --stage build $(LS_COV_ARGS)

# every module runs and the report is written, then any failure fails the target
coverage-lockstep: coverage-lockstep-build
	@status=0; \
	python3 dv/coverage/run.py --stage run $(LS_COV_ARGS) --seed $(LS_COV_SEED) || status=1; \
	python3 dv/coverage/report.py --build $(LS_COV_BUILD) --modules $(LS_COV_BUILD)/modules.txt \
	  --exclusions dv/coverage/ls_exclusions.txt --plan doc/lockstep/testplan.rst --goal $(LS_COV_GOAL) \
	  --rtl rtl/lockstep/ --also rtl/common/ --block ls || status=1; \
	exit $$status
