`include "ep_assert.svh"

module ep_bc
  import ep_common_pkg::*;
  import ep_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  output logic       [NumBuses-1:0]   tx_p_o,
  output logic       [NumBuses-1:0]   tx_n_o,
  output logic       [NumBuses-1:0]   tx_inh_o,
  input  logic       [NumBuses-1:0]   rx_p_i,
  input  logic       [NumBuses-1:0]   rx_n_i,
  input  logic                        s_axi_awvalid_i,
  output logic                        s_axi_awready_o,
  input  logic       [AxiAddrW-1:0]   s_axi_awaddr_i,
  input  logic       [2:0]            s_axi_awprot_i,
  input  logic                        s_axi_wvalid_i,
  output logic                        s_axi_wready_o,
  input  logic       [AxiDataW-1:0]   s_axi_wdata_i,
  input  logic       [AxiDataW/8-1:0] s_axi_wstrb_i,
  output logic                        s_axi_bvalid_o,
  input  logic                        s_axi_bready_i,
  output logic       [1:0]            s_axi_bresp_o,
  input  logic                        s_axi_arvalid_i,
  output logic                        s_axi_arready_o,
  input  logic       [AxiAddrW-1:0]   s_axi_araddr_i,
  input  logic       [2:0]            s_axi_arprot_i,
  output logic                        s_axi_rvalid_o,
  input  logic                        s_axi_rready_i,
  output logic       [AxiDataW-1:0]   s_axi_rdata_o,
  output logic       [1:0]            s_axi_rresp_o,
  input  chip_time_t                  chip_time_i,
  input  logic                        sync_i
);

  localparam int unsigned RamSeq = 0;
  localparam int unsigned RamSched = 1;
  localparam int unsigned RamHealth = 2;
  localparam int unsigned NumRamPorts = 3;

  localparam int unsigned EventSeq = 0;
  localparam int unsigned EventRetry = 1;
  localparam int unsigned EventSched = 2;
  localparam int unsigned EventHealth = 3;
  localparam int unsigned NumEventPorts = 4;

  // reset
  logic rst_n;

  ep_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // configuration and time base
  sched_cfg_t sched_cfg;
  timing_t timing;
  policy_table_t policies;
  health_cfg_t health_cfg;
  frame_t frame;
  logic [MinorIndexW-1:0] minor_index;

  // ram ports
  ram_req_t [NumRamPorts-1:0] ram_req;
  ram_rsp_t [NumRamPorts-1:0] ram_rsp;

  // event ports
  logic [NumEventPorts-1:0] event_valid;
  event_t [NumEventPorts-1:0] event_data;
  logic [NumEventPorts-1:0] event_ready;

  // scheduler to retry engine
  logic offer_valid;
  offer_t offer;
  logic offer_ready;
  logic withdraw;
  logic withdraw_requeue;
  logic retry_busy;
  logic message_started;
  logic withdrawn;

  // aperiodic queue
  logic push_valid;
  desc_index_t push_index;
  logic push_ready;
  logic flush;
  logic [AperCountW-1:0] aper_count;

  // retry engine to sequencer
  logic arm_valid;
  attempt_t arm;
  logic arm_ready;
  logic abort;
  logic aborted;
  logic attempt_started;
  logic done_valid;
  attempt_result_t done;

  // ends, ping-pong and health
  logic end_valid;
  end_report_t end_report;
  logic end_ready;
  desc_index_t pp_index;
  pp_state_t pp_state;
  logic health_valid;
  health_event_t health_event;
  logic health_ready;
  logic health_busy;
  logic [NumBuses-1:0][NumRts-1:0] demoted;
  logic health_req;
  logic health_restore;
  rt_addr_t health_rt;
  logic health_bus;
  logic health_ack;
  logic [3:0][31:0] health_snapshot;
  logic health_clear_busy;

  // encoders and decoders
  logic [NumBuses-1:0] enc_valid;
  tx_word_t enc_word;
  logic enc_first;
  target_t enc_target;
  timing_t enc_timing;
  logic [NumBuses-1:0] enc_ready;
  logic [NumBuses-1:0] enc_abort;
  logic [NumBuses-1:0] enc_started;
  logic [NumBuses-1:0] enc_mid_parity;
  logic [NumBuses-1:0] enc_active;
  logic [NumBuses-1:0] enc_end;
  logic [NumBuses-1:0] enc_failsafe;
  logic [NumBuses-1:0] enc_gap_expired;
  logic [NumBuses-1:0][GapW-1:0] enc_gap_left;

  logic [NumBuses-1:0] dec_sync_valid;
  sync_e [NumBuses-1:0] dec_sync_type;
  chip_time_t [NumBuses-1:0] dec_sync_tag;
  logic [NumBuses-1:0] dec_word_valid;
  rx_word_t [NumBuses-1:0] dec_word;
  logic [NumBuses-1:0] dec_hold;
  logic [NumBuses-1:0] dec_receiving;
  logic [NumBuses-1:0] dec_end;

  logic deadline;
  logic seq_hold;
  logic gap_restart;
  logic gap_restart_rx;
  logic start_hold;

  // both gap timers restart on the same events, so they agree
  assign gap_restart = |enc_end | |enc_failsafe | deadline;
  assign gap_restart_rx = |dec_end;
  assign start_hold = |dec_hold | seq_hold;

  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_bus
    ep_mnch_enc u_enc (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .out_rst_ni      (rst_ni),
      .frame_i         (frame),
      .gap_i           (enc_timing.gap),
      .failsafe_i      (enc_timing.failsafe),
      .word_valid_i    (enc_valid[bus]),
      .word_i          (enc_word),
      .word_first_i    (enc_first),
      .target_i        (enc_target),
      .word_ready_o    (enc_ready[bus]),
      .abort_i         (enc_abort[bus]),
      .stop_i          (1'b0),
      .hold_i          (start_hold),
      .gap_restart_i   (gap_restart),
      .gap_restart_rx_i(gap_restart_rx),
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
      .blank_i     (enc_active[bus]),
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

  ep_msg_seq u_seq (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .time_i          (chip_time_i),
    .arm_valid_i     (arm_valid),
    .arm_i           (arm),
    .arm_ready_o     (arm_ready),
    .abort_i         (abort),
    .aborted_o       (aborted),
    .started_o       (attempt_started),
    .done_valid_o    (done_valid),
    .done_o          (done),
    .enc_valid_o     (enc_valid),
    .enc_word_o      (enc_word),
    .enc_first_o     (enc_first),
    .enc_target_o    (enc_target),
    .enc_timing_o    (enc_timing),
    .enc_ready_i     (enc_ready),
    .enc_abort_o     (enc_abort),
    .enc_started_i   (enc_started),
    .enc_mid_parity_i(enc_mid_parity),
    .enc_active_i    (enc_active),
    .enc_failsafe_i  (enc_failsafe),
    .dec_sync_valid_i(dec_sync_valid),
    .dec_sync_type_i (dec_sync_type),
    .dec_sync_tag_i  (dec_sync_tag),
    .dec_word_valid_i(dec_word_valid),
    .dec_word_i      (dec_word),
    .dec_receiving_i (dec_receiving),
    .deadline_o      (deadline),
    .hold_o          (seq_hold),
    .ram_req_o       (ram_req[RamSeq]),
    .ram_rsp_i       (ram_rsp[RamSeq]),
    .event_valid_o   (event_valid[EventSeq]),
    .event_o         (event_data[EventSeq]),
    .event_ready_i   (event_ready[EventSeq])
  );

  ep_retry u_retry (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .offer_valid_i     (offer_valid),
    .offer_i           (offer),
    .offer_ready_o     (offer_ready),
    .withdraw_i        (withdraw),
    .withdraw_requeue_i(withdraw_requeue),
    .busy_o            (retry_busy),
    .started_o         (message_started),
    .withdrawn_o       (withdrawn),
    .pp_index_o        (pp_index),
    .pp_state_i        (pp_state),
    .demoted_i         (demoted),
    .health_busy_i     (health_busy),
    .health_valid_o    (health_valid),
    .health_o          (health_event),
    .health_ready_i    (health_ready),
    .arm_valid_o       (arm_valid),
    .arm_o             (arm),
    .arm_ready_i       (arm_ready),
    .abort_o           (abort),
    .aborted_i         (aborted),
    .seq_started_i     (attempt_started),
    .done_valid_i      (done_valid),
    .done_i            (done),
    .end_valid_o       (end_valid),
    .end_o             (end_report),
    .end_ready_i       (end_ready),
    .event_valid_o     (event_valid[EventRetry]),
    .event_o           (event_data[EventRetry]),
    .event_ready_i     (event_ready[EventRetry])
  );

  ep_health u_health (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .time_i        (chip_time_i),
    .cfg_i         (health_cfg),
    .event_valid_i (health_valid),
    .event_i       (health_event),
    .event_ready_o (health_ready),
    .busy_o        (health_busy),
    .demoted_o     (demoted),
    .host_req_i    (health_req),
    .host_restore_i(health_restore),
    .host_rt_i     (health_rt),
    .host_bus_i    (health_bus),
    .host_ack_o    (health_ack),
    .snapshot_o    (health_snapshot),
    .clear_busy_o  (health_clear_busy),
    .ram_req_o     (ram_req[RamHealth]),
    .ram_rsp_i     (ram_rsp[RamHealth]),
    .log_valid_o   (event_valid[EventHealth]),
    .log_o         (event_data[EventHealth]),
    .log_ready_i   (event_ready[EventHealth])
  );

  ep_sched u_sched (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .time_i            (chip_time_i),
    .sync_i            (sync_i),
    .cfg_i             (sched_cfg),
    .timing_i          (timing),
    .policies_i        (policies),
    .frame_o           (frame),
    .minor_index_o     (minor_index),
    .push_valid_i      (push_valid),
    .push_index_i      (push_index),
    .push_ready_o      (push_ready),
    .flush_i           (flush),
    .aper_count_o      (aper_count),
    .offer_valid_o     (offer_valid),
    .offer_o           (offer),
    .offer_ready_i     (offer_ready),
    .withdraw_o        (withdraw),
    .withdraw_requeue_o(withdraw_requeue),
    .retry_busy_i      (retry_busy),
    .started_i         (message_started),
    .withdrawn_i       (withdrawn),
    .gap_left_i        (enc_gap_left[0]),
    .hold_i            (start_hold),
    .ram_req_o         (ram_req[RamSched]),
    .ram_rsp_i         (ram_rsp[RamSched]),
    .event_valid_o     (event_valid[EventSched]),
    .event_o           (event_data[EventSched]),
    .event_ready_i     (event_ready[EventSched])
  );

  ep_host #(
    .NumRamPorts  (NumRamPorts),
    .NumEventPorts(NumEventPorts)
  ) u_host (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
`ifndef SYNTHESIS
    .raw_rst_ni         (rst_ni),
