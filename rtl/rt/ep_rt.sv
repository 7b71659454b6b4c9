`include "ep_assert.svh"

module ep_rt
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    output logic       [  NumBuses-1:0] tx_p_o,
    output logic       [  NumBuses-1:0] tx_n_o,
    output logic       [  NumBuses-1:0] tx_inh_o,
    input  logic       [  NumBuses-1:0] rx_p_i,
    input  logic       [  NumBuses-1:0] rx_n_i,
    input  rt_addr_t                    rt_addr_i,
    input  logic                        rt_addr_par_i,
    input  logic                        s_axi_awvalid_i,
    output logic                        s_axi_awready_o,
    input  logic       [  AxiAddrW-1:0] s_axi_awaddr_i,
    input  logic       [           2:0] s_axi_awprot_i,
    input  logic                        s_axi_wvalid_i,
    output logic                        s_axi_wready_o,
    input  logic       [  AxiDataW-1:0] s_axi_wdata_i,
    input  logic       [AxiDataW/8-1:0] s_axi_wstrb_i,
    output logic                        s_axi_bvalid_o,
    input  logic                        s_axi_bready_i,
    output logic       [           1:0] s_axi_bresp_o,
    input  logic                        s_axi_arvalid_i,
    output logic                        s_axi_arready_o,
    input  logic       [  AxiAddrW-1:0] s_axi_araddr_i,
    input  logic       [           2:0] s_axi_arprot_i,
    output logic                        s_axi_rvalid_o,
    input  logic                        s_axi_rready_i,
    output logic       [  AxiDataW-1:0] s_axi_rdata_o,
    output logic       [           1:0] s_axi_rresp_o,
    input  chip_time_t                  chip_time_i,
    output logic                        irq_o,
    output logic                        sync_o
);

  localparam int unsigned StrapBits = $bits(rt_addr_t) + 1;

  // reset
  logic rst_n;

  ep_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // address straps, parity in the top bit
  logic [StrapBits-1:0] straps_raw;
  logic [StrapBits-1:0] straps;

  assign straps_raw = {rt_addr_par_i, rt_addr_i};

  for (genvar i = 0; i < StrapBits; i++) begin : g_strap
    ep_sync_2ff u_sync (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .d_i   (straps_raw[i]),
        .q_o   (straps[i])
    );
  end

  // configuration and state
  rt_cfg_t                                cfg;
  rt_state_t                              state;

  // command unit to message engine
  logic          [NumBuses-1:0]           supersede;
  logic                                   cmd_valid;
  rt_cmd_t                                cmd;
  logic                                   second_valid;
  rt_second_t                             second;

  // message engine to buffer manager
  logic                                   buf_start_valid;
  rt_buf_start_t                          buf_start;
  logic                                   buf_start_done;
  word_addr_t                             buf_start_addr;
  logic                                   buf_rx_valid;
  logic          [        15:0]           buf_rx_data;
  logic                                   buf_tx_valid;
  logic          [        15:0]           buf_tx_data;
  logic                                   buf_tx_ready;
  logic                                   buf_end_valid;
  logic                                   buf_end_commit;
  logic                                   buf_end_done;

  // ends, interrupt causes and lock
  logic                                   end_valid;
  rt_end_t                                end_report;
  logic                                   end_ready;
  logic                                   failsafe;
  logic                                   reset_rt;
  logic                                   lock_valid;
  logic          [AxiDataW-1:0]           lock_value;
  logic                                   lock_done;

  // ram ports
  ram_req_t                               cmd_ram_req;
  ram_rsp_t                               cmd_ram_rsp;
  ram_req_t                               buf_ram_req;
  ram_rsp_t                               buf_ram_rsp;

  // encoders and decoders
  logic          [NumBuses-1:0]           enc_valid;
  tx_word_t                               enc_word;
  logic                                   enc_first;
  logic          [NumBuses-1:0]           enc_ready;
  logic          [NumBuses-1:0]           enc_abort;
  logic          [NumBuses-1:0]           enc_stop;
  logic          [NumBuses-1:0]           enc_hold;
  logic          [NumBuses-1:0]           enc_started;
  logic          [NumBuses-1:0]           enc_active;
  logic          [NumBuses-1:0]           enc_end;
  logic          [NumBuses-1:0]           enc_failsafe;
  logic          [NumBuses-1:0]           enc_gap_expired;
  logic          [NumBuses-1:0]           enc_mid_parity;
  logic          [NumBuses-1:0][GapW-1:0] enc_gap_left;

  logic          [NumBuses-1:0]           dec_blank;
  logic          [NumBuses-1:0]           dec_sync_valid;
  sync_e         [NumBuses-1:0]           dec_sync_type;
  chip_time_t    [NumBuses-1:0]           dec_sync_tag;
  logic          [NumBuses-1:0]           dec_word_valid;
  rx_word_t      [NumBuses-1:0]           dec_word;
  logic          [NumBuses-1:0]           dec_hold;
  logic          [NumBuses-1:0]           dec_receiving;
  logic          [NumBuses-1:0]           dec_end;

  // replies start as soon as the engine offers them, with no gap of their own
  target_t                                enc_target;
  frame_t                                 enc_frame;

  always_comb begin
    enc_target      = '0;
    enc_target.asap = 1'b1;
  end

  assign enc_frame = '0;

  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_bus
    ep_mnch_enc u_enc (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .out_rst_ni      (rst_ni),
        .frame_i         (enc_frame),
        .gap_i           (GapW'(RtGapClks)),
        .failsafe_i      (FailsafeW'(RtFailsafeClks)),
        .word_valid_i    (enc_valid[bus]),
        .word_i          (enc_word),
        .word_first_i    (enc_first),
        .target_i        (enc_target),
        .word_ready_o    (enc_ready[bus]),
        .abort_i         (enc_abort[bus]),
        .stop_i          (enc_stop[bus]),
        .hold_i          (enc_hold[bus]),
        .gap_restart_i   (enc_end[bus] | enc_failsafe[bus]),
        .gap_restart_rx_i(dec_end[bus]),
        .gap_expired_o   (enc_gap_expired[bus]),
        .gap_left_o      (enc_gap_left[bus]),
        .started_o       (enc_started[bus]),
        .mid_parity_o    (enc_mid_parity[bus]),
        .active_o        (enc_active[bus]),
        .end_o           (enc_end[bus]),
        .failsafe_trip_o (enc_failsafe[bus]),
        .tx_p_o          (tx_p_o[bus]),
        .tx_n_o          (tx_n_o[bus]),
        .tx_inh_o        (tx_inh_o[bus])
    );

    ep_mnch_dec u_dec (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .time_i      (chip_time_i),
        .rx_p_i      (rx_p_i[bus]),
        .rx_n_i      (rx_n_i[bus]),
        .blank_i     (dec_blank[bus]),
        .sync_valid_o(dec_sync_valid[bus]),
        .sync_type_o (dec_sync_type[bus]),
        .sync_tag_o  (dec_sync_tag[bus]),
        .word_valid_o(dec_word_valid[bus]),
        .word_o      (dec_word[bus]),
        .hold_o      (dec_hold[bus]),
        .receiving_o (dec_receiving[bus]),
        .end_o       (dec_end[bus])
    );
  end

  ep_rt_cmd u_cmd (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .dec_word_valid_i(dec_word_valid),
      .dec_word_i      (dec_word),
      .supersede_o     (supersede),
      .cmd_valid_o     (cmd_valid),
      .cmd_o           (cmd),
      .second_valid_o  (second_valid),
      .second_o        (second),
      .ram_req_o       (cmd_ram_req),
      .ram_rsp_i       (cmd_ram_rsp)
  );

  ep_rt_msg u_msg (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .time_i           (chip_time_i),
      .cfg_i            (cfg),
      .state_o          (state),
      .supersede_i      (supersede),
      .cmd_valid_i      (cmd_valid),
      .cmd_i            (cmd),
      .second_valid_i   (second_valid),
      .second_i         (second),
      .dec_sync_valid_i (dec_sync_valid),
      .dec_sync_tag_i   (dec_sync_tag),
      .dec_word_valid_i (dec_word_valid),
      .dec_word_i       (dec_word),
      .dec_hold_i       (dec_hold),
      .dec_receiving_i  (dec_receiving),
      .dec_blank_o      (dec_blank),
      .enc_valid_o      (enc_valid),
      .enc_word_o       (enc_word),
      .enc_first_o      (enc_first),
      .enc_ready_i      (enc_ready),
      .enc_abort_o      (enc_abort),
      .enc_stop_o       (enc_stop),
      .enc_hold_o       (enc_hold),
      .enc_started_i    (enc_started),
      .enc_mid_parity_i (enc_mid_parity),
      .enc_active_i     (enc_active),
      .enc_end_i        (enc_end),
      .enc_failsafe_i   (enc_failsafe),
      .buf_start_valid_o(buf_start_valid),
      .buf_start_o      (buf_start),
      .buf_start_done_i (buf_start_done),
      .buf_start_addr_i (buf_start_addr),
      .buf_rx_valid_o   (buf_rx_valid),
      .buf_rx_data_o    (buf_rx_data),
      .buf_tx_valid_i   (buf_tx_valid),
      .buf_tx_data_i    (buf_tx_data),
      .buf_tx_ready_o   (buf_tx_ready),
      .buf_end_valid_o  (buf_end_valid),
      .buf_end_commit_o (buf_end_commit),
      .buf_end_done_i   (buf_end_done),
      .end_valid_o      (end_valid),
      .end_o            (end_report),
      .end_ready_i      (end_ready),
      .failsafe_o       (failsafe),
      .reset_rt_o       (reset_rt),
      .sync_o           (sync_o)
  );

  ep_rt_buf u_buf (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .start_valid_i(buf_start_valid),
      .start_i      (buf_start),
      .start_done_o (buf_start_done),
      .start_addr_o (buf_start_addr),
      .rx_valid_i   (buf_rx_valid),
      .rx_data_i    (buf_rx_data),
      .tx_valid_o   (buf_tx_valid),
      .tx_data_o    (buf_tx_data),
      .tx_ready_i   (buf_tx_ready),
      .end_valid_i  (buf_end_valid),
      .end_commit_i (buf_end_commit),
      .end_done_o   (buf_end_done),
      .lock_valid_i (lock_valid),
      .lock_value_i (lock_value),
      .lock_done_o  (lock_done),
      .ram_req_o    (buf_ram_req),
      .ram_rsp_i    (buf_ram_rsp)
  );

  ep_rt_host u_host (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
`ifndef SYNTHESIS
      .raw_rst_ni     (rst_ni),
