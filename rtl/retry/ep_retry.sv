`include "ep_assert.svh"

module ep_retry
  import ep_common_pkg::*;
  import ep_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       offer_valid_i,
    input  offer_t                                     offer_i,
    output logic                                       offer_ready_o,
    input  logic                                       withdraw_i,
    input  logic                                       withdraw_requeue_i,
    output logic                                       busy_o,
    output logic                                       started_o,
    output logic                                       withdrawn_o,
    output desc_index_t                                pp_index_o,
    input  pp_state_t                                  pp_state_i,
    input  logic            [NumBuses-1:0][NumRts-1:0] demoted_i,
    input  logic                                       health_busy_i,
    output logic                                       health_valid_o,
    output health_event_t                              health_o,
    input  logic                                       health_ready_i,
    output logic                                       arm_valid_o,
    output attempt_t                                   arm_o,
    input  logic                                       arm_ready_i,
    output logic                                       abort_o,
    input  logic                                       aborted_i,
    input  logic                                       seq_started_i,
    input  logic                                       done_valid_i,
    input  attempt_result_t                            done_i,
    output logic                                       end_valid_o,
    output end_report_t                                end_o,
    input  logic                                       end_ready_i,
    output logic                                       event_valid_o,
    output event_t                                     event_o,
    input  logic                                       event_ready_i
);

  localparam ram_addr_t DataFirstRow = ram_addr_t'(DataRowBase);
  localparam int unsigned RowW = RamAddrW + 1;
  localparam logic [RowW-1:0] DataEndRow = RowW'(RamRows);
  localparam int unsigned HealthSlots = 2;
  localparam int unsigned RtSlots = 2 ** $bits(rt_addr_t);

  typedef enum logic [3:0] {
    S_IDLE,
    S_DECODE,
    S_CHECK,
    S_ARM,
    S_WAIT,
    S_ABORT,
    S_RESULT,
    S_WITHDRAWN,
    S_END
  } state_e;

  state_e state_q;
  state_e state_d;

  offer_t offer_q;

  // decode stage
  xfer_e xfer;
  logic broadcast;
  logic [5:0] words;
  logic moves_data;
  logic receive;
  logic [4:0] rows;
  logic command_error;
  logic rt1_used;
  logic rt2_used;

  xfer_e xfer_q;
  logic broadcast_q;
  logic [5:0] words_q;
  logic moves_data_q;
  logic receive_q;
  logic [4:0] rows_q;
  logic command_error_q;
  logic rt1_used_q;
  logic rt2_used_q;

  // message state
  logic bus_q;
  logic last_bus_q;
  ram_addr_t buffer_q;
  logic [AttemptW-1:0] attempt_q;
  logic [3:0] starts_q;
  logic started_q;
  logic armed_q;
  logic withdraw_q;
  logic requeue_q;
  outcome_e outcome_q;
  attempt_result_t result_q;
  logic pp_valid_q;
  logic pp_current_q;
  logic pp_applied_q;

  // outgoing health events and log entry
  logic [HealthSlots-1:0] health_pending_q;
  health_event_t [HealthSlots-1:0] health_slot_q;
  logic event_valid_q;
  event_t event_q;

  logic offer_take;
  logic arm_take;
  logic end_take;
  logic withdraw_take;
  logic start_seen;

  ep_retry_decode u_decode (
      .command1_i     (offer_q.cfg.command1),
      .command2_i     (offer_q.cfg.command2),
      .rt_rt_i        (offer_q.cfg.rt_rt),
      .tag_words_i    (offer_q.cfg.tag_words),
      .xfer_o         (xfer),
      .broadcast_o    (broadcast),
      .words_o        (words),
      .moves_data_o   (moves_data),
      .receive_o      (receive),
      .rows_o         (rows),
      .command_error_o(command_error),
      .rt1_used_o     (rt1_used),
      .rt2_used_o     (rt2_used)
  );

  // rt 31 reads a zero pad bit
  function automatic logic demoted_for(input logic [NumBuses-1:0][NumRts-1:0] table_i,
                                       input logic bus, input rt_addr_t rt, input logic used);
    logic [RtSlots-1:0] row;
    row = RtSlots'(table_i[bus]);
    return used && row[rt];
  endfunction

  function automatic logic buffer_fits(input ram_addr_t buffer, input logic [4:0] rows_i);
    return (buffer >= DataFirstRow) && ({1'b0, buffer} + RowW'(rows_i) <= DataEndRow);
  endfunction

  // buffer and bus of the first attempt
  logic desc_error;
  logic swap_due;
  logic current_next;
  ram_addr_t buffer_first;
  logic [NumBuses-1:0] demoted_any;
  logic preferred_bus;
  logic bus_first;

  rt_addr_t rt1;
  rt_addr_t rt2;

  assign rt1 = offer_q.cfg.command1[$bits(command_t)-1-:$bits(rt_addr_t)];
  assign rt2 = offer_q.cfg.command2[$bits(command_t)-1-:$bits(rt_addr_t)];
  assign preferred_bus = offer_q.cfg.preferred_bus;
  assign desc_error = command_error_q || (moves_data_q && (!buffer_fits(
      offer_q.cfg.buffer0, rows_q
  ) || (offer_q.cfg.ping_pong && !buffer_fits(
      offer_q.cfg.buffer1, rows_q
  ))));
  assign swap_due = offer_q.cfg.ping_pong && moves_data_q && !receive_q &&
      (pp_state_i.swap_toggle != pp_applied_q);
  assign current_next = pp_current_q ^ swap_due;

  always_comb begin
    if (!offer_q.cfg.ping_pong || !moves_data_q) begin
      buffer_first = offer_q.cfg.buffer0;
    end else if (receive_q) begin
      buffer_first = pp_current_q ? offer_q.cfg.buffer0 : offer_q.cfg.buffer1;
    end else begin
      buffer_first = current_next ? offer_q.cfg.buffer1 : offer_q.cfg.buffer0;
    end
  end

  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_demoted
    assign demoted_any[bus] = demoted_for(
        demoted_i, bus, rt1, rt1_used_q
    ) || demoted_for(
        demoted_i, bus, rt2, rt2_used_q
    );
  end

  assign bus_first = (!offer_q.cfg.forced_bus && demoted_any[preferred_bus] &&
                      !demoted_any[!preferred_bus]) ? !preferred_bus : preferred_bus;

  // retry decision
  logic triggered;
  logic retry_due;
  logic bus_retry;
  logic fault;
  logic good;
  logic result_ready;

  always_comb begin
    unique case (result_q.outcome)
      OUT_NO_RESPONSE, OUT_TX_FAULT: triggered = offer_q.policy.triggers[TrigNoResponse];
      OUT_FORMAT: triggered = offer_q.policy.triggers[TrigFormat];
      OUT_MSG_ERROR: triggered = offer_q.policy.triggers[TrigMsgError];
      OUT_BUSY: triggered = offer_q.policy.triggers[TrigBusy];
      default: triggered = 1'b0;
    endcase
  end

  assign retry_due = triggered && (attempt_q < offer_q.policy.retries);
  assign bus_retry = offer_q.cfg.forced_bus ? preferred_bus :
      (offer_q.policy.alternate_first || (attempt_q != '0)) ? !bus_q : bus_q;
  assign fault = (result_q.outcome == OUT_NO_RESPONSE) || (result_q.outcome == OUT_TX_FAULT) ||
      (result_q.outcome == OUT_FORMAT);
  assign good = result_q.outcome == OUT_OK;
  // the result waits only while the previous attempt's health events or log entry are still
  // queued, which takes a health table or log stalled for a whole attempt
  assign result_ready = !(|health_pending_q) && !(retry_due && event_valid_q);

  // handshakes
  assign offer_ready_o = (state_q == S_IDLE) && !health_busy_i && !(|health_pending_q) &&
      !event_valid_q;
  assign offer_take = offer_valid_i && offer_ready_o;
  assign arm_valid_o = state_q == S_ARM;
  assign arm_take = arm_valid_o && arm_ready_i;
  assign end_valid_o = (state_q == S_END) && !event_valid_q;
  assign end_take = end_valid_o && end_ready_i;
  assign abort_o = (state_q == S_WAIT) && withdraw_q && !seq_started_i;
  assign start_seen = seq_started_i && ((state_q == S_WAIT) || (state_q == S_ABORT));
  assign started_o = start_seen && !started_q;
  assign withdrawn_o = state_q == S_WITHDRAWN;
  assign busy_o = state_q != S_IDLE;
  assign pp_index_o = offer_q.index;

  // a withdraw loses to a start in the same cycle and is void once the end is known
  always_comb begin
    withdraw_take = 1'b0;
    if (withdraw_i && (offer_q.kind == OFFER_RUN) && !started_q && !seq_started_i &&
        !withdraw_q) begin
      unique case (state_q)
        S_DECODE, S_CHECK, S_ARM, S_WAIT, S_RESULT: withdraw_take = 1'b1;
        default: withdraw_take = 1'b0;
      endcase
    end
  end

  // state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      S_IDLE: if (offer_take) state_d = S_DECODE;
      S_DECODE: state_d = (offer_q.kind == OFFER_RUN) ? S_CHECK : S_END;
      S_CHECK: begin
        if (withdraw_q) state_d = S_WITHDRAWN;
        else if (desc_error) state_d = S_END;
        else state_d = S_ARM;
      end
      S_ARM: if (arm_take) state_d = S_WAIT;
      S_WAIT: begin
        if (done_valid_i) state_d = S_RESULT;
        else if (abort_o) state_d = S_ABORT;
      end
      S_ABORT: begin
        if (seq_started_i) state_d = S_WAIT;
        else if (aborted_i) state_d = S_WITHDRAWN;
        else if (done_valid_i) state_d = S_RESULT;
      end
      S_RESULT: begin
        if (result_ready) begin
          if (withdraw_q) state_d = S_WITHDRAWN;
          else if (retry_due) state_d = S_ARM;
          else state_d = S_END;
        end
      end
      S_WITHDRAWN: state_d = requeue_q ? S_IDLE : S_END;
      S_END: if (end_take) state_d = S_IDLE;
      default: state_d = S_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // offer snapshot and decode stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= '0;
      xfer_q <= XFER_INVALID;
      broadcast_q <= 1'b0;
      words_q <= '0;
      moves_data_q <= 1'b0;
      receive_q <= 1'b0;
      rows_q <= '0;
      command_error_q <= 1'b0;
      rt1_used_q <= 1'b0;
      rt2_used_q <= 1'b0;
    end else begin
      if (offer_take) begin
        offer_q <= offer_i;
      end
      if (state_q == S_DECODE) begin
        xfer_q <= xfer;
        broadcast_q <= broadcast;
        words_q <= words;
        moves_data_q <= moves_data;
        receive_q <= receive;
        rows_q <= rows;
        command_error_q <= command_error;
        rt1_used_q <= rt1_used;
        rt2_used_q <= rt2_used;
      end
    end
  end

  // attempt and message state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_q <= 1'b0;
      last_bus_q <= 1'b0;
      buffer_q <= '0;
      attempt_q <= '0;
      starts_q <= '0;
      started_q <= 1'b0;
      armed_q <= 1'b0;
      withdraw_q <= 1'b0;
      requeue_q <= 1'b0;
      outcome_q <= OUT_OK;
      result_q <= '0;
      pp_valid_q <= 1'b0;
      pp_current_q <= 1'b0;
      pp_applied_q <= 1'b0;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (offer_take) begin
            last_bus_q <= offer_i.cfg.preferred_bus;
            attempt_q  <= '0;
            starts_q   <= '0;
            started_q  <= 1'b0;
            withdraw_q <= 1'b0;
            requeue_q  <= 1'b0;
            result_q   <= '0;
            pp_valid_q <= 1'b0;
          end
        end
        S_DECODE: begin
          pp_current_q <= pp_state_i.current_buffer;
          pp_applied_q <= pp_state_i.swap_applied;
          if (offer_q.kind == OFFER_SKIP) begin
            outcome_q <= OUT_SKIPPED;
          end else if (offer_q.kind == OFFER_FAIL) begin
            outcome_q <= offer_q.fail_outcome;
          end
        end
        S_CHECK: begin
          if (!withdraw_q && desc_error) begin
            outcome_q <= OUT_DESC_ERROR;
          end else if (!withdraw_q) begin
            bus_q <= bus_first;
            buffer_q <= buffer_first;
            pp_valid_q <= offer_q.cfg.ping_pong && moves_data_q;
            if (swap_due) begin
              pp_current_q <= current_next;
              pp_applied_q <= pp_state_i.swap_toggle;
            end
          end
        end
        S_RESULT: begin
          if (result_ready && !withdraw_q) begin
            if (retry_due) begin
              bus_q <= bus_retry;
              attempt_q <= attempt_q + 1'b1;
            end else begin
              outcome_q <= result_q.outcome;
              if (pp_valid_q && receive_q && good) begin
                pp_current_q <= !pp_current_q;
              end
            end
          end
        end
        S_WITHDRAWN: begin
          outcome_q <= OUT_SKIPPED;
        end
        default: ;
      endcase

      if (withdraw_take) begin
        withdraw_q <= 1'b1;
        requeue_q  <= withdraw_requeue_i;
      end

      if (arm_take) begin
        armed_q <= 1'b1;
      end else if ((done_valid_i || aborted_i) && armed_q) begin
        armed_q <= 1'b0;
      end

      if (start_seen) begin
        starts_q   <= starts_q + 1'b1;
        started_q  <= 1'b1;
        withdraw_q <= 1'b0;
      end

      if (done_valid_i && ((state_q == S_WAIT) || (state_q == S_ABORT))) begin
        result_q   <= done_i;
        last_bus_q <= bus_q;
      end
    end
  end

  // health events of the finished attempt, command2's terminal (the rt-rt transmitter) first
  health_event_t health_rt1;
  health_event_t health_rt2;
  logic health_rt1_due;
  logic health_rt2_due;

  assign health_rt1 = '{rt: rt1, bus: bus_q, good: good};
  assign health_rt2 = '{rt: rt2, bus: bus_q, good: good};
  assign health_rt1_due = rt1_used_q && (good || (fault && !(rt2_used_q && result_q.fault_second)));
  // a broadcast gives no health event, not even for the rt-rt transmitter
  assign health_rt2_due = rt2_used_q && !broadcast_q && (good || (fault && result_q.fault_second));

  // a good transfer is a completed attempt, so the per-terminal good flags are not needed
  logic unused_good_flags;
  assign unused_good_flags = result_q.first_good ^ result_q.second_good;

  assign health_valid_o = |health_pending_q;
  assign health_o = health_pending_q[0] ? health_slot_q[0] : health_slot_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      health_pending_q <= '0;
      health_slot_q <= '0;
    end else if ((state_q == S_RESULT) && result_ready) begin
      health_pending_q <= {health_rt1_due, health_rt2_due};
      health_slot_q <= {health_rt1, health_rt2};
    end else if (health_valid_o && health_ready_i) begin
      if (health_pending_q[0]) begin
        health_pending_q[0] <= 1'b0;
      end else begin
        health_pending_q[1] <= 1'b0;
      end
    end
  end

  // attempt failure log
  assign event_valid_o = event_valid_q;
  assign event_o = event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_q <= '0;
    end else if ((state_q == S_RESULT) && result_ready && !withdraw_q && retry_due) begin
      event_valid_q <= 1'b1;
      event_q <= '{
          code: EV_ATTEMPT_FAILED,
          index: offer_q.index,
          bus: bus_q,
          attempt: attempt_q,
          detail: 32'(result_q.outcome)
      };
    end else if (event_ready_i) begin
      event_valid_q <= 1'b0;
    end
  end

  // attempt to the sequencer
  always_comb begin
    arm_o = '0;
    arm_o.xfer = xfer_q;
    arm_o.broadcast = broadcast_q;
    arm_o.command1 = offer_q.cfg.command1;
    arm_o.command2 = offer_q.cfg.command2;
    arm_o.words = words_q;
    arm_o.buffer = buffer_q;
    arm_o.tag_words = offer_q.cfg.tag_words;
    arm_o.bus = bus_q;
    arm_o.index = offer_q.index;
    arm_o.attempt = attempt_q;
    arm_o.timing = offer_q.timing;
    arm_o.target = offer_q.target;
    if (attempt_q != '0) begin
      arm_o.target = '{asap: 1'b1, frame: '0, offset: '0};
    end
  end

  // end report
  always_comb begin
    end_o = '0;
    end_o.index = offer_q.index;
    end_o.outcome = outcome_q;
    end_o.aperiodic = offer_q.aperiodic;
    end_o.attempts = starts_q;
    end_o.bus = last_bus_q;
    end_o.status1 = result_q.status1;
    end_o.status2 = result_q.status2;
    end_o.response_time = result_q.response_time;
    end_o.log_success = offer_q.cfg.log_success;
    end_o.buffer_valid = pp_valid_q;
    end_o.current_buffer = pp_current_q;
    end_o.swap_applied = pp_applied_q;
  end

  // assertions
`ifndef SYNTHESIS
  logic end_owed_q;
  logic started_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_owed_q <= 1'b0;
      started_seen_q <= 1'b0;
    end else begin
      if (offer_take) begin
        end_owed_q <= 1'b1;
      end else if (end_take || (withdrawn_o && requeue_q)) begin
        end_owed_q <= 1'b0;
      end
      if (offer_take) begin
        started_seen_q <= 1'b0;
      end else if (started_o) begin
        started_seen_q <= 1'b1;
      end
    end
  end
