-I ../../../rtl/common/pkg
../../../rtl/common/pkg/ep_common_pkg.sv
../../../rtl/lockstep/ep_lockstep_pkg.sv
../../../rtl/lockstep/ep_lockstep_replay.sv
../../../rtl/lockstep/ep_lockstep_compare.sv
../../../rtl/lockstep/ep_lockstep_store.sv
../../../rtl/lockstep/ep_lockstep_data.sv
../../../rtl/lockstep/ep_lockstep_secded.sv
../../../rtl/lockstep/ep_lockstep_slots.sv
../../../rtl/lockstep/ep_lockstep_ckpt.sv
../ep_formal_power.sv
../ls_compare_observer.sv
../ls_compare_formal.sv
../ls_drain_observer.sv
../ls_forward_observer.sv
../ls_device_observer.sv
../ls_data_formal.sv
../ls_ckpt_observer.sv
../ls_ckpt_formal.sv
ls_compare_sva.sv
ls_compare_bench.sv
ls_data_sva.sv
ls_data_bench.sv
ls_ckpt_sva.sv
ls_ckpt_bench.sv
ls_tb_formal.sv
