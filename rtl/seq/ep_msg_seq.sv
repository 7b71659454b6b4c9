`include "ep_assert.svh"

module ep_msg_seq
  import ep_common_pkg::*;
  import ep_pkg::*;
  import ep_seq_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  chip_time_t                     time_i,
    input  logic                           arm_valid_i,
    input  attempt_t                       arm_i,
    output logic                           arm_ready_o,
    input  logic                           abort_i,
    output logic                           aborted_o,
    output logic                           started_o,
    output logic                           done_valid_o,
    output attempt_result_t                done_o,
    output logic            [NumBuses-1:0] enc_valid_o,
    output tx_word_t                       enc_word_o,
    output logic                           enc_first_o,
    output target_t                        enc_target_o,
    output timing_t                        enc_timing_o,
    input  logic            [NumBuses-1:0] enc_ready_i,
    output logic            [NumBuses-1:0] enc_abort_o,
    input  logic            [NumBuses-1:0] enc_started_i,
    input  logic            [NumBuses-1:0] enc_mid_parity_i,
    input  logic            [NumBuses-1:0] enc_active_i,
    input  logic            [NumBuses-1:0] enc_failsafe_i,
    input  logic            [NumBuses-1:0] dec_sync_valid_i,
    input  sync_e           [NumBuses-1:0] dec_sync_type_i,
    input  chip_time_t      [NumBuses-1:0] dec_sync_tag_i,
    input  logic            [NumBuses-1:0] dec_word_valid_i,
    input  rx_word_t        [NumBuses-1:0] dec_word_i,
    input  logic            [NumBuses-1:0] dec_receiving_i,
    output logic                           deadline_o,
    output logic                           hold_o,
    output ram_req_t                       ram_req_o,
    input  ram_rsp_t                       ram_rsp_i,
    output logic                           event_valid_o,
    output event_t                         event_o,
    input  logic                           event_ready_i
);

  localparam int unsigned TripSlot = NumBuses;
  localparam int unsigned NumLogSlots = NumBuses + 1;
  localparam logic [4:0] ModeTransmitStatus = 5'd2;
  localparam logic [4:0] ModeTransmitLastCommand = 5'd18;

  // attempt state
  seq_state_e state_q;
  seq_state_e state_d;
  attempt_t attempt_q;
  attempt_t attempt_d;
  send_plan_t send_plan_q;
  send_plan_t send_plan_d;
  receive_plan_t receive_plan_q;
  receive_plan_t receive_plan_d;
  logic begin_q;
  logic tx_fault_q;
  logic tx_fault_d;
  logic window_live_q;
  logic window_live_d;
  logic wrong_logged_q;
  logic wrong_logged_d;
  logic done_q;
  logic done_d;
  attempt_result_t done_result_q;
  attempt_result_t done_result_d;
  logic aborted_q;
  logic aborted_d;
  desc_index_t owner_index_q;
  logic [AttemptW-1:0] owner_attempt_q;

  // responses seen on each bus
  logic [NumBuses-1:0] receiving_q;
  logic [NumBuses-1:0] in_response_q;
  logic [NumBuses-1:0] in_response_d;
  rx_class_e [NumBuses-1:0] class_q;
  rx_class_e [NumBuses-1:0] class_d;
  desc_index_t [NumBuses-1:0] class_index_q;
  desc_index_t [NumBuses-1:0] class_index_d;
  logic [NumBuses-1:0][AttemptW-1:0] class_attempt_q;
  logic [NumBuses-1:0][AttemptW-1:0] class_attempt_d;

  command_t arm_command1;
  command_t arm_command2;
  logic arm_mode;
  logic arm_mode_data;
  send_plan_t arm_send_plan;
  receive_plan_t arm_receive_plan;
  logic arm;
  logic bus;
  logic open;
  logic stop;
  logic ram_busy;
  logic [NumBuses-1:0] new_response;
  logic [NumBuses-1:0] response_end;
  logic [NumBuses-1:0] tag_late;
  logic [NumBuses-1:0] accepted;
  window_time_t [NumBuses-1:0] sync_tag;
  window_time_t now;

  // streamer
  logic stream_valid;
  tx_word_t stream_word;
  logic stream_first;
  logic last_parity;
  logic stream_busy;
  ram_req_t stream_req;
  ram_rsp_t stream_rsp;

  // checker and timer
  logic check_start_ref;
  window_time_t check_ref;
  window_time_t window_ref;
  logic decide;
  logic check_waiting;
  logic check_unexpected;
  logic check_finish;
  attempt_result_t check_result;
  logic resp_start;
  logic window_deadline;
  logic window_open;
  logic heard_q;
  logic heard_d;
  logic resp_word;
  logic resp_end;
  logic trail_deadline;

  // receive writer
  logic store_valid;
  store_word_t store_word;
  logic store_busy;
  ram_req_t store_req;
  logic store_gnt;

  // events
  logic [NumLogSlots-1:0] post_valid;
  event_t [NumLogSlots-1:0] post;

  assign arm_ready_o = (state_q == SEQ_IDLE);
  assign arm = arm_valid_i && arm_ready_o;
  assign bus = attempt_q.bus;
  assign open = (state_q == SEQ_RUN) || (state_q == SEQ_FINISH);
  assign ram_busy = stream_busy || store_busy;
  assign now = time_i[WindowW-1:0];

  // transfer plan, with the data direction of a mode code taken from its T/R bit
  always_comb begin
    arm_command1 = command_t'(arm_i.command1);
    arm_command2 = command_t'(arm_i.command2);
    arm_mode = (arm_i.xfer == XFER_MODE) || (arm_i.xfer == XFER_MODE_RX) ||
        (arm_i.xfer == XFER_MODE_TX);
    arm_mode_data = (arm_i.xfer == XFER_MODE_RX) || (arm_i.xfer == XFER_MODE_TX);

    arm_send_plan.send_ram = (arm_i.xfer == XFER_BC_RT) || (arm_mode_data && !arm_command1.transmit);
    arm_send_plan.send_command2 = (arm_i.xfer == XFER_RT_RT);
    arm_send_plan.send_total = WordCountW'(1);
    if (arm_send_plan.send_ram) begin
      arm_send_plan.send_total = WordCountW'(1) + arm_i.words;
    end else if (arm_send_plan.send_command2) begin
      arm_send_plan.send_total = WordCountW'(2);
    end

    arm_receive_plan.rt_rt = (arm_i.xfer == XFER_RT_RT);
    arm_receive_plan.broadcast = arm_i.broadcast;
    arm_receive_plan.receive_words = '0;
    if ((arm_i.xfer == XFER_RT_BC) || arm_receive_plan.rt_rt ||
        (arm_mode_data && arm_command1.transmit)) begin
      arm_receive_plan.receive_words = arm_i.words;
    end
    arm_receive_plan.status_exempt = arm_mode && ((arm_command1.count == ModeTransmitStatus) ||
                                                  (arm_command1.count == ModeTransmitLastCommand));
    arm_receive_plan.rt1 = arm_command1.rt;
    arm_receive_plan.rt2 = arm_command2.rt;
  end

  // attempt control
  always_comb begin
    state_d = state_q;
    attempt_d = attempt_q;
    send_plan_d = send_plan_q;
    receive_plan_d = receive_plan_q;
    tx_fault_d = tx_fault_q;
    window_live_d = window_live_q;
    wrong_logged_d = wrong_logged_q;
    done_d = 1'b0;
    done_result_d = done_result_q;
    aborted_d = 1'b0;
    started_o = 1'b0;
    enc_abort_o = '0;
    stop = 1'b0;

    unique case (state_q)
      SEQ_IDLE: begin
        if (arm) begin
          state_d = SEQ_ARMED;
          attempt_d = arm_i;
          send_plan_d = arm_send_plan;
          receive_plan_d = arm_receive_plan;
          tx_fault_d = 1'b0;
          window_live_d = 1'b0;
          wrong_logged_d = 1'b0;
        end
      end

      SEQ_ARMED: begin
        if (enc_started_i[bus]) begin
          state_d   = SEQ_RUN;
          started_o = 1'b1;
        end else if (enc_failsafe_i[bus]) begin
          state_d = SEQ_FINISH;
          tx_fault_d = 1'b1;
          stop = 1'b1;
        end else if (abort_i) begin
          state_d = SEQ_ABORT;
        end
      end

      // the encoder may still start in the cycle that meets the abort
      SEQ_ABORT: begin
        enc_abort_o[bus] = 1'b1;
        if (enc_started_i[bus]) begin
          state_d   = SEQ_RUN;
          started_o = 1'b1;
        end else begin
          state_d = SEQ_DROP;
        end
      end

      SEQ_DROP: begin
        if (enc_started_i[bus]) begin
          state_d   = SEQ_RUN;
          started_o = 1'b1;
        end else if (!ram_busy) begin
          state_d = SEQ_IDLE;
          aborted_d = 1'b1;
          stop = 1'b1;
        end
      end

      SEQ_RUN: begin
        if (last_parity) begin
          window_live_d = 1'b1;
        end
        if (enc_failsafe_i[bus]) begin
          state_d = SEQ_FINISH;
          tx_fault_d = 1'b1;
          stop = 1'b1;
        end else if (check_finish) begin
          state_d = SEQ_FINISH;
        end
      end

      SEQ_FINISH: begin
        if (!ram_busy) begin
          state_d = SEQ_IDLE;
          done_d = 1'b1;
          done_result_d = check_result;
          if (tx_fault_q) begin
            done_result_d.outcome = OUT_TX_FAULT;
            done_result_d.first_good = 1'b0;
            done_result_d.second_good = 1'b0;
            done_result_d.fault_second = receive_plan_q.rt_rt;
          end
        end
      end

      default: begin
        state_d = SEQ_IDLE;
      end
    endcase

    for (int index = 0; index < NumBuses; index++) begin
      if (new_response[index] && (class_d[index] == RX_WRONG)) begin
        wrong_logged_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEQ_IDLE;
      attempt_q <= '0;
      send_plan_q <= '0;
      receive_plan_q <= '0;
      begin_q <= 1'b0;
      tx_fault_q <= 1'b0;
      window_live_q <= 1'b0;
      wrong_logged_q <= 1'b0;
      done_q <= 1'b0;
      done_result_q <= '{outcome: OUT_OK, default: '0};
      aborted_q <= 1'b0;
      owner_index_q <= '0;
      owner_attempt_q <= '0;
    end else begin
      state_q <= state_d;
      attempt_q <= attempt_d;
      send_plan_q <= send_plan_d;
      receive_plan_q <= receive_plan_d;
      begin_q <= arm;
      tx_fault_q <= tx_fault_d;
      window_live_q <= window_live_d;
      wrong_logged_q <= wrong_logged_d;
      done_q <= done_d;
      done_result_q <= done_result_d;
      aborted_q <= aborted_d;
      if (started_o) begin
        owner_index_q   <= attempt_q.index;
        owner_attempt_q <= attempt_q.attempt;
      end
    end
  end

  assign aborted_o = aborted_q;
  assign done_valid_o = done_q;
  assign done_o = done_result_q;

  // responses on both buses
  // a response is classed at its first sync and logged against the attempt that started last
  for (genvar index = 0; index < NumBuses; index++) begin : g_bus
    assign sync_tag[index] = dec_sync_tag_i[index][WindowW-1:0];
    assign new_response[index] = dec_sync_valid_i[index] && !in_response_q[index];
    assign response_end[index] = in_response_q[index] && receiving_q[index] &&
        !dec_receiving_i[index];
    assign accepted[index] = new_response[index] && (class_d[index] == RX_ACCEPT);
  end

  always_comb begin
    in_response_d = in_response_q;
    class_d = class_q;
    class_index_d = class_index_q;
    class_attempt_d = class_attempt_q;
    for (int index = 0; index < NumBuses; index++) begin
      if (dec_word_valid_i[index] && (class_q[index] != RX_ACCEPT)) begin
        class_d[index] = RX_DISCARD;
      end
      if (response_end[index]) begin
        in_response_d[index] = 1'b0;
        class_d[index] = RX_NONE;
      end
      if (new_response[index]) begin
        in_response_d[index]   = 1'b1;
        class_index_d[index]   = owner_index_q;
        class_attempt_d[index] = owner_attempt_q;
        if ((1'(index) == bus) && open && check_waiting && !tag_late[index]) begin
          class_d[index] = RX_ACCEPT;
        end else if ((1'(index) != bus) && open && !(window_live_q && tag_late[index])) begin
          class_d[index] = wrong_logged_q ? RX_DISCARD : RX_WRONG;
        end else begin
          class_d[index] = RX_LATE;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      receiving_q <= '0;
      in_response_q <= '0;
      class_q <= {NumBuses{RX_NONE}};
      class_index_q <= '0;
      class_attempt_q <= '0;
    end else begin
      receiving_q <= dec_receiving_i;
      in_response_q <= in_response_d;
      class_q <= class_d;
      class_index_q <= class_index_d;
      class_attempt_q <= class_attempt_d;
    end
  end

  assign resp_start = new_response[bus] && (class_d[bus] == RX_ACCEPT);
  assign resp_word  = dec_word_valid_i[bus] && (class_q[bus] == RX_ACCEPT);
  assign resp_end   = response_end[bus] && (class_q[bus] == RX_ACCEPT);

  // transmit words
  ep_seq_stream u_stream (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .begin_i      (begin_q),
      .stop_i       (stop),
      .plan_i       (send_plan_q),
      .command1_i   (attempt_q.command1),
      .command2_i   (attempt_q.command2),
      .buffer_i     (attempt_q.buffer),
      .started_i    (started_o),
      .word_ready_i (enc_ready_i[bus]),
      .mid_parity_i (enc_mid_parity_i[bus]),
      .word_valid_o (stream_valid),
      .word_o       (stream_word),
      .word_first_o (stream_first),
      .last_parity_o(last_parity),
      .busy_o       (stream_busy),
      .ram_req_o    (stream_req),
      .ram_rsp_i    (stream_rsp)
  );

  // an aborted first word is withheld so that the encoder cannot take it again
  always_comb begin
    enc_valid_o = '0;
    enc_valid_o[bus] = stream_valid && (state_q != SEQ_ABORT) && (state_q != SEQ_DROP) &&
        (state_q != SEQ_IDLE);
  end

  assign enc_word_o   = stream_word;
  assign enc_first_o  = stream_first;
  assign enc_target_o = attempt_q.target;
  assign enc_timing_o = attempt_q.timing;

  // response windows
  ep_seq_timer u_timer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .now_i      (now),
      .timeout_i  (attempt_q.timing.timeout),
      .start_now_i(last_parity && (state_q == SEQ_RUN)),
      .start_ref_i(check_start_ref),
      .ref_i      (check_ref),
      .tag_i      (sync_tag),
      .tag_late_o (tag_late),
      .ref_o      (window_ref),
      .deadline_o (window_deadline),
      .decide_o   (decide)
  );

  // a window whose response was already confirmed takes its gap from the response end, not from D
  assign window_open = (last_parity && (state_q == SEQ_RUN)) || check_start_ref;

  always_comb begin
    heard_d = heard_q;
    if (window_open) begin
      heard_d = 1'b0;
    end
    if (resp_start) begin
      heard_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heard_q <= 1'b0;
    end else begin
      heard_q <= heard_d;
    end
  end

  assign deadline_o = (window_deadline && !heard_q) || trail_deadline;

  // the receiving rt's window after a transmitting rt's response that no first window took
  ep_seq_trail u_trail (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now),
      .started_i     (started_o),
      .bus_i         (bus),
      .plan_i        (receive_plan_q),
      .timeout_i     (attempt_q.timing.timeout),
      .gap_i         (attempt_q.timing.gap),
      .first_open_i  (last_parity && (state_q == SEQ_RUN)),
      .later_open_i  (check_start_ref),
      .accept_i      (accepted),
      .new_response_i(new_response),
      .word_valid_i  (dec_word_valid_i),
      .word_i        (dec_word_i),
      .response_end_i(response_end),
      .hold_o        (hold_o),
      .deadline_o    (trail_deadline)
  );

  ep_seq_check u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .plan_i       (receive_plan_q),
      .resp_min_i   (attempt_q.timing.resp_min),
      .resp_max_i   (attempt_q.timing.resp_max),
      .load_i       (begin_q),
      .clear_i      (stop),
      .begin_i      (last_parity && (state_q == SEQ_RUN)),
      .decide_i     (decide),
      .ref_i        (window_ref),
      .start_ref_o  (check_start_ref),
      .ref_o        (check_ref),
      .resp_start_i (resp_start),
      .resp_tag_i   (sync_tag[bus]),
      .word_valid_i (resp_word),
      .word_i       (dec_word_i[bus]),
      .resp_end_i   (resp_end),
      .waiting_o    (check_waiting),
      .unexpected_o (check_unexpected),
      .store_valid_o(store_valid),
      .store_o      (store_word),
      .finish_o     (check_finish),
      .result_o     (check_result)
  );

  // received data to the buffer
  ep_seq_store u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .buffer_i     (attempt_q.buffer),
      .tag_words_i  (attempt_q.tag_words),
      .store_valid_i(store_valid),
      .store_i      (store_word),
      .busy_o       (store_busy),
      .ram_req_o    (store_req),
      .ram_gnt_i    (store_gnt)
  );

  // one ram port; an attempt either reads transmit data or writes received data
  assign ram_req_o = stream_req.req ? stream_req : store_req;
  assign store_gnt = ram_rsp_i.gnt && !stream_req.req;

  always_comb begin
    stream_rsp = ram_rsp_i;
    stream_rsp.gnt = ram_rsp_i.gnt && stream_req.req;
  end

  // events
  always_comb begin
    post_valid = '0;
    post = '0;
    for (int index = 0; index < NumBuses; index++) begin
      post[index].bus = 1'(index);
      post[index].index = class_index_q[index];
      post[index].attempt = class_attempt_q[index];
      post[index].detail = {15'd0, dec_word_i[index].sync, dec_word_i[index].data};
      if (dec_word_valid_i[index] && (class_q[index] == RX_LATE)) begin
        post_valid[index] = 1'b1;
        post[index].code  = EV_LATE_RESPONSE;
      end else if (dec_word_valid_i[index] && (class_q[index] == RX_WRONG)) begin
        post_valid[index] = 1'b1;
        post[index].code  = EV_WRONG_BUS;
      end else if ((1'(index) == bus) && check_unexpected) begin
        post_valid[index] = 1'b1;
        post[index].code = EV_UNEXPECTED;
        post[index].index = attempt_q.index;
        post[index].attempt = attempt_q.attempt;
        post[index].detail = {16'd0, dec_word_i[index].data};
      end
    end
    post_valid[TripSlot] = |enc_failsafe_i;
    post[TripSlot] = '{
        code: EV_FAILSAFE_TRIP,
        index: attempt_q.index,
        bus: enc_failsafe_i[1],
        attempt: attempt_q.attempt,
        detail: '0
    };
  end

  ep_seq_log #(
      .NumSlots(NumLogSlots)
  ) u_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .post_valid_i (post_valid),
      .post_i       (post),
      .event_valid_o(event_valid_o),
      .event_o      (event_o),
      .event_ready_i(event_ready_i)
  );

  // the sync type also comes with each word, and only the low time bits are used
  logic unused;
  assign unused = ^{dec_sync_type_i, time_i[TimeW-1:WindowW], enc_active_i, arm_command1.subaddress,
                    arm_command2.transmit, arm_command2.subaddress, arm_command2.count};

`ifndef SYNTHESIS
  logic started_seen_q;
  logic done_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_seen_q <= 1'b0;
      done_seen_q <= 1'b0;
    end else begin
      if (arm) begin
        started_seen_q <= 1'b0;
        done_seen_q <= 1'b0;
      end
      if (started_o) begin
        started_seen_q <= 1'b1;
      end
      if (done_valid_o) begin
        done_seen_q <= 1'b1;
      end
    end
  end

  `EP_ASSERT(ArmOnlyIdle_A, arm |-> (state_q == SEQ_IDLE) && !ram_busy)
  `EP_ASSERT(ArmAfterDone_A, arm |-> !started_seen_q || done_seen_q)
  `EP_ASSERT(OneEncoder_A, $onehot0(enc_valid_o | enc_abort_o))
  `EP_ASSERT(OtherEncoderQuiet_A, open |-> !enc_active_i[!bus])
  `EP_ASSERT(DoneOnce_A, done_valid_o |-> !done_seen_q)
  `EP_ASSERT(DoneAfterStart_A, done_valid_o |-> started_seen_q || tx_fault_q)
  `EP_ASSERT(AbortedUnstarted_A, aborted_o |-> !started_seen_q)
  `EP_ASSERT(OneStart_A, started_o |-> !started_seen_q)
  `EP_ASSERT(RamOneSource_A, !(stream_req.req && store_req.req))
  `EP_ASSERT(RamStable_A, ram_req_o.req && !ram_rsp_i.gnt |=> ram_req_o.req && $stable(ram_req_o))
  `EP_ASSERT(GrantOnRequest_A, ram_rsp_i.gnt |-> ram_req_o.req)
  `EP_ASSERT(ReceivingAfterSync_A, new_response[0] |=> dec_receiving_i[0])
  `EP_ASSERT(ReceivingAfterSyncB_A, new_response[1] |=> dec_receiving_i[1])
  `EP_ASSERT(WordInResponse_A, (dec_word_valid_i & ~in_response_q) == '0)
  `EP_ASSERT_KNOWN(ControlKnown_A, {arm_ready_o, done_valid_o, aborted_o, started_o, enc_valid_o,
                                    enc_abort_o, deadline_o, hold_o, ram_req_o.req, event_valid_o})
  `EP_ASSERT_KNOWN(InputsKnown_A, {arm_valid_i, abort_i, enc_started_i, enc_mid_parity_i,
                                   enc_failsafe_i, dec_sync_valid_i, dec_word_valid_i,
                                   dec_receiving_i, ram_rsp_i.gnt, ram_rsp_i.rvalid, event_ready_i})
  `EP_COVER(AbortDropped_C, aborted_o)
  `EP_COVER(AbortLost_C, started_o && (state_q != SEQ_ARMED))
  `EP_COVER(WrongBus_C, post_valid[0] && (post[0].code == EV_WRONG_BUS))
  `EP_COVER(LateResponse_C, |new_response && (class_d[0] == RX_LATE || class_d[1] == RX_LATE))
  `EP_COVER(TransmitterFault_C, done_valid_o && (done_o.outcome == OUT_TX_FAULT))
`endif

endmodule
