-I ../../../rtl/common/pkg
-I ../../tb
../../../rtl/common/pkg/ep_common_pkg.sv
../../../rtl/lockstep/ep_lockstep_pkg.sv
../../tb/tb_ep_assert_enable.sv
tb_ls_core.sv
tb_ls_system.sv
tb_ls_monitor.sv
tb_ls_axi.sv
tb_ep_lockstep.sv
tb_gate_ls_reset.sv
