-I ../../../rtl/common/pkg
-F ../../../rtl/ep_bc.f
../ep_formal_power.sv
../ep_enc_observer.sv
../ep_enc_formal.sv
../ep_aper_observer.sv
../ep_aper_formal.sv
../ep_arb_observer.sv
../ep_arb_formal.sv
../ep_retry_observer.sv
../ep_retry_formal.sv
../ep_log_observer.sv
../ep_log_event_observer.sv
../ep_log_formal.sv
ep_enc_sva.sv
ep_enc_bench.sv
ep_aper_sva.sv
ep_aper_bench.sv
ep_arb_sva.sv
ep_arb_bench.sv
ep_retry_sva.sv
ep_retry_bench.sv
ep_log_sva.sv
ep_log_bench.sv
../../../rtl/rt/ep_rt_pkg.sv
../../../rtl/rt/ep_rt_buf_state.sv
../../../rtl/rt/ep_rt_buf_data.sv
../../../rtl/rt/ep_rt_buf.sv
../rt_buf_observer.sv
../rt_buf_formal.sv
rt_buf_sva.sv
rt_buf_bench.sv
../../../rtl/rt/ep_rt_cmd.sv
../../../rtl/rt/ep_rt_msg_timer.sv
../../../rtl/rt/ep_rt_msg_phase.sv
../../../rtl/rt/ep_rt_msg_xfer.sv
../../../rtl/rt/ep_rt_msg_status.sv
../../../rtl/rt/ep_rt_msg_end.sv
../../../rtl/rt/ep_rt_msg.sv
../rt_msg_observer.sv
../rt_msg_formal.sv
rt_msg_sva.sv
rt_msg_bench.sv
tb_formal.sv
