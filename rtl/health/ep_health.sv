module ep_health
  import ep_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  chip_time_t                      time_i,
  input  health_cfg_t                     cfg_i,
  input  logic                            event_valid_i,
  input  health_event_t                   event_i,
  output logic                            event_ready_o,
  output logic                            busy_o,
  output logic [NumBuses-1:0][NumRts-1:0] demoted_o,
  input  logic                            host_req_i,
  input  logic                            host_restore_i,
  input  rt_addr_t                        host_rt_i,
  input  logic                            host_bus_i,
  output logic                            host_ack_o,
  output logic [3:0][31:0]                snapshot_o,
  output logic                            clear_busy_o,
  output ram_req_t                        ram_req_o,
  input  ram_rsp_t                        ram_rsp_i,
  output logic                            log_valid_o,
  output event_t                          log_o,
  input  logic                            log_ready_i
);
endmodule
