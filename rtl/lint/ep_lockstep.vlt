`verilator_config
// disable iff on the internal reset in assertions samples a net that also drives asynchronous resets; this is only in simulation checks
lint_off -rule SYNCASYNCNET
// package constants serve the RTL, the testbench and the documents alike, so not every one is read by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/lockstep/ep_lockstep_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/pkg/*"
