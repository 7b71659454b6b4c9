-I../../../../rtl/common/pkg
../../../../rtl/common/pkg/ep_common_pkg.sv
../../../../rtl/lockstep/ep_lockstep_pkg.sv
../../../../rtl/common/host/ep_host_axi.sv
../../../../rtl/lockstep/ep_lockstep_host_log.sv
../../../../rtl/lockstep/ep_lockstep_host.sv
tb_ep_lockstep_host.sv
