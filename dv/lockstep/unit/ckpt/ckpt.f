+incdir+rtl/common/pkg
rtl/lockstep/ep_lockstep_pkg.sv
rtl/lockstep/ep_lockstep_secded.sv
rtl/lockstep/ep_lockstep_slots.sv
rtl/lockstep/ep_lockstep_ckpt.sv
dv/lockstep/unit/ckpt/tb_ls_ckpt.sv
