-I ../../../rtl/pkg
../../../rtl/pkg/ep_pkg.sv
../../../rtl/lib/ep_rst_sync.sv
../../../rtl/enc/ep_mnch_enc.sv
../../../rtl/sched/ep_sched_pkg.sv
../../../rtl/sched/ep_sched_span.sv
../../../rtl/sched/ep_sched_aper.sv
../ep_enc_observer.sv
../ep_enc_formal.sv
../ep_aper_observer.sv
../ep_aper_formal.sv
ep_enc_sva.sv
ep_enc_bench.sv
ep_aper_sva.sv
ep_aper_bench.sv
tb_formal.sv
