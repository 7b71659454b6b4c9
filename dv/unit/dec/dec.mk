# decoder unit testbench, included from the repository root

DEC_BUILD := build/dec_tb
DEC_FILELIST := dv/unit/dec/dec.f
DEC_SEED ?= $(if $(SEED),$(SEED),1)
DEC_RUN = PYTHONPATH=$(CURDIR)/dv/unit/dec tools/cocotb-run.sh

# words a jitter pattern in CI, against 10,000 in the jitter target
DEC_CI_WORDS ?= 800
DEC_SWEEP_WORDS ?= 2000

.PHONY: test-dec jitter jitter-sweep

test-dec:
	DEC_JITTER_WORDS=$(DEC_CI_WORDS) $(DEC_RUN) $(DEC_BUILD)/unit tb_dec test_dec,test_dec_slow,test_dec_jitter,test_dec_limit \
	  $(DEC_SEED) $(DEC_FILELIST)

# these runs draw their stimulus from a fixed seed; the jitter target also
# fails on a pattern listed as a known failure, since its figure is the target,
# and sorts each pattern's word errors by what became of the words
jitter:
	@status=0; log=$(DEC_BUILD)/jitter/sim.log; \
	DEC_JITTER_WORDS=10000 $(DEC_RUN) $(DEC_BUILD)/jitter tb_dec test_dec_jitter 1 $(DEC_FILELIST) || status=$$?; \
	grep "^decoder jitter:" $$log || { echo "decoder jitter: no result"; status=1; }; \
	grep "^decoder jitter word errors:" $$log; \
	if [ "$$(grep -c '^decoder jitter:' $$log)" != "$$(grep -o '<testcase' $(DEC_BUILD)/jitter/results.xml | wc -l)" ]; then \
	  echo "decoder jitter: a pattern gave no result"; status=1; fi; \
	if grep "^decoder jitter:" $$log | grep -qv " 0 word errors, 0 tag errors, 0 timing errors$$"; then \
	  echo "decoder jitter: errors in at least one pattern"; status=1; fi; \
	exit $$status

jitter-sweep:
	@status=0; \
	DEC_SWEEP_WORDS=$(DEC_SWEEP_WORDS) $(DEC_RUN) $(DEC_BUILD)/sweep tb_dec test_dec_sweep 1 $(DEC_FILELIST) \
	  || status=$$?; \
	grep "^decoder jitter level:" $(DEC_BUILD)/sweep/sim.log; \
	grep "^decoder jitter sweep: clean_ns=" $(DEC_BUILD)/sweep/sim.log || \
	  { echo "decoder jitter sweep: no result"; status=1; }; \
	exit $$status
