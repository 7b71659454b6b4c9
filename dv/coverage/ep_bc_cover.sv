module ep_bc_cover
  import ep_common_pkg::*;
  import ep_pkg::*;
  import ep_seq_pkg::window_time_t;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             core_rst_ni,
    input logic            [  NumBuses-1:0] tx_inh_i,
    input logic                             awvalid_i,
    input logic                             awready_i,
    input logic            [  AxiAddrW-1:0] awaddr_i,
    input logic            [  AxiDataW-1:0] wdata_i,
    input logic                             wvalid_i,
    input logic                             bvalid_i,
    input logic                             bready_i,
    input logic            [           1:0] bresp_i,
    input logic                             arvalid_i,
    input logic                             rvalid_i,
    input logic                             rready_i,
    input logic            [           1:0] rresp_i,
    input frame_t                           frame_i,
    input sched_cfg_t                       sched_cfg_i,
    input timing_t                          timing_i,
    input policy_table_t                    policies_i,
    input logic            [AperCountW-1:0] aper_count_i,
    input logic                             offer_valid_i,
    input offer_t                           offer_i,
    input logic                             offer_ready_i,
    input logic                             withdraw_i,
    input logic                             withdraw_requeue_i,
    input logic                             message_started_i,
    input logic                             attempt_started_i,
    input logic                             arm_valid_i,
    input attempt_t                         arm_i,
    input logic                             arm_ready_i,
    input logic                             done_valid_i,
    input attempt_result_t                  done_i,
    input logic                             end_valid_i,
    input end_report_t                      end_i,
    input logic                             end_ready_i,
    input logic                             health_valid_i,
    input logic                             health_req_i,
    input logic                             health_restore_i,
    input logic            [  NumBuses-1:0] enc_active_i,
    input logic            [  NumBuses-1:0] dec_sync_valid_i,
    input logic            [  NumBuses-1:0] dec_word_valid_i,
    input rx_word_t        [  NumBuses-1:0] dec_word_i,
    input logic            [  NumBuses-1:0] dec_hold_i,
    input logic                             sched_read_i,
    input ram_addr_t                        sched_addr_i,
    input logic                             commit_req_i,
    input ram_addr_t                        commit_addr_i,
    input logic                             host_write_i,
    input ram_addr_t                        host_addr_i,
    input logic                             log_push_i,
    input event_t                           log_event_i,
    input logic                             log_drop_i,
    input logic                             log_rd_write_i,
    input logic                             log_ring_full_i,
    input logic                             log_waiting_i,
    input logic                             status_accept_i,
    input logic                             status_seen_i,
    input window_time_t                     status_margin_i
);

  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [AxiAddrW-1:0] RegCtrl = AxiAddrW'(12'h008);
  localparam logic [AxiAddrW-1:0] RegAperPush = AxiAddrW'(12'h080);

  // handshakes
  logic offer_take;
  logic arm_take;
  logic end_take;
  logic aw_take;

  assign offer_take = offer_valid_i && offer_ready_i;
  assign arm_take = arm_valid_i && arm_ready_i;
  assign end_take = end_valid_i && end_ready_i;
  assign aw_take = awvalid_i && awready_i && wvalid_i;

  // accepted message and its last attempt
  offer_t active_q;
  logic active_valid_q;
  logic running_q;
  logic last_bus_q;
  outcome_e last_outcome_q;
  logic [AxiAddrW-1:0] write_addr_q;
  logic write_enable_q;

  always_ff @(posedge clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      active_q       <= '0;
      active_valid_q <= 1'b0;
      running_q      <= 1'b0;
      last_bus_q     <= 1'b0;
      last_outcome_q <= OUT_OK;
      write_addr_q   <= '0;
      write_enable_q <= 1'b0;
    end else begin
      if (offer_take) begin
        active_q       <= offer_i;
        active_valid_q <= 1'b1;
      end else if (end_take) begin
        active_valid_q <= 1'b0;
      end
      if (message_started_i) begin
        running_q <= 1'b1;
      end else if (end_take) begin
        running_q <= 1'b0;
      end
      if (arm_take) begin
        last_bus_q <= arm_i.bus;
      end
      if (done_valid_i) begin
        last_outcome_q <= done_i.outcome;
      end
      if (aw_take) begin
        write_addr_q   <= awaddr_i;
        write_enable_q <= wdata_i[0];
      end
    end
  end

  // every transfer type ended with every outcome
  covergroup attempt_cg with function sample (xfer_e xfer, logic broadcast, outcome_e outcome);
    option.per_instance = 0;
    unicast_type: coverpoint xfer iff (!broadcast) {
      bins bc_rt = {XFER_BC_RT};
      bins rt_bc = {XFER_RT_BC};
      bins rt_rt = {XFER_RT_RT};
      bins mode = {XFER_MODE};
      bins mode_rx = {XFER_MODE_RX};
      bins mode_tx = {XFER_MODE_TX};
    }
    unicast_outcome: coverpoint outcome iff (!broadcast) {
      bins ok = {OUT_OK};
      bins no_response = {OUT_NO_RESPONSE};
      bins format = {OUT_FORMAT};
      bins msg_error = {OUT_MSG_ERROR};
      bins busy = {OUT_BUSY};
    }
    unicast: cross unicast_type, unicast_outcome;
    silent_type: coverpoint xfer iff (broadcast && (xfer != XFER_RT_RT)) {
      bins bc_rt = {XFER_BC_RT}; bins mode = {XFER_MODE}; bins mode_rx = {XFER_MODE_RX};
    }
    silent_outcome: coverpoint outcome iff (broadcast && (xfer != XFER_RT_RT)) {
      bins ok = {OUT_OK}; bins format = {OUT_FORMAT};
    }
    broadcast_silent: cross silent_type, silent_outcome;
    broadcast_rt_rt: coverpoint outcome iff (broadcast && (xfer == XFER_RT_RT)) {
      bins ok = {OUT_OK};
      bins no_response = {OUT_NO_RESPONSE};
      bins format = {OUT_FORMAT};
      bins msg_error = {OUT_MSG_ERROR};
      bins busy = {OUT_BUSY};
    }
    transmitter_fault: coverpoint outcome {bins tx_fault = {OUT_TX_FAULT};}
  endgroup

  // bus of every attempt
  covergroup bus_cg with function sample (
      logic bus,
      logic retry,
      logic later,
      logic switched,
      logic avoided,
      offer_t offer,
      outcome_e cause
  );
    option.per_instance = 0;
    first_bus: coverpoint bus iff (!retry) {bins a = {1'b0}; bins b = {1'b1};}
    retry_bus: coverpoint bus iff (retry) {bins a = {1'b0}; bins b = {1'b1};}
    retry_switch: coverpoint switched iff (retry && !offer.cfg.forced_bus) {
      bins same = {1'b0}; bins alternate = {1'b1};
    }
    retry_order: coverpoint {
      offer.policy.alternate_first, later
    } iff (retry && !offer.cfg.forced_bus) {
      bins same_first_first_retry = {2'b00};
      bins same_first_later_retry = {2'b01};
      bins alternate_first_first_retry = {2'b10};
      bins alternate_first_later_retry = {2'b11};
    }
    forced_retry: coverpoint offer.cfg.forced_bus iff (retry) {bins forced = {1'b1};}
    first_bus_choice: coverpoint avoided iff (!retry && !offer.cfg.forced_bus) {
      bins preferred = {1'b0}; bins demoted_avoided = {1'b1};
    }
    retry_cause: coverpoint cause iff (retry) {
      bins no_response = {OUT_NO_RESPONSE};
      bins format = {OUT_FORMAT};
      bins msg_error = {OUT_MSG_ERROR};
      bins busy = {OUT_BUSY};
    }
  endgroup

  // every end of a message
  covergroup end_cg with function sample (
      end_report_t report, logic receive_flip, logic transmit_swap
  );
    option.per_instance = 0;
    scheduled: coverpoint report.outcome iff (!report.aperiodic) {
      bins ok = {OUT_OK};
      bins no_response = {OUT_NO_RESPONSE};
      bins format = {OUT_FORMAT};
      bins msg_error = {OUT_MSG_ERROR};
      bins busy = {OUT_BUSY};
      bins desc_error = {OUT_DESC_ERROR};
      bins skipped = {OUT_SKIPPED};
    }
    aperiodic: coverpoint report.outcome iff (report.aperiodic) {
      bins ok = {OUT_OK};
      bins failed = {OUT_NO_RESPONSE, OUT_FORMAT, OUT_MSG_ERROR, OUT_BUSY};
      bins desc_error = {OUT_DESC_ERROR};
      bins skipped = {OUT_SKIPPED};
      bins never_fits = {OUT_NEVER_FITS};
      bins fit_timeout = {OUT_FIT_TIMEOUT};
    }
    attempts: coverpoint report.attempts {
      bins none = {0}; bins one = {1}; bins several = {[2 : 7]}; bins all_eight = {8};
    }
    ping_pong: coverpoint {
      receive_flip, transmit_swap
    } iff (report.buffer_valid) {
      bins receive_flip = {2'b10}; bins transmit_swap = {2'b11};
    }
  endgroup

  // every event code that reaches the log
  covergroup event_cg with function sample (event_e code);
    option.per_instance = 0;
    code: coverpoint code {
      bins end_completed = {EV_END_COMPLETED};
      bins end_failed = {EV_END_FAILED};
      bins end_skipped = {EV_END_SKIPPED};
      bins attempt_failed = {EV_ATTEMPT_FAILED};
      bins late_start = {EV_LATE_START};
      bins frame_overrun = {EV_FRAME_OVERRUN};
      bins out_of_order = {EV_OUT_OF_ORDER};
      bins wrong_bus = {EV_WRONG_BUS};
      bins late_response = {EV_LATE_RESPONSE};
      bins unexpected = {EV_UNEXPECTED};
      bins failsafe_trip = {EV_FAILSAFE_TRIP};
      bins demoted = {EV_DEMOTED};
      bins restored = {EV_RESTORED};
    }
  endgroup

  // invalid words handed over by either decoder
  covergroup word_cg with function sample (rx_word_t word);
    option.per_instance = 0;
    manchester: coverpoint word.err_manchester {bins error = {1'b1};}
    parity: coverpoint word.err_parity {bins error = {1'b1};}
    bit_count: coverpoint word.err_bit_count {bins error = {1'b1};}
  endgroup

  attempt_cg attempt_cov = new;
  bus_cg bus_cov = new;
  end_cg end_cov = new;
  event_cg event_cov = new;
  word_cg word_cov = new;

  // transfer type of the attempt in flight
  xfer_e arm_xfer_q;
  logic arm_broadcast_q;

  always_ff @(posedge clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      arm_xfer_q      <= XFER_INVALID;
      arm_broadcast_q <= 1'b0;
    end else if (arm_take) begin
      arm_xfer_q      <= arm_i.xfer;
      arm_broadcast_q <= arm_i.broadcast;
    end
  end

  // ping-pong state seen at the previous end of each descriptor
  logic [NumDescs-1:0] current_q;
  logic [NumDescs-1:0] applied_q;

  always_ff @(posedge clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      current_q <= '0;
      applied_q <= '0;
    end else if (end_take && end_i.buffer_valid) begin
      current_q[end_i.index] <= end_i.current_buffer;
      applied_q[end_i.index] <= end_i.swap_applied;
    end
  end

  always_ff @(posedge clk_i) begin
    if (core_rst_ni) begin
      if (done_valid_i) begin
        attempt_cov.sample(arm_xfer_q, arm_broadcast_q, done_i.outcome);
      end
      if (arm_take) begin
        bus_cov.sample(arm_i.bus, arm_i.attempt != '0, arm_i.attempt > AttemptW'(1),
                       arm_i.bus != last_bus_q, arm_i.bus != active_q.cfg.preferred_bus, active_q,
                       last_outcome_q);
      end
      if (end_take) begin
        end_cov.sample(end_i, end_i.current_buffer != current_q[end_i.index],
                       end_i.swap_applied != applied_q[end_i.index]);
      end
      if (log_push_i) begin
        event_cov.sample(log_event_i.code);
      end
      for (int bus = 0; bus < NumBuses; bus++) begin
        if (dec_word_valid_i[bus]) begin
          word_cov.sample(dec_word_i[bus]);
        end
      end
    end
  end

  status_t done_status;

  assign done_status = status_t'(done_i.status1);

  // decoder holds that end without a sync
  logic [NumBuses-1:0] hold_q;
  logic [NumBuses-1:0] hold_sync_q;

  always_ff @(posedge clk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      hold_q      <= '0;
      hold_sync_q <= '0;
    end else begin
      hold_q <= dec_hold_i;
      for (int bus = 0; bus < NumBuses; bus++) begin
        if (dec_hold_i[bus] && !hold_q[bus]) begin
          hold_sync_q[bus] <= dec_sync_valid_i[bus];
        end else if (dec_sync_valid_i[bus]) begin
          hold_sync_q[bus] <= 1'b1;
        end
      end
    end
  end

  // response window
  c_status_on_deadline :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      status_accept_i && (status_margin_i == '0));
  c_status_after_deadline :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      status_seen_i && !status_accept_i && (status_margin_i == '1));
  c_retained_status_mode :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      done_valid_i && (done_i.outcome == OUT_OK) && (arm_xfer_q inside {XFER_MODE, XFER_MODE_TX}) &&
      (done_status.busy || done_status.message_error));
  c_noise_releases_hold :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      |(hold_q & ~dec_hold_i & ~hold_sync_q));

  // frames and withdrawal
  c_tick_mid_message :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      frame_i.tick && frame_i.running && running_q);
  c_tick_while_transmitting :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      frame_i.tick && frame_i.running && |enc_active_i);
  c_withdraw_meets_start :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni) withdraw_i && attempt_started_i);
  c_withdraw_to_queue :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni) withdraw_i && withdraw_requeue_i);
  c_next_frame_entry :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      offer_take && !offer_i.aperiodic && !offer_i.target.asap &&
      (offer_i.target.frame == frame_i.frame + FrameSeqW'(1)));
  c_offset_zero_start :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      message_started_i && !active_q.aperiodic && !active_q.target.asap &&
      (active_q.target.offset == '0));
  c_aperiodic_frames_stopped :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      offer_take && offer_i.aperiodic && (offer_i.kind == OFFER_RUN) && !frame_i.running);
  c_frames_begin :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni) $rose(frame_i.running));
  c_frame_time_upper_half :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni) frame_i.running && frame_i.now[OffsetW-1]);
  c_aperiodic_in_frame :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      offer_take && offer_i.aperiodic && (offer_i.kind == OFFER_RUN) && frame_i.running);
  c_settings_change_while_running :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni) running_q && ($changed(
      timing_i
  ) || $changed(
      policies_i
  )));
  c_enable_clear_skips :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      end_take && !end_i.aperiodic && (end_i.outcome == OUT_SKIPPED) && !sched_cfg_i.enable);

  // message ram and descriptors
  c_commit_meets_capture :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      commit_req_i && sched_read_i && (sched_addr_i == commit_addr_i));
  c_host_writes_running_descriptor :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      host_write_i && active_valid_q && (host_addr_i == ram_addr_t'({active_q.index, 1'b0})));
  c_commit_while_queued :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni) commit_req_i && (aper_count_i != '0));
  c_tagged_receive :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      arm_take && arm_i.tag_words && (arm_i.xfer inside {XFER_RT_BC, XFER_RT_RT, XFER_MODE_TX}));

  // event log
  c_log_full :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni) log_drop_i);
  c_read_index_meets_full_ring :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      log_rd_write_i && log_ring_full_i && log_waiting_i);

  // health table
  c_snapshot_meets_update :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      health_req_i && !health_restore_i && health_valid_i);
  c_host_restore :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni) health_req_i && health_restore_i);

  // host port
  c_write_and_read_together :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni) aw_take && arvalid_i);
  c_write_refused :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni) bvalid_i && bready_i && (bresp_i == RespSlverr));
  c_read_refused :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      rvalid_i && rready_i && (rresp_i == RespSlverr));
  c_aperiodic_queue_full :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      bvalid_i && bready_i && (bresp_i == RespSlverr) && (write_addr_q == RegAperPush));
  c_enable_refused :
  cover property (@(posedge clk_i) disable iff (!core_rst_ni)
      bvalid_i && bready_i && (bresp_i == RespSlverr) && (write_addr_q == RegCtrl) && write_enable_q);

  // reset
  c_reset_while_transmitting :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && !(&$past(tx_inh_i)));
  c_reset_with_response_pending :
  cover property (@(posedge clk_i) !rst_ni && $past(
      rst_ni
  ) && ($past(
      bvalid_i
  ) || $past(
      rvalid_i
  )));
  c_reset_during_commit :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(commit_req_i));
  c_access_after_reset :
  cover property (@(posedge clk_i) $rose(core_rst_ni) && (awvalid_i || arvalid_i));

