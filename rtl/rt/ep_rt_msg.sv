`include "ep_assert.svh"

module ep_rt_msg
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  chip_time_t                   time_i,
    input  rt_cfg_t                      cfg_i,
    output rt_state_t                    state_o,
    input  logic          [NumBuses-1:0] supersede_i,
    input  logic                         cmd_valid_i,
    input  rt_cmd_t                      cmd_i,
    input  logic                         second_valid_i,
    input  rt_second_t                   second_i,
    input  logic          [NumBuses-1:0] dec_sync_valid_i,
    input  chip_time_t    [NumBuses-1:0] dec_sync_tag_i,
    input  logic          [NumBuses-1:0] dec_word_valid_i,
    input  rx_word_t      [NumBuses-1:0] dec_word_i,
    input  logic          [NumBuses-1:0] dec_hold_i,
    input  logic          [NumBuses-1:0] dec_receiving_i,
    output logic          [NumBuses-1:0] dec_blank_o,
    output logic          [NumBuses-1:0] enc_valid_o,
    output tx_word_t                     enc_word_o,
    output logic                         enc_first_o,
    input  logic          [NumBuses-1:0] enc_ready_i,
    output logic          [NumBuses-1:0] enc_abort_o,
    output logic          [NumBuses-1:0] enc_stop_o,
    output logic          [NumBuses-1:0] enc_hold_o,
    input  logic          [NumBuses-1:0] enc_started_i,
    input  logic          [NumBuses-1:0] enc_mid_parity_i,
    input  logic          [NumBuses-1:0] enc_active_i,
    input  logic          [NumBuses-1:0] enc_end_i,
    input  logic          [NumBuses-1:0] enc_failsafe_i,
    output logic                         buf_start_valid_o,
    output rt_buf_start_t                buf_start_o,
    input  logic                         buf_start_done_i,
    input  word_addr_t                   buf_start_addr_i,
    output logic                         buf_rx_valid_o,
    output logic          [        15:0] buf_rx_data_o,
    input  logic                         buf_tx_valid_i,
    input  logic          [        15:0] buf_tx_data_i,
    output logic                         buf_tx_ready_o,
    output logic                         buf_end_valid_o,
    output logic                         buf_end_commit_o,
    input  logic                         buf_end_done_i,
    output logic                         end_valid_o,
    output rt_end_t                      end_o,
    input  logic                         end_ready_i,
    output logic                         failsafe_o,
    output logic                         reset_rt_o,
    output logic                         sync_o
);

  localparam int unsigned TimerW = RtTimerW;
  localparam int unsigned SinceW = 2;
  localparam logic [TimerW-1:0] ReplyOffset = TimerW'(RtReplyOffset);
  localparam logic [TimerW-1:0] WatchOffset = TimerW'(RtWatchOffset);

  // started this many cycles after the timer or later, R - P exceeds RESP_DELAY + 1
  localparam logic [SinceW-1:0] LateSince = SinceW'(3);

  // a reply that a shut-down bus does not send ends as if it had been sent;
  // its length is counted as words of (4 + 1) << WordShift clocks
  localparam int unsigned WordShift = $clog2(WordClks / 5);
  if (WordClks != (5 << WordShift)) begin : g_word_check
    $error("the withheld reply length assumes 1280-clock words");
  end

  logic [2:0] supersede_count;
  assign supersede_count = 3'(supersede_i[0]) + 3'(supersede_i[1]);

  // current message
  rt_msg_phase_e phase_q;
  rt_msg_phase_e phase_d;
  rt_cmd_t msg_q;
  rt_cmd_t msg_d;
  rt_outcome_e outcome_q;
  rt_outcome_e outcome_d;
  logic reply_q;
  logic reply_d;
  logic shut_q;
  logic shut_d;
  logic stores_q;
  logic stores_d;
  logic busy_msg_q;
  logic busy_msg_d;
  logic dbca_q;
  logic dbca_d;
  logic snap_busy_q;
  logic snap_busy_d;
  logic snap_service_q;
  logic snap_service_d;
  logic snap_subsystem_q;
  logic snap_subsystem_d;
  logic snap_terminal_q;
  logic snap_terminal_d;
  logic [RespDelayW-1:0] resp_delay_q;
  logic [RespDelayW-1:0] resp_delay_d;
  logic [RtrtTimeoutW-1:0] rtrt_timeout_q;
  logic [RtrtTimeoutW-1:0] rtrt_timeout_d;
  word_count_t rx_left_q;
  word_count_t rx_left_d;
  word_count_t tx_left_q;
  word_count_t tx_left_d;
  word_count_t words_q;
  word_count_t words_d;
  logic [15:0] mode_data_q;
  logic [15:0] mode_data_d;
  logic rtrt_q;
  logic rtrt_d;
  logic [15:0] second_word_q;
  logic [15:0] second_word_d;
  logic [TimerW-1:0] status_limit_q;
  logic [TimerW-1:0] status_limit_d;
  logic [15:0] status_word_q;
  logic [15:0] status_word_d;
  logic status_taken_q;
  logic status_taken_d;
  logic status_sent_q;
  logic status_sent_d;
  logic status_parity_q;
  logic status_parity_d;
  logic released_q;
  logic released_d;
  logic [SinceW-1:0] since_q;
  logic [SinceW-1:0] since_d;
  logic late_q;
  logic late_d;
  logic shadow_q;
  logic shadow_d;
  logic quiet_q;
  logic quiet_d;
  logic [2:0] announced_q;
  logic [2:0] announced_d;

  // exchange with the buffer manager
  logic xfer_active;
  logic rx_counted;
  logic rx_owed;
  word_addr_t start_addr;
  rt_buf_start_t start_fields;
  logic commit;

  // status and mode-code state
  logic message_error;
  logic broadcast_received;
  logic [NumBuses-1:0] shutdown;
  logic tf_inhibit;
  logic [15:0] last_command;
  logic last_command_valid;
  logic [15:0] last_status;
  logic [15:0] selected_word;
  logic [15:0] sync_data;
  chip_time_t sync_tag;
  status_t status_word;

  // events of the message's bus
  logic bus;
  command_t field;
  rx_word_t word;
  logic word_valid;
  logic sync_valid;
  logic active;

  // decisions of this cycle
  logic timer_arm;
  logic [TimerW-1:0] timer_base;
  logic [TimerW-1:0] timer_offset;
  logic timer_cancel;
  logic timer_fire;
  logic found;
  rt_outcome_e found_outcome;
  logic natural_end;
  logic freeze;
  logic emit_active;
  logic emit_frozen;
  logic emit;
  logic drop;
  rt_outcome_e end_outcome;
  logic rx_take;
  logic release_now;
  logic present_status;
  logic present_data;
  logic take_status;
  logic take_data;
  logic [15:0] data_word;
  logic [TimerW-1:0] shadow_clocks;
  rt_msg_phase_e phase_next;
  logic timer_arm_next;
  logic [TimerW-1:0] timer_base_next;
  logic [TimerW-1:0] timer_offset_next;

  // new command
  command_t cmd_field;
  logic cmd_later;
  logic cmd_busy;
  logic cmd_stores;
  word_count_t cmd_rx_words;
  word_count_t cmd_tx_words;
  logic [15:0] cmd_mode_data;

  // end record
  rt_end_t end_record;
  logic end_error;
  logic end_valid_end;
  logic end_effect;

  assign bus = msg_q.bus;
  assign field = command_t'(msg_q.word);
  assign word = dec_word_i[bus];
  assign word_valid = dec_word_valid_i[bus];
  assign sync_valid = dec_sync_valid_i[bus];
  assign active = (phase_q != MSG_IDLE) && (phase_q != MSG_SUPERSEDED);

  // status word of the reply
  always_comb begin
    status_word = '0;
    status_word.rt = cfg_i.address;
    status_word.message_error = message_error;
    status_word.service_request = snap_service_q;
    status_word.broadcast_received = broadcast_received;
    status_word.busy = snap_busy_q;
    status_word.subsystem_flag = snap_subsystem_q;
    status_word.dynamic_bus_control = dbca_q;
    status_word.terminal_flag = snap_terminal_q && !tf_inhibit;
  end

  // the new command
  assign cmd_field = command_t'(cmd_i.word);
  assign cmd_later = (announced_q + supersede_count) > 3'd1;
  assign cmd_busy = cmd_i.legal && !cmd_i.mode && cfg_i.busy;
  assign cmd_stores = cmd_i.legal && !cmd_i.mode && !cfg_i.busy;
  assign cmd_rx_words = cmd_field.transmit ? '0 : cmd_i.words;
  assign cmd_tx_words = (cmd_field.transmit && cmd_i.legal && !cmd_busy) ? cmd_i.words : '0;

  always_comb begin
    cmd_mode_data = '0;
    if (cmd_i.mode && cmd_i.legal && cmd_field.transmit) begin
      unique case (cmd_field.count)
        ModeVectorWord: cmd_mode_data = cfg_i.vector_word;
        ModeLastCommand: cmd_mode_data = last_command;
        ModeBitWord: cmd_mode_data = cfg_i.bit_word;
        default: cmd_mode_data = '0;
      endcase
    end
  end

  // reply and decision timer
  ep_rt_msg_timer #(
      .TimerW(TimerW)
  ) u_timer (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .time_i  (time_i),
      .arm_i   (timer_arm_next),
      .base_i  (timer_base_next),
      .offset_i(timer_offset_next),
      .cancel_i(timer_cancel),
      .fire_o  (timer_fire)
  );

  assign release_now = (phase_q == MSG_REPLY_WAIT) && (timer_fire || released_q);

  // status and data words of the withheld reply
  always_comb begin
    shadow_clocks = TimerW'(tx_left_q) + TimerW'(1);
    shadow_clocks = (shadow_clocks << (WordShift + 2)) + (shadow_clocks << WordShift);
  end

  // phase sequence of the current message
  ep_rt_msg_phase u_phase (
      .time_i         (time_i),
      .phase_i        (phase_q),
      .msg_i          (msg_q),
      .rx_left_i      (rx_left_q),
      .rtrt_i         (rtrt_q),
      .second_word_i  (second_word_q),
      .status_limit_i (status_limit_q),
      .status_sent_i  (status_sent_q),
      .late_i         (late_q),
      .shadow_i       (shadow_q),
      .quiet_i        (quiet_q),
      .reply_i        (reply_q),
      .shut_i         (shut_q),
      .broadcast_i    (msg_q.broadcast),
      .resp_delay_i   (resp_delay_q),
      .rtrt_timeout_i (rtrt_timeout_q),
      .shadow_clocks_i(shadow_clocks),
      .release_i      (release_now),
      .late_start_i   (since_q == LateSince),
      .timer_fire_i   (timer_fire),
      .sync_valid_i   (sync_valid),
      .sync_tag_i     (dec_sync_tag_i[bus]),
      .word_valid_i   (word_valid),
      .word_i         (word),
      .hold_i         (dec_hold_i[bus]),
      .receiving_i    (dec_receiving_i[bus]),
      .second_valid_i (second_valid_i),
      .second_i       (second_i),
      .started_i      (enc_started_i[bus]),
      .failsafe_i     (enc_failsafe_i[bus]),
      .end_i          (enc_end_i[bus]),
      .phase_o        (phase_d),
      .rx_left_o      (rx_left_d),
      .rtrt_o         (rtrt_d),
      .second_word_o  (second_word_d),
      .status_limit_o (status_limit_d),
      .status_sent_o  (status_sent_d),
      .late_o         (late_d),
      .shadow_o       (shadow_d),
      .quiet_o        (quiet_d),
      .timer_arm_o    (timer_arm),
      .timer_base_o   (timer_base),
      .timer_offset_o (timer_offset),
      .timer_cancel_o (timer_cancel),
      .found_o        (found),
      .found_outcome_o(found_outcome),
      .natural_end_o  (natural_end),
      .rx_take_o      (rx_take)
  );

  // a superseding command freezes the message unless it ends in the same cycle
  assign freeze = active && (|supersede_i) && !natural_end;
  assign emit_active = active && !freeze && (found || natural_end || !cfg_i.enable);
  assign emit_frozen = (phase_q == MSG_SUPERSEDED) && (cmd_valid_i || (announced_q == '0));
  assign emit = emit_active || emit_frozen;

  // a broadcast receive followed by a transmit command for this rt is dropped
  assign drop = emit_frozen && cmd_valid_i && cmd_i.sender_of_broadcast && msg_q.broadcast &&
      !msg_q.mode && !field.transmit && (cmd_i.bus == bus);

  always_comb begin
    if (emit_frozen) begin
      end_outcome = outcome_q;
    end else if (found && (found_outcome == RT_FAILSAFE)) begin
      end_outcome = RT_FAILSAFE;
    end else if (!msg_q.legal && (found || cfg_i.enable)) begin
      end_outcome = RT_ILLEGAL;
    end else if (found) begin
      end_outcome = found_outcome;
    end else if (!cfg_i.enable) begin
      end_outcome = RT_DISABLED;
    end else if (shut_q) begin
      end_outcome = RT_SHUTDOWN;
    end else if (busy_msg_q) begin
      end_outcome = RT_BUSY;
    end else if (late_q) begin
      end_outcome = RT_LATE_REPLY;
    end else begin
      end_outcome = RT_OK;
    end
  end

  assign end_error = emit && !drop && (end_outcome inside {RT_DATA_ERROR, RT_WORD_COUNT,
                                                           RT_NO_STATUS, RT_BAD_STATUS});
  assign end_valid_end = end_outcome inside {RT_OK, RT_LATE_REPLY, RT_SHUTDOWN};
  assign end_effect = emit && !drop && end_valid_end && msg_q.mode && msg_q.legal;

  // encoders: the supersede strobe stops both at once, and an end in error
  // drops the waiting status word
  assign present_status = (phase_q == MSG_REPLY_WAIT) && reply_q && !status_taken_q && cfg_i.enable;
  assign present_data = (phase_q == MSG_TRANSMIT) && (tx_left_q != '0) && enc_active_i[bus] &&
      (msg_q.mode || (xfer_active && buf_tx_valid_i));
  assign data_word = msg_q.mode ? mode_data_q : buf_tx_data_i;
  assign take_status = present_status && enc_ready_i[bus];
  assign take_data = present_data && enc_ready_i[bus];

  for (genvar line = 0; line < NumBuses; line++) begin : g_line
    assign enc_valid_o[line] = (line == 32'(bus)) && enc_ready_i[line] &&
        (present_status || present_data);
    assign enc_stop_o[line] = (|supersede_i) || !cfg_i.enable ||
        (emit_active && !natural_end && (line == 32'(bus)));
    assign enc_abort_o[line] = enc_stop_o[line];
    assign enc_hold_o[line] = (line != 32'(bus)) || !release_now || dec_hold_i[line];
  end

  assign enc_word_o = present_status ?
      '{sync: SYNC_CMD, data: status_word} :
      '{sync: SYNC_DATA, data: data_word};
  assign enc_first_o = present_status;
  assign buf_tx_ready_o = take_data && !msg_q.mode;
  assign dec_blank_o = enc_active_i;

  // data words stored, or sent once their parity bit is on the pins
  word_count_t words_count;

  always_comb begin
    words_count = words_q;
    if (rx_counted) begin
      words_count = words_count + word_count_t'(1);
    end
    if ((phase_q == MSG_TRANSMIT) && enc_mid_parity_i[bus] && status_parity_q && !msg_q.mode) begin
      words_count = words_count + word_count_t'(1);
    end
  end

  // message registers
  always_comb begin
    msg_d = msg_q;
    outcome_d = outcome_q;
    reply_d = reply_q;
    shut_d = shut_q;
    stores_d = stores_q;
    busy_msg_d = busy_msg_q;
    dbca_d = dbca_q;
    snap_busy_d = snap_busy_q;
    snap_service_d = snap_service_q;
    snap_subsystem_d = snap_subsystem_q;
    snap_terminal_d = snap_terminal_q;
    resp_delay_d = resp_delay_q;
    rtrt_timeout_d = rtrt_timeout_q;
    tx_left_d = tx_left_q;
    words_d = words_q;
    mode_data_d = mode_data_q;
    status_word_d = status_word_q;
    status_taken_d = status_taken_q;
    status_parity_d = status_parity_q;
    released_d = released_q || release_now;
    since_d = since_q;
    announced_d = announced_q + supersede_count - 3'(cmd_valid_i);

    if (release_now && (since_q != LateSince)) begin
      since_d = since_q + SinceW'(1);
    end

    // data words
    if (rx_take) begin
      if (msg_q.mode) begin
        mode_data_d = word.data;
      end
    end
    words_d = words_count;
    if (take_status) begin
      status_taken_d = 1'b1;
      status_word_d  = status_word;
    end
    if (take_data) begin
      tx_left_d = tx_left_q - word_count_t'(1);
    end
    if ((phase_q == MSG_TRANSMIT) && enc_mid_parity_i[bus]) begin
      status_parity_d = 1'b1;
    end

    // frozen until the next command is handed over
    if (freeze) begin
      outcome_d = !msg_q.legal ? RT_ILLEGAL : supersede_i[!bus] ? RT_SUPERSEDED : RT_WORD_COUNT;
    end

    // validation
    if (cmd_valid_i) begin
      msg_d = cmd_i;
      reply_d = !cmd_i.broadcast && !shutdown[cmd_i.bus];
      shut_d = shutdown[cmd_i.bus] && !cmd_i.broadcast;
      stores_d = cmd_stores;
      busy_msg_d = cmd_busy;
      dbca_d = cmd_i.mode && cmd_i.legal && (cmd_field.count == ModeDynamicBusControl) &&
          cfg_i.dbc_accept;
      snap_busy_d = cfg_i.busy;
      snap_service_d = cfg_i.service_request;
      snap_subsystem_d = cfg_i.subsystem_flag;
      snap_terminal_d = cfg_i.terminal_flag;
      resp_delay_d = cfg_i.resp_delay;
      rtrt_timeout_d = cfg_i.rtrt_timeout;
      tx_left_d = cmd_tx_words;
      words_d = '0;
      mode_data_d = cmd_mode_data;
      status_word_d = '0;
      status_taken_d = 1'b0;
      status_parity_d = 1'b0;
      released_d = 1'b0;
      since_d = '0;
      outcome_d = !cfg_i.enable ? RT_DISABLED : !cmd_i.legal ? RT_ILLEGAL : RT_SUPERSEDED;
    end
  end

  // phase and timer of a validated command
  always_comb begin
    phase_next = phase_d;
    timer_arm_next = timer_arm;
    timer_base_next = timer_base;
    timer_offset_next = timer_offset;
    if (emit) begin
      phase_next = MSG_IDLE;
    end
    if (freeze) begin
      phase_next = MSG_SUPERSEDED;
    end
    if (cmd_valid_i) begin
      timer_base_next = cmd_i.tag[TimerW-1:0];
      if (cmd_later || !cfg_i.enable) begin
        phase_next = MSG_SUPERSEDED;
        timer_arm_next = 1'b0;
      end else if (cmd_rx_words != '0) begin
        phase_next = MSG_RECEIVE;
        timer_arm_next = 1'b1;
        timer_offset_next = WatchOffset;
      end else begin
        phase_next = MSG_REPLY_WAIT;
        timer_arm_next = 1'b1;
        timer_offset_next = ReplyOffset + TimerW'(cfg_i.resp_delay);
      end
    end
  end

  // buffer manager exchange
  always_comb begin
    start_fields = '0;
    start_fields.transmit = field.transmit;
    start_fields.subaddress = field.subaddress;
    start_fields.words = msg_q.words;
    start_fields.broadcast = msg_q.broadcast;
    start_fields.tag = msg_q.tag[31:0];
  end

  assign commit = !drop && end_valid_end && (!field.transmit || (end_outcome != RT_SHUTDOWN));

  ep_rt_msg_xfer u_xfer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .want_i           (cmd_valid_i && cmd_stores && !cmd_later && cfg_i.enable),
      .start_i          (start_fields),
      .emit_i           (emit),
      .commit_i         (commit),
      .take_i           (rx_take && stores_q && !msg_q.mode),
      .data_i           (word.data),
      .active_o         (xfer_active),
      .counted_o        (rx_counted),
      .owed_o           (rx_owed),
      .start_addr_o     (start_addr),
      .buf_start_valid_o(buf_start_valid_o),
      .buf_start_o      (buf_start_o),
      .buf_start_done_i (buf_start_done_i),
      .buf_start_addr_i (buf_start_addr_i),
      .buf_rx_valid_o   (buf_rx_valid_o),
      .buf_rx_data_o    (buf_rx_data_o),
      .buf_end_valid_o  (buf_end_valid_o),
      .buf_end_commit_o (buf_end_commit_o),
      .buf_end_done_i   (buf_end_done_i)
  );

  // end record
  always_comb begin
    end_record = '0;
    end_record.tag = msg_q.tag;
    end_record.status_sent = status_sent_q ? status_word_q : '0;
    end_record.command = msg_q.word;
    if (rtrt_q) begin
      end_record.second = second_word_q;
    end else if (msg_q.mode && (msg_q.words != '0)) begin
      end_record.second = mode_data_q;
    end
    end_record.words = words_count + word_count_t'(rx_owed);
    end_record.data_addr = (end_record.words != '0) ? start_addr : '0;
    end_record.outcome = end_outcome;
    end_record.bus = bus;
    end_record.broadcast = msg_q.broadcast;
    end_record.log = msg_q.mode || !(end_outcome inside {RT_OK, RT_BUSY}) || msg_q.log_success;
    end_record.irq = msg_q.irq && msg_q.legal;
  end

  ep_rt_msg_end u_end (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (emit && !drop),
      .end_i      (end_record),
      .end_valid_o(end_valid_o),
      .end_o      (end_o),
      .end_ready_i(end_ready_i)
  );

  ep_rt_msg_status u_status (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .validate_i          (cmd_valid_i),
      .validate_cmd_i      (cmd_i),
      .error_i             (end_error),
      .effect_i            (end_effect),
      .effect_cmd_i        (msg_q),
      .effect_data_i       (mode_data_q),
      .sent_i              ((phase_q == MSG_REPLY_WAIT) && (phase_d == MSG_TRANSMIT)),
      .sent_word_i         (status_word_q),
      .message_error_o     (message_error),
      .broadcast_received_o(broadcast_received),
      .shutdown_o          (shutdown),
      .tf_inhibit_o        (tf_inhibit),
      .last_command_o      (last_command),
      .last_command_valid_o(last_command_valid),
      .last_status_o       (last_status),
      .selected_word_o     (selected_word),
      .sync_data_o         (sync_data),
      .sync_tag_o          (sync_tag),
      .sync_o              (sync_o),
      .reset_rt_o          (reset_rt_o)
  );

  // failsafe pulse, registered like the other event outputs
  logic failsafe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failsafe_q <= 1'b0;
    end else begin
      failsafe_q <= emit && (end_outcome == RT_FAILSAFE);
    end
  end

  assign failsafe_o = failsafe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= MSG_IDLE;
      msg_q <= '0;
      outcome_q <= RT_OK;
      reply_q <= 1'b0;
      shut_q <= 1'b0;
      stores_q <= 1'b0;
      busy_msg_q <= 1'b0;
      dbca_q <= 1'b0;
      snap_busy_q <= 1'b0;
      snap_service_q <= 1'b0;
      snap_subsystem_q <= 1'b0;
      snap_terminal_q <= 1'b0;
      resp_delay_q <= '0;
      rtrt_timeout_q <= '0;
      rx_left_q <= '0;
      tx_left_q <= '0;
      words_q <= '0;
      mode_data_q <= '0;
      rtrt_q <= 1'b0;
      second_word_q <= '0;
      status_limit_q <= '0;
      status_word_q <= '0;
      status_taken_q <= 1'b0;
      status_sent_q <= 1'b0;
      status_parity_q <= 1'b0;
      released_q <= 1'b0;
      since_q <= '0;
      late_q <= 1'b0;
      shadow_q <= 1'b0;
      quiet_q <= 1'b0;
      announced_q <= '0;
    end else begin
      phase_q <= phase_next;
      msg_q <= msg_d;
      outcome_q <= outcome_d;
      reply_q <= reply_d;
      shut_q <= shut_d;
      stores_q <= stores_d;
      busy_msg_q <= busy_msg_d;
      dbca_q <= dbca_d;
      snap_busy_q <= snap_busy_d;
      snap_service_q <= snap_service_d;
      snap_subsystem_q <= snap_subsystem_d;
      snap_terminal_q <= snap_terminal_d;
      resp_delay_q <= resp_delay_d;
      rtrt_timeout_q <= rtrt_timeout_d;
      rx_left_q <= cmd_valid_i ? cmd_rx_words : rx_left_d;
      tx_left_q <= tx_left_d;
      words_q <= words_d;
      mode_data_q <= mode_data_d;
      rtrt_q <= cmd_valid_i ? 1'b0 : rtrt_d;
      second_word_q <= cmd_valid_i ? '0 : second_word_d;
      status_limit_q <= status_limit_d;
      status_word_q <= status_word_d;
      status_taken_q <= status_taken_d;
      status_sent_q <= cmd_valid_i ? 1'b0 : status_sent_d;
      status_parity_q <= status_parity_d;
      released_q <= released_d;
      since_q <= since_d;
      late_q <= cmd_valid_i ? 1'b0 : late_d;
      shadow_q <= cmd_valid_i ? 1'b0 : shadow_d;
      quiet_q <= cmd_valid_i ? 1'b0 : quiet_d;
      announced_q <= announced_d;
    end
  end

  // fields not needed here
  logic unused_fields;
  assign unused_fields = ^{cfg_i.broadcast_enable, field.rt, field.count,
                           cmd_field.rt, cmd_field.subaddress};

  // state seen by the host
  always_comb begin
    state_o = '0;
    state_o.message_active = (phase_q != MSG_IDLE);
    state_o.shutdown = shutdown;
    state_o.tf_inhibit = tf_inhibit;
    state_o.last_command = last_command;
    state_o.last_command_valid = last_command_valid;
    state_o.last_status = last_status;
    state_o.selected_word = selected_word;
    state_o.sync_data = sync_data;
    state_o.sync_tag = sync_tag;
  end

  // checks
`ifndef SYNTHESIS
  // commands announced and not yet ended, the current one included
  logic [2:0] open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 3'(supersede_count) - 3'(emit);
    end
  end

  // invariants
  `EP_ASSERT(OneBusAtOnce_A, !(&enc_active_i))
  for (genvar line = 0; line < NumBuses; line++) begin : g_line_check
    `EP_ASSERT(NotOnShutdownBus_A, enc_started_i[line] |-> !shutdown[line])
    `EP_ASSERT(QuietLineAtStart_A, enc_started_i[line] |-> $past(!dec_hold_i[line]))
    `EP_ASSERT(StopIdles_A, enc_stop_o[line] |=> !enc_active_i[line])
  end
  `EP_ASSERT(EndOwed_A, emit |-> open_q != '0)
  `EP_ASSERT(OpenBound_A, open_q <= 3'd3)
  `EP_ASSERT(AnnouncedBound_A, announced_q <= 3'd2)
  `EP_ASSERT(NothingOpenWhenIdle_A, (phase_q == MSG_IDLE) && (announced_q == '0) |-> open_q == '0)
  `EP_ASSERT(OneMessageAtATime_A, cmd_valid_i |-> !active)
  `EP_ASSERT(CommandAnnounced_A, cmd_valid_i |-> announced_q != '0)
  `EP_ASSERT(FrozenHasOutcome_A, phase_q == MSG_SUPERSEDED |-> outcome_q != RT_OK)
  // the rt-rt decision reads only the sign of Q - S, which is exact while S
  // lies within half the timer range after the second command
  logic [TimerW-1:0] status_after_second;
  assign status_after_second = TimerW'(dec_sync_tag_i[bus]) - status_limit_q +
      TimerW'(rtrt_timeout_q);
  `EP_ASSERT(StatusNearSecond_A,
             (phase_q == MSG_RTRT_WAIT) && sync_valid |-> !status_after_second[TimerW-1])

  // handshakes
  `EP_ASSERT(AddressKnownAtEnd_A, emit && (end_record.words != '0) |-> xfer_active)
  `EP_ASSERT(TxReadyWithValid_A, buf_tx_ready_o |-> buf_tx_valid_i)
  `EP_ASSERT(
      TxHeld_A,
      buf_tx_valid_i && !buf_tx_ready_o && xfer_active && !emit |=> buf_tx_valid_i || !xfer_active)
  `EP_ASSERT(DataInTime_A, (phase_q == MSG_TRANSMIT) && enc_end_i[bus] |-> tx_left_q == '0)

  `EP_ASSERT_KNOWN(ControlKnown_A, {enc_valid_o, enc_stop_o, enc_hold_o, buf_start_valid_o,
                                    buf_rx_valid_o, buf_tx_ready_o, buf_end_valid_o, end_valid_o,
                                    failsafe_o, reset_rt_o, sync_o})
  `EP_ASSERT_KNOWN(InputsKnown_A, {supersede_i, cmd_valid_i, second_valid_i, dec_sync_valid_i,
                                   dec_word_valid_i, dec_hold_i, dec_receiving_i, enc_ready_i,
                                   enc_started_i, enc_mid_parity_i, enc_active_i, enc_end_i,
                                   enc_failsafe_i, buf_start_done_i, buf_tx_valid_i,
                                   buf_end_done_i, end_ready_i})

  `EP_COVER(SupersedeWhileSending_C, (phase_q == MSG_TRANSMIT) && supersede_i[!bus])
  `EP_COVER(SupersedeWhileWaiting_C, (phase_q == MSG_REPLY_WAIT) && supersede_i[!bus])
  `EP_COVER(SupersedeWhileReceiving_C, (phase_q == MSG_RECEIVE) && supersede_i[!bus])
  `EP_COVER(SupersedeAtEnd_C, active && natural_end && (|supersede_i))
  `EP_COVER(BroadcastSenderDrop_C, drop)
  `EP_COVER(RtrtStatusCounted_C, (phase_q == MSG_RTRT_WAIT) && (phase_d == MSG_RTRT_WORD))
  `EP_COVER(RtrtNoStatus_C, (phase_q == MSG_RTRT_WAIT) && timer_fire && !sync_valid)
  `EP_COVER(LateReply_C, emit && (end_outcome == RT_LATE_REPLY))
  `EP_COVER(HeldByLine_C, release_now && dec_hold_i[bus])
  `EP_COVER(ExtraWord_C, (phase_q == MSG_REPLY_WAIT) && sync_valid)
  `EP_COVER(NextAfterBroadcast_C,
            (phase_q == MSG_REPLY_WAIT) && sync_valid && msg_q.broadcast && quiet_q)
  `EP_COVER(FailsafeEnd_C, emit && (end_outcome == RT_FAILSAFE))
  `EP_COVER(DisabledEnd_C, emit && (end_outcome == RT_DISABLED))
`endif

endmodule
