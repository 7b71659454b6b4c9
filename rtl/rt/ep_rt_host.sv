module ep_rt_host
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
  import ep_rt_reg_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
`ifndef SYNTHESIS
    input  logic                           raw_rst_ni,
`endif
    input  logic                           s_axi_awvalid_i,
    output logic                           s_axi_awready_o,
    input  logic      [      AxiAddrW-1:0] s_axi_awaddr_i,
    input  logic      [               2:0] s_axi_awprot_i,
    input  logic                           s_axi_wvalid_i,
    output logic                           s_axi_wready_o,
    input  logic      [      AxiDataW-1:0] s_axi_wdata_i,
    input  logic      [    AxiDataW/8-1:0] s_axi_wstrb_i,
    output logic                           s_axi_bvalid_o,
    input  logic                           s_axi_bready_i,
    output logic      [               1:0] s_axi_bresp_o,
    input  logic                           s_axi_arvalid_i,
    output logic                           s_axi_arready_o,
    input  logic      [      AxiAddrW-1:0] s_axi_araddr_i,
    input  logic      [               2:0] s_axi_arprot_i,
    output logic                           s_axi_rvalid_o,
    input  logic                           s_axi_rready_i,
    output logic      [      AxiDataW-1:0] s_axi_rdata_o,
    output logic      [               1:0] s_axi_rresp_o,
    input  logic      [$bits(rt_addr_t):0] straps_i,
    output rt_cfg_t                        cfg_o,
    input  rt_state_t                      state_i,
    input  logic                           end_valid_i,
    input  rt_end_t                        end_i,
    output logic                           end_ready_o,
    input  logic                           failsafe_i,
    input  logic                           reset_rt_i,
    output logic                           lock_valid_o,
    output logic      [      AxiDataW-1:0] lock_value_o,
    input  logic                           lock_done_i,
    input  ram_req_t                       cmd_ram_req_i,
    output ram_rsp_t                       cmd_ram_rsp_o,
    input  ram_req_t                       buf_ram_req_i,
    output ram_rsp_t                       buf_ram_rsp_o,
    output logic                           irq_o
);

  `include "ep_assert.svh"

  // block requesters, first served first
  localparam int unsigned BlockInit = 0;
  localparam int unsigned BlockCmd = 1;
  localparam int unsigned BlockBuf = 2;
  localparam int unsigned BlockLog = 3;
  localparam int unsigned NumBlock = 4;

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

  // registers, counters and interrupt
  logic                      init_busy;
  logic [   RtLogIndexW-1:0] log_base;
  logic [    RtLogSizeW-1:0] log_size;
  logic                      log_restart;
  logic                      log_rd_write;
  logic [   RtLogIndexW-1:0] log_rd_value;
  logic [   RtLogIndexW-1:0] log_wr_index;
  logic [   RtLogIndexW-1:0] log_rd_index;
  logic [RtLogOverflowW-1:0] log_overflow;
  logic                      clear_counters;
  logic                      count_valid;
  logic                      count_error;
  logic                      count_illegal;
  logic                      count_superseded;
  logic                      cause_log;
  logic                      cause_overflow;
  logic [   RtIrqCauses-1:0] causes;

  assign causes[RtIrqLogBit]      = cause_log;
  assign causes[RtIrqOverflowBit] = cause_overflow;
  assign causes[RtIrqFailsafeBit] = failsafe_i;
  assign causes[RtIrqResetRtBit]  = reset_rt_i;

  ep_rt_host_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .op_valid_i        (reg_valid),
      .op_write_i        (op_write),
      .op_offset_i       (op_addr[$bits(RtRegId)-1:0]),
      .op_wdata_i        (op_wdata),
      .op_wstrb_i        (op_wstrb),
      .op_done_o         (reg_done),
      .op_error_o        (reg_error),
      .op_rdata_o        (reg_rdata),
      .straps_i          (straps_i),
      .init_busy_i       (init_busy),
      .state_i           (state_i),
      .cfg_o             (cfg_o),
      .lock_valid_o      (lock_valid_o),
      .lock_value_o      (lock_value_o),
      .lock_done_i       (lock_done_i),
      .log_base_o        (log_base),
      .log_size_o        (log_size),
      .log_restart_o     (log_restart),
      .log_rd_write_o    (log_rd_write),
      .log_rd_index_o    (log_rd_value),
      .log_wr_index_i    (log_wr_index),
      .log_rd_index_i    (log_rd_index),
      .log_overflow_i    (log_overflow),
      .clear_counters_o  (clear_counters),
      .count_valid_i     (count_valid),
      .count_error_i     (count_error),
      .count_illegal_i   (count_illegal),
      .count_superseded_i(count_superseded),
      .cause_i           (causes),
      .irq_o             (irq_o)
  );

  // host ram window
  logic                       host_req;
  logic                       host_write;
  ram_addr_t                  host_addr;
  ram_data_t                  host_wdata;
  logic      [RamDataW/8-1:0] host_bytes;
  logic                       host_gnt;
  logic                       host_rvalid;
  ram_data_t                  host_rdata;

  ep_rt_host_ramport u_ramport (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .op_valid_i  (ram_valid),
      .op_write_i  (op_write),
      .op_offset_i (op_addr[RamAddrW+2:0]),
      .op_wdata_i  (op_wdata),
      .op_wstrb_i  (op_wstrb),
      .op_done_o   (ram_done),
      .op_error_o  (ram_error),
      .op_rdata_o  (ram_rdata),
      .ram_req_o   (host_req),
      .ram_write_o (host_write),
      .ram_addr_o  (host_addr),
      .ram_wdata_o (host_wdata),
      .ram_bytes_o (host_bytes),
      .ram_gnt_i   (host_gnt),
      .ram_rvalid_i(host_rvalid),
      .ram_rdata_i (host_rdata)
  );

  // arbiter and sram
  ram_req_t [NumBlock-1:0] block_req;
  ram_rsp_t [NumBlock-1:0] block_rsp;

  assign block_req[BlockCmd] = cmd_ram_req_i;
  assign block_req[BlockBuf] = buf_ram_req_i;
  assign cmd_ram_rsp_o       = block_rsp[BlockCmd];
  assign buf_ram_rsp_o       = block_rsp[BlockBuf];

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

  // post-reset pass
  ep_rt_host_init u_init (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .busy_o   (init_busy),
      .ram_req_o(block_req[BlockInit]),
      .ram_rsp_i(block_rsp[BlockInit])
  );

  // event log and end counters
  ep_rt_host_log u_log (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .end_valid_i       (end_valid_i),
      .end_i             (end_i),
      .end_ready_o       (end_ready_o),
      .base_i            (log_base),
      .size_i            (log_size),
      .restart_i         (log_restart),
      .rd_write_i        (log_rd_write),
      .rd_index_i        (log_rd_value),
      .clear_overflow_i  (clear_counters),
      .wr_index_o        (log_wr_index),
      .rd_index_o        (log_rd_index),
      .overflow_o        (log_overflow),
      .count_valid_o     (count_valid),
      .count_error_o     (count_error),
      .count_illegal_o   (count_illegal),
      .count_superseded_o(count_superseded),
      .cause_log_o       (cause_log),
      .cause_overflow_o  (cause_overflow),
      .ram_req_o         (block_req[BlockLog]),
      .ram_rsp_i         (block_rsp[BlockLog])
  );

  // inputs read by no logic here
  logic unused;
  assign unused = ^{s_axi_awprot_i, s_axi_arprot_i, op_addr[AxiAddrW-1:RamAddrW+3]};

  `EP_ASSERT(CmdRamReqHeld_A,
             cmd_ram_req_i.req && !cmd_ram_rsp_o.gnt |=> cmd_ram_req_i.req && $stable(cmd_ram_req_i
                                                                                         ))
  `EP_ASSERT(BufRamReqHeld_A,
             buf_ram_req_i.req && !buf_ram_rsp_o.gnt |=> buf_ram_req_i.req && $stable(buf_ram_req_i
                                                                                         ))
  `EP_ASSERT(NoBusRamBeforeInit_A, init_busy |-> !cmd_ram_req_i.req && !buf_ram_req_i.req)
  `EP_ASSERT(NoEnableBeforeInit_A, init_busy |-> !cfg_o.enable)
  `EP_COVER(HostDuringInit_C, init_busy && host_req)

endmodule
