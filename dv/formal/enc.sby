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
read_slang -DSYNTHESIS -DFORMAL -I. ep_pkg.sv ep_formal_power.sv ep_rst_sync.sv ep_mnch_enc.sv ep_enc_observer.sv ep_enc_formal.sv --top ep_enc_formal
prep -top ep_enc_formal

[files]
ep_formal_power.sv
../../rtl/pkg/ep_pkg.sv
../../rtl/pkg/ep_assert.svh
../../rtl/lib/ep_rst_sync.sv
../../rtl/enc/ep_mnch_enc.sv
ep_enc_observer.sv
ep_enc_formal.sv
