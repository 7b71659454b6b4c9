-I ../../../rtl/common/pkg
-I ../../tb
../../../rtl/common/pkg/ep_common_pkg.sv
../../../rtl/rt/ep_rt_reg_pkg.sv
../../tb/tb_gate_ram_fill.sv
../../tb/tb_ep_assert_enable.sv
../../tb/tb_line_monitor.sv
tb_ep_rt.sv
tb_gate_rt_reset.sv
