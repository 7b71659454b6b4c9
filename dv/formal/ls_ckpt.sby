[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I. ep_lockstep_pkg.sv ep_formal_power.sv ls_slots_formal.sv ep_lockstep_ckpt.sv ls_ckpt_observer.sv ls_ckpt_formal.sv --top ls_ckpt_formal
prep -top ls_ckpt_formal

[files]
ep_formal_power.sv
../../rtl/lockstep/ep_lockstep_pkg.sv
../../rtl/common/pkg/ep_assert.svh
ls_slots_formal.sv
../../rtl/lockstep/ep_lockstep_ckpt.sv
ls_ckpt_observer.sv
ls_ckpt_formal.sv