`endif
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awprot_i (s_axi_awprot_i),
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
      .s_axi_arprot_i (s_axi_arprot_i),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .straps_i       (straps),
      .cfg_o          (cfg),
      .state_i        (state),
      .end_valid_i    (end_valid),
      .end_i          (end_report),
      .end_ready_o    (end_ready),
      .failsafe_i     (failsafe),
      .reset_rt_i     (reset_rt),
      .lock_valid_o   (lock_valid),
      .lock_value_o   (lock_value),
      .lock_done_i    (lock_done),
      .cmd_ram_req_i  (cmd_ram_req),
      .cmd_ram_rsp_o  (cmd_ram_rsp),
      .buf_ram_req_i  (buf_ram_req),
      .buf_ram_rsp_o  (buf_ram_rsp),
      .irq_o          (irq_o)
  );

  // outputs of the shared units that the remote terminal does not use
  logic unused_enc;
  logic unused_dec;
  assign unused_enc = ^{enc_gap_expired, enc_gap_left};
  assign unused_dec = ^{dec_sync_type};

  // invariants
`ifndef SYNTHESIS
  localparam int unsigned OpenWatchW = 17;
  localparam int unsigned OverlapWatchW = 8;

  logic [     NumBuses-1:0] tx_on;
  logic [     NumBuses-1:0] tx_on_q;
  logic [     NumBuses-1:0] tx_starts;
  logic                     end_taken;
  logic [              1:0] open_q;
  logic [   OpenWatchW-1:0] open_age_q;
  logic [OverlapWatchW-1:0] overlap_age_q;

  assign tx_on     = ~tx_inh_o;
  assign tx_starts = tx_on & ~tx_on_q;
  assign end_taken = end_valid && end_ready;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tx_on_q <= '0;
    end else begin
      tx_on_q <= tx_on;
    end
  end

  // commands without their end; a sender's broadcast receive that is still
  // waiting at the transmit command's hand-over is dropped with no end, but one
  // already ended by a command on the other bus has had its end
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 2'(cmd_valid) - 2'(end_taken) - 2'(u_msg.drop);
    end
  end

  // a message lasts far less than 2 ** 17 clocks, and two are open only while one is ending
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      open_age_q    <= '0;
      overlap_age_q <= '0;
    end else begin
      open_age_q    <= (open_q != '0) ? open_age_q + 1'b1 : '0;
      overlap_age_q <= (open_q > 2'd1) ? overlap_age_q + 1'b1 : '0;
    end
  end

  `EP_ASSERT(OneTransmitter_A, !(tx_on[0] && tx_on[1]), clk_i, rst_n)
  `EP_ASSERT(NotWhileDisabled_A, !cfg.enable |=> ##1 tx_inh_o == '1, clk_i, rst_n)
  `EP_ASSERT(EndNeedsCommand_A, end_taken |-> open_q != '0 || cmd_valid, clk_i, rst_n)
  `EP_ASSERT(OpenBounded_A, open_q <= 2'd2, clk_i, rst_n)
  `EP_ASSERT(EndsInTime_A, open_age_q != '1, clk_i, rst_n)
  `EP_ASSERT(OverlapShort_A, overlap_age_q != '1, clk_i, rst_n)
  `EP_COVER(BothBusesCommand_C, supersede == '1, clk_i, rst_n)

  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_bus_check
    `EP_ASSERT(NotShutDown_A, tx_on[bus] |-> !state.shutdown[bus], clk_i, rst_n)
    `EP_ASSERT(LineQuietAtStart_A, tx_starts[bus] |-> !$past(dec_receiving[bus]), clk_i, rst_n)
    `EP_COVER(Transmit_C, tx_starts[bus], clk_i, rst_n)
  end
`endif

endmodule
