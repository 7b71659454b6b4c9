module ep_host
  import ep_common_pkg::*;
  import ep_pkg::*;
#(
    parameter int unsigned NumRamPorts   = 3,
    parameter int unsigned NumEventPorts = 4
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
`ifndef SYNTHESIS
    input  logic                                          raw_rst_ni,
`endif
    input  chip_time_t                                    time_i,
    input  logic                                          s_axi_awvalid_i,
    output logic                                          s_axi_awready_o,
    input  logic          [     AxiAddrW-1:0]             s_axi_awaddr_i,
    input  logic          [              2:0]             s_axi_awprot_i,
    input  logic                                          s_axi_wvalid_i,
    output logic                                          s_axi_wready_o,
    input  logic          [     AxiDataW-1:0]             s_axi_wdata_i,
    input  logic          [   AxiDataW/8-1:0]             s_axi_wstrb_i,
    output logic                                          s_axi_bvalid_o,
    input  logic                                          s_axi_bready_i,
    output logic          [              1:0]             s_axi_bresp_o,
    input  logic                                          s_axi_arvalid_i,
    output logic                                          s_axi_arready_o,
    input  logic          [     AxiAddrW-1:0]             s_axi_araddr_i,
    input  logic          [              2:0]             s_axi_arprot_i,
    output logic                                          s_axi_rvalid_o,
    input  logic                                          s_axi_rready_i,
    output logic          [     AxiDataW-1:0]             s_axi_rdata_o,
    output logic          [              1:0]             s_axi_rresp_o,
    output sched_cfg_t                                    sched_cfg_o,
    output timing_t                                       timing_o,
    output policy_table_t                                 policies_o,
    output health_cfg_t                                   health_cfg_o,
    output logic                                          push_valid_o,
    output desc_index_t                                   push_index_o,
    input  logic                                          push_ready_i,
    output logic                                          flush_o,
    input  logic          [   AperCountW-1:0]             aper_count_i,
    input  frame_t                                        frame_i,
    input  logic          [  MinorIndexW-1:0]             minor_index_i,
    input  logic                                          retry_busy_i,
    input  desc_index_t                                   pp_index_i,
    output pp_state_t                                     pp_state_o,
    input  logic                                          end_valid_i,
    input  end_report_t                                   end_i,
    output logic                                          end_ready_o,
    output logic                                          health_req_o,
    output logic                                          health_restore_o,
    output rt_addr_t                                      health_rt_o,
    output logic                                          health_bus_o,
    input  logic                                          health_ack_i,
    input  logic          [              3:0][      31:0] health_snapshot_i,
    input  logic                                          health_clear_busy_i,
    input  logic          [     NumBuses-1:0][NumRts-1:0] demoted_i,
    input  ram_req_t      [  NumRamPorts-1:0]             ram_req_i,
    output ram_rsp_t      [  NumRamPorts-1:0]             ram_rsp_o,
    input  logic          [NumEventPorts-1:0]             event_valid_i,
    input  event_t        [NumEventPorts-1:0]             event_i,
    output logic          [NumEventPorts-1:0]             event_ready_o
);

  `include "ep_assert.svh"

  localparam int unsigned RamSeq = 0;
  localparam int unsigned RamSched = 1;
  localparam int unsigned RamHealth = 2;
  localparam int unsigned BlockEnd = 3;
  localparam int unsigned BlockLog = 4;
  localparam int unsigned NumBlock = 5;
  localparam int unsigned EventEnd = NumEventPorts;
  localparam int unsigned NumSources = NumEventPorts + 1;

  // the block class priority below names the three unit ports
  if (NumRamPorts != 3) begin : g_ports_check
    $error("ep_host expects the sequencer, scheduler and health ram ports");
  end

  // axi slave
  logic                  op_write;
  logic [  AxiAddrW-1:0] op_addr;
  logic [  AxiDataW-1:0] op_wdata;
  logic [AxiDataW/8-1:0] op_wstrb;
  logic                  reg_valid;
  logic                  reg_done;
  logic                  reg_error;
  logic [  AxiDataW-1:0] reg_rdata;
  logic                  ram_valid;
  logic                  ram_done;
  logic                  ram_error;
  logic [  AxiDataW-1:0] ram_rdata;

  ep_host_axi u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
`ifndef SYNTHESIS
      .raw_rst_ni     (raw_rst_ni),
