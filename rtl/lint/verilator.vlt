`verilator_config
// disable iff on the internal reset in assertions samples a net that also drives asynchronous resets; this is only in simulation checks
lint_off -rule SYNCASYNCNET
// the kit's macro model is read only for the synthesis build's lint and is not ours to change
lint_off -file "*/RM_IHPSG13_1P_2048x64_c2_bm_bist.v"
// package constants serve the RTL, the testbench and the documents alike, so not every one is read by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/pkg/*"
// the RAM macro's port stub has ports only, like the black box that synthesis sees
lint_off -file "*syn/sram_macro_stub.v"
