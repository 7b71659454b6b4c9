[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I. ep_common_pkg.sv ep_pkg.sv ep_formal_power.sv ep_rst_sync.sv ep_mnch_enc.sv ep_enc_observer.sv ep_enc_formal.sv --top ep_enc_formal
prep -top ep_enc_formal

[files]
ep_formal_power.sv
../../rtl/common/pkg/ep_common_pkg.sv
../../rtl/pkg/ep_pkg.sv
../../rtl/common/pkg/ep_assert.svh
../../rtl/common/lib/ep_rst_sync.sv
../../rtl/common/enc/ep_mnch_enc.sv
ep_enc_observer.sv
ep_enc_formal.sv
