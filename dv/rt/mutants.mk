# remote terminal mutant rows, deliberate test bugs, each on a copy under build/mutants/rt-mNN

# every unit's tests pass, so its rows join mutants-ci; a row that no test
# kills and no proof settles stays out, listed in the README's known issues
RT_MUTANT_CI_UNITS := cmd msg buf host
RT_MUTANT_OPEN :=
RT_MUTANT_CI_IDS := $(filter-out $(RT_MUTANT_OPEN),$(shell seq 1 30))

.PHONY: mutants-rt mutants-rt-ci

mutants-rt:
	python3 dv/mutants/run.py --block rt --jobs $(NPROC) --timeout 1800

mutants-rt-ci:
	python3 dv/mutants/run.py --block rt --units $(RT_MUTANT_CI_UNITS) --ids $(RT_MUTANT_CI_IDS) \
	  --jobs $(NPROC) --timeout 1800

ifneq ($(strip $(RT_MUTANT_CI_UNITS)),)
mutants-ci: mutants-rt-ci
endif
