+incdir+rtl/common/pkg
rtl/lockstep/ep_lockstep_pkg.sv
rtl/lockstep/ep_lockstep_store.sv
rtl/lockstep/ep_lockstep_data.sv
dv/lockstep/unit/data/tb_ls_data.sv
