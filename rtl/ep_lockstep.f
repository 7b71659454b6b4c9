common/pkg/ep_common_pkg.sv
lockstep/ep_lockstep_pkg.sv
common/lib/ep_rst_sync.sv
common/host/ep_host_axi.sv
lockstep/ep_lockstep_replay.sv
lockstep/ep_lockstep_compare.sv
lockstep/ep_lockstep_fetch.sv
lockstep/ep_lockstep_store.sv
lockstep/ep_lockstep_data.sv
lockstep/ep_lockstep_secded.sv
lockstep/ep_lockstep_slots.sv
lockstep/ep_lockstep_ckpt.sv
lockstep/ep_lockstep_host_log.sv
lockstep/ep_lockstep_host.sv
lockstep/ep_lockstep.sv
