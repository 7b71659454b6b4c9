-I ../../../rtl/pkg
../../../rtl/pkg/ep_pkg.sv
../../../rtl/lib/ep_rst_sync.sv
../../../rtl/enc/ep_mnch_enc.sv
../ep_enc_observer.sv
../ep_enc_formal.sv
ep_enc_sva.sv
ep_enc_bench.sv
tb_formal.sv
