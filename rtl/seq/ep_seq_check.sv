`include "ep_assert.svh"

module ep_seq_check
  import ep_common_pkg::*;
  import ep_pkg::*;
  import ep_seq_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  receive_plan_t                   plan_i,
    input  logic            [RespTimeW-1:0] resp_min_i,
    input  logic            [RespTimeW-1:0] resp_max_i,
    input  logic                            load_i,
    input  logic                            clear_i,
    input  logic                            begin_i,
    input  logic                            decide_i,
    input  window_time_t                    ref_i,
    output logic                            start_ref_o,
    output window_time_t                    ref_o,
    input  logic                            resp_start_i,
    input  window_time_t                    resp_tag_i,
    input  logic                            word_valid_i,
    input  rx_word_t                        word_i,
    input  logic                            resp_end_i,
    output logic                            waiting_o,
    output logic                            unexpected_o,
    output logic                            store_valid_o,
    output store_word_t                     store_o,
    output logic                            finish_o,
    output attempt_result_t                 result_o
);

  localparam logic [WordCountW-1:0] MaxCount = '1;

  check_phase_e phase_q;
  check_phase_e phase_d;
  window_kind_e kind_q;
  window_kind_e kind_d;
  logic second_q;
  logic second_d;
  rt_addr_t expect_rt_q;
  rt_addr_t expect_rt_d;
  logic [WordCountW-1:0] expect_words_q;
  logic [WordCountW-1:0] expect_words_d;
  logic [WordCountW-1:0] count_q;
  logic [WordCountW-1:0] count_d;
  outcome_e verdict_q;
  outcome_e verdict_d;
  logic failed_q;
  logic failed_d;
  logic status_only_q;
  logic status_only_d;
  outcome_e saved_q;
  outcome_e saved_d;
  logic unheard_q;
  logic unheard_d;
  logic [RespTimeW:0] resp_time_q;
  logic [RespTimeW:0] resp_time_d;
  window_time_t next_ref_q;
  window_time_t next_ref_d;
  logic finish_q;
  logic finish_d;
  attempt_result_t result_q;
  attempt_result_t result_d;

  window_time_t since_ref;
  logic [RespTimeW-1:0] resp_time;
  logic timed_start;
  status_t status;
  logic first_word;
  logic word_bad;
  logic status_ok;
  logic data_ok;
  logic [WordCountW-1:0] data_index;
  logic resp_time_bad;
  logic data_wanted;
  logic count_short;
  outcome_e end_outcome;

  assign since_ref = resp_tag_i - ref_i;
  assign resp_time = since_ref[RespTimeW-1:0];

  // the first window's time is kept, silent or not
  assign timed_start = resp_start_i && (kind_q != WIN_ABSORB) && !second_q;

  assign status = status_t'(word_i.data);

  // other status bits are only reported
  logic unused;
  assign unused = ^{status.instrumentation, status.service_request, status.reserved,
                    status.broadcast_received, status.subsystem_flag, status.dynamic_bus_control,
                    status.terminal_flag};
  assign first_word = (count_q == '0);
  assign word_bad = word_i.err_manchester || word_i.err_parity || word_i.err_bit_count;
  assign status_ok = !word_bad && (word_i.sync == SYNC_CMD);
  assign data_ok = !word_bad && (word_i.sync == SYNC_DATA) && word_i.contiguous;
  assign data_index = count_q - WordCountW'(1);
  assign resp_time_bad = resp_time_q[RespTimeW] || (resp_time_q[RespTimeW-1:0] < resp_min_i) ||
      (resp_time_q[RespTimeW-1:0] > resp_max_i);
  assign count_short = (count_q != expect_words_q + WordCountW'(1));

  // a status from the receiving rt while the transmitting rt is awaited
  assign unexpected_o = (phase_q == CHECK_RECEIVE) && word_valid_i && (kind_q == WIN_EXPECT) &&
      !failed_q && first_word && plan_i.rt_rt && !second_q && status_ok &&
      (status.rt == plan_i.rt1) && (status.rt != expect_rt_q);

  // data words of the first window go to the buffer
  assign data_wanted = (phase_q == CHECK_RECEIVE) && word_valid_i && (kind_q == WIN_EXPECT) &&
      !second_q && !first_word && !failed_q && !status_only_q && (data_index < expect_words_q);
  assign store_valid_o = data_wanted && data_ok;
  assign store_o = '{index: data_index[4:0], tag: word_i.tag[15:0], data: word_i.data};

  always_comb begin
    end_outcome = verdict_q;
    if ((kind_q == WIN_EXPECT) && !failed_q && !status_only_q && count_short) begin
      end_outcome = OUT_FORMAT;
    end
  end

  always_comb begin
    phase_d = phase_q;
    kind_d = kind_q;
    second_d = second_q;
    expect_rt_d = expect_rt_q;
    expect_words_d = expect_words_q;
    count_d = count_q;
    verdict_d = verdict_q;
    failed_d = failed_q;
    status_only_d = status_only_q;
    saved_d = saved_q;
    unheard_d = unheard_q;
    resp_time_d = resp_time_q;
    next_ref_d = next_ref_q;
    result_d = result_q;
    finish_d = 1'b0;
    start_ref_o = 1'b0;

    unique case (phase_q)
      CHECK_WAIT: begin
        if (resp_start_i) begin
          phase_d = CHECK_RECEIVE;
          count_d = '0;
          failed_d = (kind_q == WIN_SILENT);
          verdict_d = (kind_q == WIN_SILENT) ? OUT_FORMAT : OUT_OK;
          status_only_d = 1'b0;
          unheard_d = 1'b0;
          resp_time_d = {|since_ref[WindowW-1:RespTimeW], resp_time};
          if (timed_start) begin
            result_d.response_time = resp_time;
          end
        end else if (decide_i) begin
          phase_d  = CHECK_IDLE;
          finish_d = 1'b1;
          unique case (kind_q)
            WIN_EXPECT: result_d.outcome = OUT_NO_RESPONSE;
            WIN_SILENT: result_d.outcome = OUT_OK;
            default: result_d.outcome = saved_q;
          endcase
        end
      end

      CHECK_RECEIVE: begin
        if (word_valid_i) begin
          count_d = (count_q == MaxCount) ? count_q : count_q + WordCountW'(1);
          next_ref_d = word_i.tag[WindowW-1:0] + WindowW'(SyncToParityClks);

          if ((kind_q == WIN_EXPECT) && !failed_q) begin
            if (first_word) begin
              if (status_ok && (status.rt == expect_rt_q)) begin
                if (plan_i.rt_rt && !second_q) begin
                  result_d.status2 = word_i.data;
                end else begin
                  result_d.status1 = word_i.data;
                end
                if (status.message_error && !plan_i.status_exempt) begin
                  verdict_d = OUT_MSG_ERROR;
                  status_only_d = 1'b1;
                end else if (status.busy && !plan_i.status_exempt) begin
                  verdict_d = OUT_BUSY;
                  status_only_d = 1'b1;
                end else if (resp_time_bad) begin
                  verdict_d = OUT_FORMAT;
                  failed_d  = 1'b1;
                end
              end else if (unexpected_o) begin
                result_d.status1 = word_i.data;
                verdict_d = OUT_NO_RESPONSE;
                failed_d = 1'b1;
                unheard_d = 1'b1;
              end else begin
                verdict_d = OUT_FORMAT;
                failed_d  = 1'b1;
              end
            end else if (!data_wanted || !data_ok) begin
              verdict_d = OUT_FORMAT;
              failed_d  = 1'b1;
            end
          end

          // the receiving rt may still answer after a failed first window
          if ((kind_q == WIN_ABSORB) && first_word && status_ok && (status.rt == plan_i.rt1)) begin
            result_d.status1 = word_i.data;
          end
        end
        if (resp_end_i) begin
          phase_d = CHECK_END;
        end
      end

      CHECK_END: begin
        if (kind_q == WIN_ABSORB) begin
          phase_d = CHECK_IDLE;
          finish_d = 1'b1;
          result_d.outcome = saved_q;
        end else if (plan_i.rt_rt && !second_q && !unheard_q) begin
          // nothing is awaited from the receiving rt once its status came early
          phase_d = CHECK_WAIT;
          start_ref_o = 1'b1;
          if (end_outcome == OUT_OK) begin
            kind_d = plan_i.broadcast ? WIN_SILENT : WIN_EXPECT;
            second_d = 1'b1;
            expect_rt_d = plan_i.rt1;
            expect_words_d = '0;
          end else begin
            kind_d  = WIN_ABSORB;
            saved_d = end_outcome;
          end
        end else begin
          phase_d = CHECK_IDLE;
          finish_d = 1'b1;
          result_d.outcome = end_outcome;
        end
      end

      default: begin
      end
    endcase

    // health attribution of the outcome
    if (finish_d) begin
      result_d.first_good   = (result_d.outcome == OUT_OK);
      result_d.second_good  = plan_i.rt_rt && ((result_d.outcome == OUT_OK) || second_q);
      result_d.fault_second = plan_i.rt_rt && (result_d.outcome != OUT_OK) && !second_q;
    end

    if (begin_i) begin
      phase_d = CHECK_WAIT;
      kind_d = (plan_i.broadcast && !plan_i.rt_rt) ? WIN_SILENT : WIN_EXPECT;
      second_d = 1'b0;
      expect_rt_d = plan_i.rt_rt ? plan_i.rt2 : plan_i.rt1;
      expect_words_d = plan_i.receive_words;
    end

    if (clear_i) begin
      phase_d  = CHECK_IDLE;
      finish_d = 1'b0;
    end

    if (load_i) begin
      phase_d  = CHECK_IDLE;
      result_d = '{outcome: OUT_OK, default: '0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= CHECK_IDLE;
      kind_q <= WIN_EXPECT;
      second_q <= 1'b0;
      expect_rt_q <= '0;
      expect_words_q <= '0;
      count_q <= '0;
      verdict_q <= OUT_OK;
      failed_q <= 1'b0;
      status_only_q <= 1'b0;
      saved_q <= OUT_OK;
      unheard_q <= 1'b0;
      resp_time_q <= '0;
      next_ref_q <= '0;
      finish_q <= 1'b0;
      result_q <= '{outcome: OUT_OK, default: '0};
    end else begin
      phase_q <= phase_d;
      kind_q <= kind_d;
      second_q <= second_d;
      expect_rt_q <= expect_rt_d;
      expect_words_q <= expect_words_d;
      count_q <= count_d;
      verdict_q <= verdict_d;
      failed_q <= failed_d;
      status_only_q <= status_only_d;
      saved_q <= saved_d;
      unheard_q <= unheard_d;
      resp_time_q <= resp_time_d;
      next_ref_q <= next_ref_d;
      finish_q <= finish_d;
      result_q <= result_d;
    end
  end

  assign ref_o = next_ref_q;
  assign waiting_o = (phase_q == CHECK_WAIT);
  assign finish_o = finish_q;
  assign result_o = result_q;

`ifndef SYNTHESIS
  `EP_ASSERT(StartWhileWaiting_A, resp_start_i |-> phase_q == CHECK_WAIT)
  `EP_ASSERT(WordInResponse_A, word_valid_i |-> phase_q == CHECK_RECEIVE || clear_i)
  `EP_ASSERT(BeginIdle_A, begin_i |-> phase_q == CHECK_IDLE)
  `EP_ASSERT(StoreInBuffer_A, store_valid_o |-> data_index < plan_i.receive_words)
  `EP_ASSERT(FirstWindowTime_A, timed_start |=> result_q.response_time == $past(resp_time))
  `EP_ASSERT_KNOWN(FinishKnown_A, finish_o)
  `EP_COVER(SilentWindowWord_C, resp_start_i && (kind_q == WIN_SILENT))
  `EP_COVER(SilentWindowTime_C, resp_start_i && (kind_q == WIN_SILENT) && !second_q)
  `EP_COVER(AbsorbWindow_C, start_ref_o && (kind_d == WIN_ABSORB))
  `EP_COVER(StatusOnlyReply_C, word_valid_i && status_only_d && !status_only_q)
  `EP_COVER(Unexpected_C, unexpected_o)
`endif

endmodule