endmodule

bind ep_bc ep_bc_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .core_rst_ni(rst_n),
    .tx_inh_i(tx_inh_o),
    .awvalid_i(s_axi_awvalid_i),
    .awready_i(s_axi_awready_o),
    .awaddr_i(s_axi_awaddr_i),
    .wdata_i(s_axi_wdata_i),
    .wvalid_i(s_axi_wvalid_i),
    .bvalid_i(s_axi_bvalid_o),
    .bready_i(s_axi_bready_i),
    .bresp_i(s_axi_bresp_o),
    .arvalid_i(s_axi_arvalid_i),
    .rvalid_i(s_axi_rvalid_o),
    .rready_i(s_axi_rready_i),
    .rresp_i(s_axi_rresp_o),
    .frame_i(frame),
    .sched_cfg_i(sched_cfg),
    .timing_i(timing),
    .policies_i(policies),
    .aper_count_i(aper_count),
    .offer_valid_i(offer_valid),
    .offer_i(offer),
    .offer_ready_i(offer_ready),
    .withdraw_i(withdraw),
    .withdraw_requeue_i(withdraw_requeue),
    .message_started_i(message_started),
    .attempt_started_i(attempt_started),
    .arm_valid_i(arm_valid),
    .arm_i(arm),
    .arm_ready_i(arm_ready),
    .done_valid_i(done_valid),
    .done_i(done),
    .end_valid_i(end_valid),
    .end_i(end_report),
    .end_ready_i(end_ready),
    .health_valid_i(health_valid),
    .health_req_i(health_req),
    .health_restore_i(health_restore),
    .enc_active_i(enc_active),
    .dec_sync_valid_i(dec_sync_valid),
    .dec_word_valid_i(dec_word_valid),
    .dec_word_i(dec_word),
    .dec_hold_i(dec_hold),
    .sched_read_i(ram_req[RamSched].req && !ram_req[RamSched].write),
    .sched_addr_i(ram_req[RamSched].addr),
    .commit_req_i(u_host.commit_req),
    .commit_addr_i(u_host.commit_addr),
    .host_write_i(u_host.host_gnt && u_host.host_write),
    .host_addr_i(u_host.host_addr),
    .log_push_i(u_host.u_log.push),
    .log_event_i(u_host.u_log.push_event),
    .log_drop_i(u_host.u_log.drop),
    .log_rd_write_i(u_host.log_rd_write),
    .log_ring_full_i(u_host.u_log.ring_full),
    .log_waiting_i(!u_host.u_log.fifo_empty),
    .status_accept_i(u_seq.resp_start),
    .status_seen_i(u_seq.new_response[u_seq.bus] && u_seq.open),
    .status_margin_i(u_seq.u_timer.deadline_q[u_seq.u_timer.current_q] - u_seq.sync_tag[u_seq.bus])
);
