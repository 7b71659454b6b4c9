[tasks]
prove
events
cover

[options]
prove: mode prove
prove: depth 6
events: mode bmc
events: depth 18
cover: mode cover
cover: depth 40

[engines]
~events: smtbmc yices
events: smtbmc bitwuzla

[script]
events: read_slang -DSYNTHESIS -DFORMAL -DLOG_EVENTS -I. ep_common_pkg.sv ep_pkg.sv ep_formal_power.sv ep_host_first.sv ep_host_log.sv ep_log_observer.sv ep_log_event_observer.sv ep_log_formal.sv --top ep_log_formal
~events: read_slang -DSYNTHESIS -DFORMAL -I. ep_common_pkg.sv ep_pkg.sv ep_formal_power.sv ep_host_first.sv ep_host_log.sv ep_log_observer.sv ep_log_event_observer.sv ep_log_formal.sv --top ep_log_formal
prep -top ep_log_formal

[files]
ep_formal_power.sv
../../rtl/common/pkg/ep_common_pkg.sv
../../rtl/pkg/ep_pkg.sv
../../rtl/common/pkg/ep_assert.svh
../../rtl/common/host/ep_host_first.sv
../../rtl/host/ep_host_log.sv
ep_log_observer.sv
ep_log_event_observer.sv
ep_log_formal.sv
