`verilator_config
// the raw reset clears the encoders' pin flops at once and also disables the pin assertions, which synthesis does not read
lint_off -rule SYNCASYNCNET -file "*rtl/rt/ep_rt.sv" -match "*'rst_ni'*disable iff (out_checked*"
// the reset synchronizer samples the raw reset, which also clears the encoders' pin flops at once
lint_off -rule SYNCASYNCNET -file "*rtl/rt/ep_rt.sv" -match "*'rst_ni'*meta_q <= rst_ni*"
// package constants serve the RTL, the testbench and the documents alike, so not every one is read by the RTL
lint_off -rule UNUSEDPARAM -file "*rtl/rt/ep_rt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/rt/ep_rt_reg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/pkg/*"
// the RAM macro's port stub has ports only, like the black box that synthesis sees
lint_off -file "*syn/sram_macro_stub.v"
