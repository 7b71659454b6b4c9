-I ../../../rtl/pkg
../../../rtl/pkg/ep_pkg.sv
../../../rtl/lib/ep_rst_sync.sv
../../../rtl/enc/ep_mnch_enc.sv
../../../rtl/sched/ep_sched_pkg.sv
../../../rtl/sched/ep_sched_span.sv
../../../rtl/sched/ep_sched_aper.sv
../../../rtl/lib/ep_sram_2048x64.sv
../../../rtl/host/ep_host_first.sv
../../../rtl/host/ep_host_arb.sv
../ep_enc_observer.sv
../ep_enc_formal.sv
../ep_aper_observer.sv
../ep_aper_formal.sv
../ep_arb_observer.sv
../ep_arb_formal.sv
ep_enc_sva.sv
ep_enc_bench.sv
ep_aper_sva.sv
ep_aper_bench.sv
ep_arb_sva.sv
ep_arb_bench.sv
tb_formal.sv
