[tasks]
prove
full
cover

[options]
prove: mode prove
prove: depth 4
full: mode prove
full: depth 24
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
full: smtbmc yices
cover: smtbmc yices

[script]
full: read_slang -DSYNTHESIS -DFORMAL -DAPER_FULL -I. ep_common_pkg.sv ep_pkg.sv ep_formal_power.sv ep_sched_pkg.sv ep_sched_span.sv ep_sched_aper.sv ep_aper_observer.sv ep_aper_formal.sv --top ep_aper_formal
~full: read_slang -DSYNTHESIS -DFORMAL -I. ep_common_pkg.sv ep_pkg.sv ep_formal_power.sv ep_sched_pkg.sv ep_sched_span.sv ep_sched_aper.sv ep_aper_observer.sv ep_aper_formal.sv --top ep_aper_formal
prep -top ep_aper_formal

[files]
ep_formal_power.sv
../../rtl/common/pkg/ep_common_pkg.sv
../../rtl/pkg/ep_pkg.sv
../../rtl/common/pkg/ep_assert.svh
../../rtl/sched/ep_sched_pkg.sv
../../rtl/sched/ep_sched_span.sv
../../rtl/sched/ep_sched_aper.sv
ep_aper_observer.sv
ep_aper_formal.sv
