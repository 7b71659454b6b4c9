-I ../../../rtl/common/pkg
-I ../../tb
-F ../../../rtl/ep_rt.f
../../tb/tb_ep_assert_enable.sv
../../tb/tb_line_monitor.sv
tb_ep_rt.sv
