# remote terminal mutant rows, deliberate test bugs, each on a copy under build/mutants/rt-mNN

# units whose own tests pass, so that their rows join mutants-ci
RT_MUTANT_CI_UNITS := host buf

.PHONY: mutants-rt mutants-rt-ci

mutants-rt:
	python3 dv/mutants/run.py --block rt --jobs $(NPROC) --timeout 1800

mutants-rt-ci:
	python3 dv/mutants/run.py --block rt --units $(RT_MUTANT_CI_UNITS) --jobs $(NPROC) --timeout 1800

ifneq ($(strip $(RT_MUTANT_CI_UNITS)),)
mutants-ci: mutants-rt-ci
endif
