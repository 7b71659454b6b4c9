-I ../../../rtl/pkg
../../../rtl/pkg/ep_pkg.sv
../../../rtl/lib/ep_sync_2ff.sv
../../../rtl/dec/ep_mnch_dec_filter.sv
../../../rtl/dec/ep_mnch_dec.sv
tb_dec.sv
