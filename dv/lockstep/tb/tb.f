+incdir+../../../rtl/common/pkg
+incdir+../../tb
-F ../../../rtl/ep_lockstep.f
../../tb/tb_ep_assert_enable.sv
tb_ls_core.sv
tb_ls_system.sv
tb_ls_monitor.sv
tb_ls_axi.sv
tb_ep_lockstep.sv
