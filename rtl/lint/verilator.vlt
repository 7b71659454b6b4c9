`verilator_config
// disable iff on the internal reset in assertions samples a net that also drives asynchronous resets; this is only in simulation checks
lint_off -rule SYNCASYNCNET
// the kit's macro model is read only for the synthesis build's lint and is not ours to change
lint_off -file "*/RM_IHPSG13_1P_2048x64_c2_bm_bist.v"
