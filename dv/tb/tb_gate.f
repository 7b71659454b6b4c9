-I ../../rtl/pkg
../../rtl/pkg/ep_pkg.sv
tb_gate_ram_fill.sv
tb_ep_assert_enable.sv
tb_ep_bc_lane.sv
tb_ep_bc.sv
tb_gate_reset.sv
