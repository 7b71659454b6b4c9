-I ../../rtl/common/pkg
-I .
-F ../../rtl/ep_bc.f
tb_ep_assert_enable.sv
tb_line_monitor.sv
tb_ep_bc_lane.sv
tb_ep_bc4.sv
