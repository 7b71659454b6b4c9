[tasks]
bounded

[options]
bounded: mode bmc
bounded: depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DLS_FORWARD -I. ep_lockstep_pkg.sv ep_formal_power.sv ep_lockstep_data.sv ep_lockstep_store.sv ls_drain_observer.sv ls_forward_observer.sv ls_device_observer.sv ls_data_formal.sv --top ls_data_formal
prep -top ls_data_formal

[files]
ep_formal_power.sv
../../rtl/lockstep/ep_lockstep_pkg.sv
../../rtl/common/pkg/ep_assert.svh
../../rtl/lockstep/ep_lockstep_data.sv
../../rtl/lockstep/ep_lockstep_store.sv
ls_drain_observer.sv
ls_forward_observer.sv
ls_device_observer.sv
ls_data_formal.sv
