[tasks]
prove_s1
prove_s2 s2
prove_s4
cover s2

[options]
prove_s1: mode prove
prove_s1: depth 6
prove_s2: mode prove
prove_s2: depth 6
prove_s4: mode prove
prove_s4: depth 8
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
prove_s1: read_slang -DSYNTHESIS -DFORMAL -I. -G Stagger=1 ep_lockstep_pkg.sv ep_formal_power.sv ep_lockstep_replay.sv ep_lockstep_compare.sv ls_compare_observer.sv ls_compare_formal.sv --top ls_compare_formal
prove_s4: read_slang -DSYNTHESIS -DFORMAL -I. -G Stagger=4 ep_lockstep_pkg.sv ep_formal_power.sv ep_lockstep_replay.sv ep_lockstep_compare.sv ls_compare_observer.sv ls_compare_formal.sv --top ls_compare_formal
s2: read_slang -DSYNTHESIS -DFORMAL -I. ep_lockstep_pkg.sv ep_formal_power.sv ep_lockstep_replay.sv ep_lockstep_compare.sv ls_compare_observer.sv ls_compare_formal.sv --top ls_compare_formal
prep -top ls_compare_formal

[files]
ep_formal_power.sv
../../rtl/lockstep/ep_lockstep_pkg.sv
../../rtl/common/pkg/ep_assert.svh
../../rtl/lockstep/ep_lockstep_replay.sv
../../rtl/lockstep/ep_lockstep_compare.sv
ls_compare_observer.sv
ls_compare_formal.sv
