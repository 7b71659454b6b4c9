-I ../../rtl/common/pkg
-F ../../rtl/ep_bc.f
tb_ep_assert_enable.sv
tb_ep_bc_lane.sv
tb_ep_bc.sv
