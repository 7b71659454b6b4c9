# remote terminal lint, elaboration and synthesis targets

RT_TOP := ep_rt
RT_VLT := rtl/lint/ep_rt.vlt

RT_LINT_TARGETS += lint-rt
RT_ELAB_TARGETS += elab-rt

.PHONY: lint-rt lint-rt-sim lint-rt-synth elab-rt synth-rt

lint-rt: lint-rt-sim lint-rt-synth

lint-rt-sim:
	verilator --lint-only -Wall -Irtl/common/pkg $(RT_VLT) -F $(RT_FILES) --top-module $(RT_TOP)
	slang -Irtl/common/pkg -F $(RT_FILES) --top $(RT_TOP) -Werror=default --quiet

# the synthesis build reads the RAM macro's port stub, as synthesis does
lint-rt-synth:
	verilator --lint-only -Wall -DSYNTHESIS -Irtl/common/pkg $(RT_VLT) -F $(RT_FILES) \
	  $(SRAM_STUB) --top-module $(RT_TOP)
	slang -DSYNTHESIS -Irtl/common/pkg -F $(RT_FILES) $(SRAM_STUB) --top $(RT_TOP) --quiet

elab-rt:
	$(RT_ELAB_CMD)

synth-rt:
	mkdir -p $(RT_SYNTH_DIR)
	$(RT_SYNTH_CMD) > $(RT_SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(RT_SYNTH_DIR)/synth.log; exit 1; }
	@grep -e '$(SYNTH_SUMMARY_PATTERN)' $(RT_SYNTH_DIR)/synth.log || { echo "no synthesis summary"; exit 1; }
