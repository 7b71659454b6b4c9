-I ../../rtl/pkg
../../rtl/pkg/ep_pkg.sv
../../rtl/pkg/ep_sim_pkg.sv
../../rtl/lib/ep_rst_sync.sv
tb_gate_reset_key.sv
tb_gate_ram_fill.sv
tb_ep_bc_lane.sv
tb_ep_bc.sv
tb_gate_reset.sv
