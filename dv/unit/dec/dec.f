-I ../../../rtl/common/pkg
../../../rtl/common/pkg/ep_common_pkg.sv
../../../rtl/common/lib/ep_sync_2ff.sv
../../../rtl/common/dec/ep_mnch_dec_filter.sv
../../../rtl/common/dec/ep_mnch_dec_grid.sv
../../../rtl/common/dec/ep_mnch_dec.sv
tb_dec.sv
