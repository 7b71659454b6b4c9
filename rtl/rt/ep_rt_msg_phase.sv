module ep_rt_msg_phase
  import ep_common_pkg::*;
  import ep_rt_pkg::*;
(
    input  chip_time_t                       time_i,
    input  rt_msg_phase_e                    phase_i,
    input  rt_cmd_t                          msg_i,
    input  word_count_t                      rx_left_i,
    input  logic                             rtrt_i,
    input  logic          [            15:0] second_word_i,
    input  logic          [    RtTimerW-1:0] status_limit_i,
    input  logic                             status_sent_i,
    input  logic                             late_i,
    input  logic                             shadow_i,
    input  logic                             quiet_i,
    input  logic                             reply_i,
    input  logic                             shut_i,
    input  logic                             broadcast_i,
    input  logic          [  RespDelayW-1:0] resp_delay_i,
    input  logic          [RtrtTimeoutW-1:0] rtrt_timeout_i,
    input  logic          [    RtTimerW-1:0] shadow_clocks_i,
    input  logic                             release_i,
    input  logic                             late_start_i,
    input  logic                             timer_fire_i,
    input  logic                             sync_valid_i,
    input  chip_time_t                       sync_tag_i,
    input  logic                             word_valid_i,
    input  rx_word_t                         word_i,
    input  logic                             hold_i,
    input  logic                             receiving_i,
    input  logic                             second_valid_i,
    input  rt_second_t                       second_i,
    input  logic                             started_i,
    input  logic                             failsafe_i,
    input  logic                             end_i,
    output rt_msg_phase_e                    phase_o,
    output word_count_t                      rx_left_o,
    output logic                             rtrt_o,
    output logic          [            15:0] second_word_o,
    output logic          [    RtTimerW-1:0] status_limit_o,
    output logic                             status_sent_o,
    output logic                             late_o,
    output logic                             shadow_o,
    output logic                             quiet_o,
    output logic                             timer_arm_o,
    output logic          [    RtTimerW-1:0] timer_base_o,
    output logic          [    RtTimerW-1:0] timer_offset_o,
    output logic                             timer_cancel_o,
    output logic                             found_o,
    output rt_outcome_e                      found_outcome_o,
    output logic                             natural_end_o,
    output logic                             rx_take_o
);

  command_t field;
  logic word_bad;
  logic second_here;
  logic [RtTimerW-1:0] status_room;
  status_t their_status;

  assign field = command_t'(msg_i.word);
  assign word_bad = word_i.err_manchester || word_i.err_parity || word_i.err_bit_count;
  assign status_room = RtTimerW'(RtStatusLimitBase) + status_limit_i - sync_tag_i[RtTimerW-1:0];
  assign their_status = status_t'(word_i.data);

  // the second command of an rt-rt transfer takes the place of the first data word
  assign second_here = second_valid_i && (second_i.bus == msg_i.bus) && !rtrt_i && !msg_i.mode &&
      !field.transmit && (rx_left_i == msg_i.words);

  // phase sequence of the current message
  always_comb begin
    phase_o = phase_i;
    rx_left_o = rx_left_i;
    rtrt_o = rtrt_i;
    second_word_o = second_word_i;
    status_limit_o = status_limit_i;
    status_sent_o = status_sent_i;
    late_o = late_i;
    shadow_o = shadow_i;
    quiet_o = quiet_i;
    timer_arm_o = 1'b0;
    timer_base_o = '0;
    timer_offset_o = '0;
    timer_cancel_o = 1'b0;
    found_o = 1'b0;
    found_outcome_o = RT_OK;
    natural_end_o = 1'b0;
    rx_take_o = 1'b0;

    unique case (phase_i)
      MSG_RECEIVE: begin
        if (sync_valid_i) begin
          timer_cancel_o = 1'b1;
        end
        if (word_valid_i) begin
          if (second_here) begin
            phase_o = MSG_RTRT_WAIT;
            rtrt_o = 1'b1;
            second_word_o = second_i.word;
            status_limit_o = second_i.tag[RtTimerW-1:0] + RtTimerW'(rtrt_timeout_i);
            timer_arm_o = 1'b1;
            timer_base_o = second_i.tag[RtTimerW-1:0];
            timer_offset_o = RtTimerW'(RtStatusDecideBase) + RtTimerW'(rtrt_timeout_i);
          end else if (word_bad || (word_i.sync == SYNC_CMD)) begin
            found_o = 1'b1;
            found_outcome_o = RT_DATA_ERROR;
          end else if (!word_i.contiguous) begin
            found_o = 1'b1;
            found_outcome_o = RT_WORD_COUNT;
          end else begin
            rx_take_o = 1'b1;
            rx_left_o = rx_left_i - word_count_t'(1);
            timer_arm_o = 1'b1;
            timer_base_o = word_i.tag[RtTimerW-1:0];
            if (rx_left_i == word_count_t'(1)) begin
              phase_o = MSG_REPLY_WAIT;
              timer_offset_o = RtTimerW'(RtReplyOffset) + RtTimerW'(resp_delay_i);
            end else begin
              timer_offset_o = RtTimerW'(RtWatchOffset);
              if (!receiving_i) begin
                found_o = 1'b1;
                found_outcome_o = RT_WORD_COUNT;
              end
            end
          end
        end else if (!receiving_i || timer_fire_i) begin
          found_o = 1'b1;
          found_outcome_o = RT_WORD_COUNT;
        end
      end

      // the transmitting rt's status counts when its S is at or before Q
      MSG_RTRT_WAIT: begin
        if (sync_valid_i) begin
          timer_cancel_o = 1'b1;
          if (!status_room[RtTimerW-1]) begin
            phase_o = MSG_RTRT_WORD;
          end else begin
            found_o = 1'b1;
            found_outcome_o = RT_NO_STATUS;
          end
        end else if (timer_fire_i) begin
          found_o = 1'b1;
          found_outcome_o = RT_NO_STATUS;
        end
      end

      MSG_RTRT_WORD: begin
        if (word_valid_i) begin
          if (word_bad || (word_i.sync != SYNC_CMD) || their_status.message_error ||
              their_status.busy || (their_status.rt != second_word_i[15:11])) begin
            found_o = 1'b1;
            found_outcome_o = RT_BAD_STATUS;
          end else begin
            phase_o = MSG_RECEIVE;
            timer_arm_o = 1'b1;
            timer_base_o = word_i.tag[RtTimerW-1:0];
            timer_offset_o = RtTimerW'(RtWatchOffset);
          end
        end
      end

      // an extra word's sync ends the message and other line activity holds
      // the reply; a broadcast is complete once the line has gone idle after
      // its last word, so the next message may start before its end
      // a word handed over here without its sync is one that the decoder cut
      // at its length limit, which counts as an extra word too
      MSG_REPLY_WAIT: begin
        if (!receiving_i) begin
          quiet_o = 1'b1;
        end
        if ((sync_valid_i || word_valid_i) && !shadow_i && !(broadcast_i && quiet_i)) begin
          found_o = 1'b1;
          found_outcome_o = RT_WORD_COUNT;
        end else if (reply_i) begin
          if (started_i) begin
            phase_o = MSG_TRANSMIT;
            status_sent_o = 1'b1;
            late_o = late_start_i;
          end
        end else if (shadow_i) begin
          natural_end_o = timer_fire_i;
        end else if (release_i && (!hold_i || (broadcast_i && quiet_i))) begin
          if (shut_i) begin
            shadow_o = 1'b1;
            timer_arm_o = 1'b1;
            timer_base_o = time_i[RtTimerW-1:0] + RtTimerW'(1);
            timer_offset_o = shadow_clocks_i;
          end else begin
            natural_end_o = 1'b1;
          end
        end
      end

      MSG_TRANSMIT: begin
        if (failsafe_i) begin
          found_o = 1'b1;
          found_outcome_o = RT_FAILSAFE;
        end else if (end_i) begin
          natural_end_o = 1'b1;
        end
      end

      default: begin
      end
    endcase
  end


  // fields not needed here
  logic unused_fields;
  assign unused_fields = ^{time_i[TimeW-1:RtTimerW], field.rt, field.subaddress, field.count,
                           their_status, second_i.tag[TimeW-1:RtTimerW], msg_i.tag, msg_i.legal,
                           msg_i.broadcast, msg_i.sender_of_broadcast, msg_i.log_success, msg_i.irq,
                           sync_tag_i[TimeW-1:RtTimerW], word_i.tag[TimeW-1:RtTimerW]};

endmodule
