# decoder unit testbench, included from the repository root

DEC_BUILD := build/dec_tb
DEC_FILELIST := dv/unit/dec/dec.f
DEC_SEED ?= $(if $(SEED),$(SEED),1)
DEC_RUN = PYTHONPATH=$(CURDIR)/dv/unit/dec tools/cocotb-run.sh

.PHONY: test-dec jitter

test-dec:
	$(DEC_RUN) $(DEC_BUILD)/unit tb_dec test_dec,test_dec_slow $(DEC_SEED) $(DEC_FILELIST)

# the run draws its stimulus from its own fixed seed
jitter:
	@status=0; \
	$(DEC_RUN) $(DEC_BUILD)/jitter tb_dec test_dec_jitter 1 $(DEC_FILELIST) || status=$$?; \
	grep "^decoder jitter:" $(DEC_BUILD)/jitter/sim.log || echo "decoder jitter: no result"; \
	exit $$status