`endif
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .op_write_o     (op_write),
      .op_addr_o      (op_addr),
      .op_wdata_o     (op_wdata),
      .op_wstrb_o     (op_wstrb),
      .reg_valid_o    (reg_valid),
      .reg_done_i     (reg_done),
      .reg_error_i    (reg_error),
      .reg_rdata_i    (reg_rdata),
      .ram_valid_o    (ram_valid),
      .ram_done_i     (ram_done),
      .ram_error_i    (ram_error),
      .ram_rdata_i    (ram_rdata)
  );

  // registers and counters
  log_cfg_t                       log_cfg;
  logic                           commit_req;
  ram_addr_t                      commit_addr;
  ram_data_t                      commit_data;
  logic                           commit_gnt;
  logic                           commit_toggle_write;
  desc_index_t                    commit_toggle_index;
  logic                           commit_toggle_value;
  logic                           log_restart;
  logic                           log_rd_write;
  logic        [   LogIndexW-1:0] log_rd_value;
  logic        [   LogIndexW-1:0] log_wr_index;
  logic        [   LogIndexW-1:0] log_rd_index;
  logic        [LogOverflowW-1:0] log_overflow;
  logic                           clear_counters;
  logic                           count_completed;
  logic                           count_failed;
  logic                           count_skipped;
  logic                           count_late;
  logic                           count_overrun;

  ep_host_regs u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .op_valid_i         (reg_valid),
      .op_write_i         (op_write),
      .op_offset_i        (op_addr[$bits(ep_reg_pkg::RegId)-1:0]),
      .op_wdata_i         (op_wdata),
      .op_done_o          (reg_done),
      .op_error_o         (reg_error),
      .op_rdata_o         (reg_rdata),
      .sched_cfg_o        (sched_cfg_o),
      .timing_o           (timing_o),
      .policies_o         (policies_o),
      .health_cfg_o       (health_cfg_o),
      .log_cfg_o          (log_cfg),
      .frame_running_i    (frame_i.running),
      .frame_now_i        (frame_i.now),
      .minor_index_i      (minor_index_i),
      .retry_busy_i       (retry_busy_i),
      .aper_count_i       (aper_count_i),
      .health_clear_busy_i(health_clear_busy_i),
      .demoted_i          (demoted_i),
      .health_snapshot_i  (health_snapshot_i),
      .push_valid_o       (push_valid_o),
      .push_index_o       (push_index_o),
      .push_ready_i       (push_ready_i),
      .flush_o            (flush_o),
      .health_req_o       (health_req_o),
      .health_restore_o   (health_restore_o),
      .health_rt_o        (health_rt_o),
      .health_bus_o       (health_bus_o),
      .health_ack_i       (health_ack_i),
      .commit_req_o       (commit_req),
      .commit_addr_o      (commit_addr),
      .commit_data_o      (commit_data),
      .commit_gnt_i       (commit_gnt),
      .toggle_write_o     (commit_toggle_write),
      .toggle_index_o     (commit_toggle_index),
      .toggle_value_o     (commit_toggle_value),
      .log_restart_o      (log_restart),
      .log_rd_write_o     (log_rd_write),
      .log_rd_index_o     (log_rd_value),
      .log_wr_index_i     (log_wr_index),
      .log_rd_index_i     (log_rd_index),
      .log_overflow_i     (log_overflow),
      .clear_counters_o   (clear_counters),
      .count_completed_i  (count_completed),
      .count_failed_i     (count_failed),
      .count_skipped_i    (count_skipped),
      .count_late_i       (count_late),
      .count_overrun_i    (count_overrun)
  );

  // host ram window
  logic                         window_req;
  logic                         window_write;
  ram_addr_t                    window_addr;
  ram_data_t                    window_wdata;
  logic        [RamDataW/8-1:0] window_bytes;
  logic                         window_gnt;
  logic                         window_toggle_write;
  desc_index_t                  window_toggle_index;
  logic                         window_toggle_value;
  logic                         host_gnt;
  logic                         host_rvalid;
  ram_data_t                    host_rdata;

  ep_host_ramport u_ramport (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .op_valid_i    (ram_valid),
      .op_write_i    (op_write),
      .op_offset_i   (op_addr[RamAddrW+2:0]),
      .op_wdata_i    (op_wdata),
      .op_wstrb_i    (op_wstrb),
      .op_done_o     (ram_done),
      .op_error_o    (ram_error),
      .op_rdata_o    (ram_rdata),
      .ram_req_o     (window_req),
      .ram_write_o   (window_write),
      .ram_addr_o    (window_addr),
      .ram_wdata_o   (window_wdata),
      .ram_bytes_o   (window_bytes),
      .ram_gnt_i     (window_gnt),
      .ram_rvalid_i  (host_rvalid),
      .ram_rdata_i   (host_rdata),
      .toggle_write_o(window_toggle_write),
      .toggle_index_o(window_toggle_index),
      .toggle_value_o(window_toggle_value)
  );

  // commit and window share the host slot, one operation at a time
  logic                       host_req;
  logic                       host_write;
  ram_addr_t                  host_addr;
  ram_data_t                  host_wdata;
  logic      [RamDataW/8-1:0] host_bytes;

  always_comb begin
    if (commit_req) begin
      host_req   = 1'b1;
      host_write = 1'b1;
      host_addr  = commit_addr;
      host_wdata = commit_data;
      host_bytes = '1;
    end else begin
      host_req   = window_req;
      host_write = window_write;
      host_addr  = window_addr;
      host_wdata = window_wdata;
      host_bytes = window_bytes;
    end
  end

  assign commit_gnt = host_gnt && commit_req;
  assign window_gnt = host_gnt && window_req;

  // arbiter and sram
  ram_req_t [NumBlock-1:0] block_req;
  ram_rsp_t [NumBlock-1:0] block_rsp;

  assign block_req[0] = ram_req_i[RamSeq];
  assign block_req[1] = ram_req_i[RamHealth];
  assign block_req[2] = ram_req_i[RamSched];

  assign ram_rsp_o[RamSeq]    = block_rsp[0];
  assign ram_rsp_o[RamHealth] = block_rsp[1];
  assign ram_rsp_o[RamSched]  = block_rsp[2];

  ep_host_arb #(
      .NumBlock(NumBlock)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .block_req_i  (block_req),
      .block_rsp_o  (block_rsp),
      .host_req_i   (host_req),
      .host_write_i (host_write),
      .host_addr_i  (host_addr),
      .host_wdata_i (host_wdata),
      .host_bytes_i (host_bytes),
      .host_gnt_o   (host_gnt),
      .host_rvalid_o(host_rvalid),
      .host_rdata_o (host_rdata)
  );

  // end processing
  desc_index_t end_pp_index;
  pp_state_t   end_pp_state;
  logic        end_pp_write;
  logic        end_pp_current;
  logic        end_pp_applied;
  logic        end_event_valid;
  event_t      end_event;
  logic        end_event_ready;

  ep_host_end u_end (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .end_valid_i  (end_valid_i),
      .end_i        (end_i),
      .end_ready_o  (end_ready_o),
      .pp_index_o   (end_pp_index),
      .pp_state_i   (end_pp_state),
      .pp_write_o   (end_pp_write),
      .pp_current_o (end_pp_current),
      .pp_applied_o (end_pp_applied),
      .ram_req_o    (block_req[BlockEnd]),
      .ram_rsp_i    (block_rsp[BlockEnd]),
      .event_valid_o(end_event_valid),
      .event_o      (end_event),
      .event_ready_i(end_event_ready),
      .completed_o  (count_completed),
      .failed_o     (count_failed),
      .skipped_o    (count_skipped)
  );

  // ping-pong state
  ep_host_pingpong u_pingpong (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_index_i(pp_index_i),
      .lookup_state_o(pp_state_o),
      .end_index_i   (end_pp_index),
      .end_state_o   (end_pp_state),
      .end_write_i   (end_pp_write),
      .end_current_i (end_pp_current),
      .end_applied_i (end_pp_applied),
      .toggle_write_i(commit_toggle_write || window_toggle_write),
      .toggle_index_i(commit_toggle_write ? commit_toggle_index : window_toggle_index),
      .toggle_value_i(commit_toggle_write ? commit_toggle_value : window_toggle_value)
  );

  // event log
  logic   [NumSources-1:0] source_valid;
  event_t [NumSources-1:0] source_event;
  logic   [NumSources-1:0] source_ready;

  assign source_valid = {end_event_valid, event_valid_i};
  assign source_event = {end_event, event_i};
  assign event_ready_o = source_ready[NumEventPorts-1:0];
  assign end_event_ready = source_ready[EventEnd];

  ep_host_log #(
      .NumSources(NumSources)
  ) u_log (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .event_valid_i   (source_valid),
      .event_i         (source_event),
      .event_ready_o   (source_ready),
      .cfg_i           (log_cfg),
      .restart_i       (log_restart),
      .rd_write_i      (log_rd_write),
      .rd_index_i      (log_rd_value),
      .clear_overflow_i(clear_counters),
      .wr_index_o      (log_wr_index),
      .rd_index_o      (log_rd_index),
      .overflow_o      (log_overflow),
      .late_o          (count_late),
      .overrun_o       (count_overrun),
      .ram_req_o       (block_req[BlockLog]),
      .ram_rsp_i       (block_rsp[BlockLog])
  );

  // inputs read by no logic here
  logic unused;
  assign unused = ^{s_axi_awprot_i, s_axi_arprot_i, frame_i.tick, frame_i.frame, end_i.aperiodic,
                    op_addr[AxiAddrW-1:RamAddrW+3]};

  for (genvar i = 0; i < NumRamPorts; i++) begin : g_port_check
    `EP_ASSERT(RamReqHeld_A,
               ram_req_i[i].req && !ram_rsp_o[i].gnt |=> ram_req_i[i].req && $stable(ram_req_i[i]))
  end
  `EP_ASSERT(HostSlotExclusive_A, !(commit_req && window_req))
  `EP_ASSERT(ToggleExclusive_A, !(commit_toggle_write && window_toggle_write))

endmodule