`endif
    .time_i             (chip_time_i),
    .s_axi_awvalid_i    (s_axi_awvalid_i),
    .s_axi_awready_o    (s_axi_awready_o),
    .s_axi_awaddr_i     (s_axi_awaddr_i),
    .s_axi_awprot_i     (s_axi_awprot_i),
    .s_axi_wvalid_i     (s_axi_wvalid_i),
    .s_axi_wready_o     (s_axi_wready_o),
    .s_axi_wdata_i      (s_axi_wdata_i),
    .s_axi_wstrb_i      (s_axi_wstrb_i),
    .s_axi_bvalid_o     (s_axi_bvalid_o),
    .s_axi_bready_i     (s_axi_bready_i),
    .s_axi_bresp_o      (s_axi_bresp_o),
    .s_axi_arvalid_i    (s_axi_arvalid_i),
    .s_axi_arready_o    (s_axi_arready_o),
    .s_axi_araddr_i     (s_axi_araddr_i),
    .s_axi_arprot_i     (s_axi_arprot_i),
    .s_axi_rvalid_o     (s_axi_rvalid_o),
    .s_axi_rready_i     (s_axi_rready_i),
    .s_axi_rdata_o      (s_axi_rdata_o),
    .s_axi_rresp_o      (s_axi_rresp_o),
    .sched_cfg_o        (sched_cfg),
    .timing_o           (timing),
    .policies_o         (policies),
    .health_cfg_o       (health_cfg),
    .push_valid_o       (push_valid),
    .push_index_o       (push_index),
    .push_ready_i       (push_ready),
    .flush_o            (flush),
    .aper_count_i       (aper_count),
    .frame_i            (frame),
    .minor_index_i      (minor_index),
    .retry_busy_i       (retry_busy),
    .pp_index_i         (pp_index),
    .pp_state_o         (pp_state),
    .end_valid_i        (end_valid),
    .end_i              (end_report),
    .end_ready_o        (end_ready),
    .health_req_o       (health_req),
    .health_restore_o   (health_restore),
    .health_rt_o        (health_rt),
    .health_bus_o       (health_bus),
    .health_ack_i       (health_ack),
    .health_snapshot_i  (health_snapshot),
    .health_clear_busy_i(health_clear_busy),
    .demoted_i          (demoted),
    .ram_req_i          (ram_req),
    .ram_rsp_o          (ram_rsp),
    .event_valid_i      (event_valid),
    .event_i            (event_data),
    .event_ready_o      (event_ready)
  );

  // bus B's gap timer copies bus A's and is read only by the checks below
  logic unused_gap_copies;
  assign unused_gap_copies = ^{enc_gap_expired, enc_gap_left[1]};

  // the encoders take only the gap and the fail-safe time
  logic unused_timing;
  assign unused_timing = ^{enc_timing.resp_max, enc_timing.resp_min, enc_timing.timeout};

  // invariant 1, transmit half: one transmitter at a time
  `EP_ASSERT(one_transmitter, !(tx_inh_o[0] == 1'b0 && tx_inh_o[1] == 1'b0), clk_i, rst_n)

  // the two gap timers see the same restarts, so they must agree
  `EP_ASSERT(gap_timers_agree, enc_gap_left[0] == enc_gap_left[1], clk_i, rst_n)
  `EP_ASSERT(gap_expiry_agree, enc_gap_expired[0] == enc_gap_expired[1], clk_i, rst_n)

  // the sequencer drives one encoder at a time
  `EP_ASSERT(one_encoder_driven, $onehot0(enc_valid), clk_i, rst_n)

endmodule
