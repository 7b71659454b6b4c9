[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I. ep_common_pkg.sv ep_pkg.sv ep_formal_power.sv ep_retry_decode.sv ep_retry.sv ep_retry_observer.sv ep_retry_formal.sv --top ep_retry_formal
prep -top ep_retry_formal

[files]
ep_formal_power.sv
../../rtl/common/pkg/ep_common_pkg.sv
../../rtl/pkg/ep_pkg.sv
../../rtl/common/pkg/ep_assert.svh
../../rtl/retry/ep_retry_decode.sv
../../rtl/retry/ep_retry.sv
ep_retry_observer.sv
ep_retry_formal.sv
