# lockstep comparator mutant rows, deliberate test bugs, each on a copy under build/mutants/ls-mNN

# a unit's rows join mutants-ci once its top-level tests pass; a row that no
# test kills and no proof settles stays out, listed in the README's known issues
LS_MUTANT_CI_UNITS := host data ckpt slots compare store
LS_MUTANT_OPEN :=
LS_MUTANT_CI_IDS := $(filter-out $(LS_MUTANT_OPEN),$(shell seq 1 30))

.PHONY: mutants-lockstep mutants-lockstep-ci

mutants-lockstep:
	python3 dv/mutants/run.py --block ls --jobs $(NPROC) --timeout 1800

mutants-lockstep-ci:
	python3 dv/mutants/run.py --block ls --units $(LS_MUTANT_CI_UNITS) --ids $(LS_MUTANT_CI_IDS) \
	  --jobs $(NPROC) --timeout 1800
