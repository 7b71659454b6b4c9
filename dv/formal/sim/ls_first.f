-I ../../../rtl/common/pkg
../../../rtl/common/pkg/ep_common_pkg.sv
../../../rtl/lockstep/ep_lockstep_pkg.sv
../../../rtl/lockstep/ep_lockstep_store.sv
../../../rtl/lockstep/ep_lockstep_data.sv
../ep_formal_power.sv
../ls_drain_observer.sv
../ls_forward_observer.sv
../ls_device_observer.sv
../ls_data_formal.sv
ls_data_sva.sv
ls_data_bench.sv
ls_tb_first.sv
