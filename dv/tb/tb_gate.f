-I ../../rtl/common/pkg
-I .
../../rtl/common/pkg/ep_common_pkg.sv
tb_gate_ram_fill.sv
tb_ep_assert_enable.sv
tb_line_monitor.sv
tb_ep_bc_lane.sv
tb_ep_bc.sv
tb_gate_reset.sv
