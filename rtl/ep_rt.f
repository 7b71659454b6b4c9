common/pkg/ep_common_pkg.sv
rt/ep_rt_pkg.sv
rt/ep_rt_reg_pkg.sv
common/lib/ep_sync_2ff.sv
common/lib/ep_rst_sync.sv
common/lib/ep_sram_2048x64.sv
common/enc/ep_mnch_enc.sv
common/dec/ep_mnch_dec_filter.sv
common/dec/ep_mnch_dec_grid.sv
common/dec/ep_mnch_dec.sv
common/host/ep_host_first.sv
common/host/ep_host_axi.sv
common/host/ep_host_arb.sv
rt/ep_rt_cmd.sv
rt/ep_rt_msg_timer.sv
rt/ep_rt_msg_status.sv
rt/ep_rt_msg_end.sv
rt/ep_rt_msg_xfer.sv
rt/ep_rt_msg_phase.sv
rt/ep_rt_msg.sv
rt/ep_rt_buf_state.sv
rt/ep_rt_buf_data.sv
rt/ep_rt_buf.sv
rt/ep_rt_host_regs.sv
rt/ep_rt_host_ramport.sv
rt/ep_rt_host_init.sv
rt/ep_rt_host_log.sv
rt/ep_rt_host.sv
rt/ep_rt.sv
