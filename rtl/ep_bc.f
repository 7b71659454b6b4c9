common/pkg/ep_common_pkg.sv
pkg/ep_pkg.sv
pkg/ep_reg_pkg.sv
common/lib/ep_sync_2ff.sv
common/lib/ep_rst_sync.sv
common/lib/ep_sram_2048x64.sv
common/enc/ep_mnch_enc.sv
common/dec/ep_mnch_dec_filter.sv
common/dec/ep_mnch_dec_grid.sv
common/dec/ep_mnch_dec.sv
seq/ep_seq_pkg.sv
seq/ep_seq_timer.sv
seq/ep_seq_trail.sv
seq/ep_seq_stream.sv
seq/ep_seq_check.sv
seq/ep_seq_store.sv
seq/ep_seq_log.sv
seq/ep_msg_seq.sv
retry/ep_retry_decode.sv
retry/ep_retry.sv
health/ep_health.sv
sched/ep_sched_pkg.sv
sched/ep_sched_timer.sv
sched/ep_sched_span.sv
sched/ep_sched_walk.sv
sched/ep_sched_aper.sv
sched/ep_sched.sv
common/host/ep_host_first.sv
common/host/ep_host_axi.sv
host/ep_host_regs.sv
host/ep_host_ramport.sv
common/host/ep_host_arb.sv
host/ep_host_pingpong.sv
host/ep_host_end.sv
host/ep_host_log.sv
host/ep_host.sv
top/ep_bc.sv
