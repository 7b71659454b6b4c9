[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I. ep_common_pkg.sv ep_rt_pkg.sv ep_formal_power.sv ep_mnch_enc.sv ep_rt_cmd.sv ep_rt_msg_timer.sv ep_rt_msg_phase.sv ep_rt_msg_xfer.sv ep_rt_msg_status.sv ep_rt_msg_end.sv ep_rt_msg.sv rt_msg_observer.sv rt_msg_formal.sv --top rt_msg_formal
prep -top rt_msg_formal

[files]
ep_formal_power.sv
../../rtl/common/pkg/ep_common_pkg.sv
../../rtl/rt/ep_rt_pkg.sv
../../rtl/common/pkg/ep_assert.svh
../../rtl/common/enc/ep_mnch_enc.sv
../../rtl/rt/ep_rt_cmd.sv
../../rtl/rt/ep_rt_msg_timer.sv
../../rtl/rt/ep_rt_msg_phase.sv
../../rtl/rt/ep_rt_msg_xfer.sv
../../rtl/rt/ep_rt_msg_status.sv
../../rtl/rt/ep_rt_msg_end.sv
../../rtl/rt/ep_rt_msg.sv
rt_msg_observer.sv
rt_msg_formal.sv
