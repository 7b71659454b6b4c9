[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -I. ep_common_pkg.sv ep_pkg.sv ep_formal_power.sv ep_host_first.sv ep_sram_2048x64.sv ep_macro_formal.sv ep_host_arb.sv ep_arb_observer.sv ep_arb_formal.sv --top ep_arb_formal
prep -top ep_arb_formal

[files]
ep_formal_power.sv
../../rtl/common/pkg/ep_common_pkg.sv
../../rtl/pkg/ep_pkg.sv
../../rtl/common/pkg/ep_assert.svh
../../rtl/common/lib/ep_sram_2048x64.sv
../../rtl/common/host/ep_host_first.sv
../../rtl/common/host/ep_host_arb.sv
ep_macro_formal.sv
ep_arb_observer.sv
ep_arb_formal.sv