`endif

  `EP_ASSERT(a_offer_hold, offer_valid_i && !offer_ready_o |=> offer_valid_i && $stable(offer_i))
  `EP_ASSERT(a_arm_hold, arm_valid_o && !arm_ready_i |=> arm_valid_o && $stable(arm_o))
  `EP_ASSERT(a_end_hold, end_valid_o && !end_ready_i |=> end_valid_o && $stable(end_o))
  `EP_ASSERT(a_health_hold, health_valid_o && !health_ready_i |=> health_valid_o && $stable
                            (health_o))
  `EP_ASSERT(a_event_hold, event_valid_o && !event_ready_i |=> event_valid_o && $stable(event_o))
  `EP_ASSERT(a_one_end_per_offer, offer_take |-> !end_owed_q)
  `EP_ASSERT(a_end_owed, end_take |-> end_owed_q)
  `EP_ASSERT(a_one_arm, arm_valid_o |-> !armed_q)
  `EP_ASSERT(a_attempt_bound, arm_valid_o |-> attempt_q <= offer_q.policy.retries)
  `EP_ASSERT(a_start_bound, starts_q <= 4'(offer_q.policy.retries) + 4'd1)
  `EP_ASSERT(a_done_armed,
             done_valid_i |-> armed_q && ((state_q == S_WAIT) || (state_q == S_ABORT)))
  `EP_ASSERT(a_started_armed,
             seq_started_i |-> armed_q && ((state_q == S_WAIT) || (state_q == S_ABORT)))
  `EP_ASSERT(a_aborted_expected, aborted_i |-> state_q == S_ABORT)
  `EP_ASSERT(a_started_once, started_o |-> !started_seen_q)
  `EP_ASSERT(a_withdrawn_unstarted, withdrawn_o |-> !started_q && !started_o)
  `EP_ASSERT(a_abort_unstarted, abort_o |-> armed_q && !started_q)
  `EP_ASSERT(a_no_health_broadcast, health_valid_o |-> health_o.rt != rt_addr_t'(BroadcastRt))
  `EP_ASSERT_KNOWN(a_offer_ready_known, offer_ready_o)
  `EP_ASSERT_KNOWN(a_arm_known, arm_valid_o)
  `EP_ASSERT_KNOWN(a_end_known, end_valid_o)
  `EP_ASSERT_KNOWN(a_health_known, health_valid_o)
  `EP_ASSERT_KNOWN(a_event_known, event_valid_o)
  `EP_ASSERT_KNOWN(a_abort_known, abort_o)
  `EP_ASSERT_KNOWN(a_started_known, started_o)
  `EP_COVER(c_retry, (state_q == S_RESULT) && result_ready && retry_due)
  `EP_COVER(c_bus_switch, arm_take && (attempt_q != '0) && (bus_q != last_bus_q))
  `EP_COVER(c_abort, abort_o)
  `EP_COVER(c_abort_lost, (state_q == S_ABORT) && seq_started_i)
  `EP_COVER(c_requeue, withdrawn_o && requeue_q)
  `EP_COVER(c_desc_error, (state_q == S_CHECK) && desc_error)
  `EP_COVER(c_demoted_first, (state_q == S_CHECK) && (bus_first != preferred_bus))
  `EP_COVER(c_result_stall, (state_q == S_RESULT) && !result_ready)

endmodule
