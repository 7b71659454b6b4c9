`verilator_config
// package constants serve the RTL, the testbench and the documents alike, so not every one is read by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/lockstep/ep_lockstep_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/pkg/*"
