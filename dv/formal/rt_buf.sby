[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I. ep_common_pkg.sv ep_rt_pkg.sv ep_formal_power.sv ep_rt_buf_state.sv ep_rt_buf_data.sv ep_rt_buf.sv rt_buf_observer.sv rt_buf_formal.sv --top rt_buf_formal
prep -top rt_buf_formal

[files]
ep_formal_power.sv
../../rtl/common/pkg/ep_common_pkg.sv
../../rtl/rt/ep_rt_pkg.sv
../../rtl/common/pkg/ep_assert.svh
../../rtl/rt/ep_rt_buf_state.sv
../../rtl/rt/ep_rt_buf_data.sv
../../rtl/rt/ep_rt_buf.sv
rt_buf_observer.sv
rt_buf_formal.sv
