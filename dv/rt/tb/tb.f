-I ../../../rtl/common/pkg
-F ../../../rtl/ep_rt.f
../../tb/tb_ep_assert_enable.sv
tb_ep_rt.sv
