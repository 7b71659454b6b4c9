`include "ep_assert.svh"

module ep_seq_trail
  import ep_common_pkg::*;
  import ep_pkg::*;
  import ep_seq_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  window_time_t                 now_i,
    input  logic                         started_i,
    input  logic                         bus_i,
    input  receive_plan_t                plan_i,
    input  logic          [TimeoutW-1:0] timeout_i,
    input  logic          [    GapW-1:0] gap_i,
    input  logic                         first_open_i,
    input  logic                         later_open_i,
    input  logic          [NumBuses-1:0] accept_i,
    input  logic          [NumBuses-1:0] new_response_i,
    input  logic          [NumBuses-1:0] word_valid_i,
    input  rx_word_t      [NumBuses-1:0] word_i,
    input  logic          [NumBuses-1:0] response_end_i,
    output logic                         hold_o,
    output logic                         deadline_o
);

  logic first_window_q;
  logic [NumBuses-1:0] hold;
  logic [NumBuses-1:0] fire;

  // P2 + TIMEOUT, less the tag of the last word heard
  window_time_t reach;

  assign reach = WindowW'(timeout_i) + WindowW'(SyncToParityClks);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_window_q <= 1'b0;
    end else if (first_open_i || later_open_i) begin
      first_window_q <= first_open_i;
    end
  end

  // each bus keeps the rt-rt attempt started on it until the second start
  // after it, because a late transmitting rt can answer while the next attempt
  // runs on the other bus
  for (genvar bus = 0; bus < NumBuses; bus++) begin : g_bus
    logic latest_q;
    logic rt_rt_q;
    rt_addr_t sender_q;
    window_time_t reach_q;
    trail_state_e state_q;
    trail_state_e state_d;
    logic screen_q;
    logic screen_d;
    window_time_t deadline_q;
    window_time_t deadline_d;
    logic fire_q;
    logic fire_d;
    logic late_q;
    logic late_d;
    logic late_gap_q;
    logic late_gap_d;
    logic gap_hold_q;
    logic gap_hold_d;

    logic claim;
    logic begin_response;
    logic take_word;
    logic end_response;
    status_t status;
    logic from_sender;
    logic sender_word;
    window_time_t remaining;
    logic due;
    window_time_t age;
    logic late_fire;

    assign claim = started_i && (bus_i == 1'(bus));
    assign begin_response = rt_rt_q && new_response_i[bus];
    assign take_word = rt_rt_q && word_valid_i[bus];
    assign end_response = rt_rt_q && response_end_i[bus];
    assign status = status_t'(word_i[bus].data);
    assign from_sender = !word_i[bus].err_manchester && !word_i[bus].err_parity &&
        !word_i[bus].err_bit_count && (word_i[bus].sync == SYNC_CMD) && (status.rt == sender_q);
    assign sender_word = take_word && ((screen_q && from_sender) || (state_q == TRAIL_SENDER));

    // D is compared a cycle ahead, as in the attempt's own windows
    assign remaining = deadline_q - now_i;
    assign due = (state_q == TRAIL_WINDOW) && !fire_q &&
        (remaining[WindowW-1] || (remaining <= WindowW'(1)));
    assign age = now_i - deadline_q;
    assign late_fire = fire_q && late_q && (state_q == TRAIL_WINDOW) && !begin_response;

    // a response taken by an attempt's first window is the checker's own
    always_comb begin
      screen_d = screen_q;
      if (take_word) begin
        screen_d = 1'b0;
      end
      if (begin_response) begin
        screen_d = !(accept_i[bus] && first_window_q);
      end
      if (claim) begin
        screen_d = 1'b0;
      end
    end

    always_comb begin
      state_d = state_q;
      deadline_d = deadline_q;
      fire_d = due && !begin_response;

      unique case (state_q)
        TRAIL_SENDER: begin
          if (end_response) begin
            state_d = TRAIL_WINDOW;
          end
        end

        TRAIL_WINDOW: begin
          if (begin_response) begin
            state_d = TRAIL_HEARD;
          end else if (fire_q) begin
            state_d = TRAIL_IDLE;
          end
        end

        TRAIL_HEARD: begin
          if (end_response) begin
            state_d = TRAIL_IDLE;
          end
        end

        default: begin
        end
      endcase

      // D moves with every word of the transmitting rt's response, and the
      // last word comes in the cycle the response ends
      if (sender_word) begin
        state_d = end_response ? TRAIL_WINDOW : TRAIL_SENDER;
        deadline_d = word_i[bus].tag[WindowW-1:0] + reach_q;
      end

      if (claim) begin
        state_d = TRAIL_IDLE;
        fire_d  = 1'b0;
      end
      late_d = fire_d && (remaining != WindowW'(1));
    end

    // a D already past when the window opens is kept from the gap timers,
    // which would count from this cycle, and its gap is held here from D
    // itself until a start or until every gap has run out
    always_comb begin
      late_gap_d = late_gap_q;
      if (late_fire) begin
        late_gap_d = 1'b1;
      end
      if (age[WindowW-1:GapW] != '0) begin
        late_gap_d = 1'b0;
      end
      if (sender_word || started_i) begin
        late_gap_d = 1'b0;
      end
    end

    // held through the cycle D + GAP - 2, decided a cycle ahead
    assign gap_hold_d = late_gap_d && (({1'b0, age} + (WindowW + 1)'(2)) < (WindowW + 1)'(gap_i));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        latest_q <= 1'b0;
        rt_rt_q <= 1'b0;
        sender_q <= '0;
        reach_q <= '0;
        state_q <= TRAIL_IDLE;
        screen_q <= 1'b0;
        deadline_q <= '0;
        fire_q <= 1'b0;
        late_q <= 1'b0;
        late_gap_q <= 1'b0;
        gap_hold_q <= 1'b0;
      end else begin
        if (claim) begin
          rt_rt_q  <= plan_i.rt_rt;
          sender_q <= plan_i.rt2;
          reach_q  <= reach;
        end else if (started_i && !latest_q) begin
          rt_rt_q <= 1'b0;
        end
        if (started_i) begin
          latest_q <= claim;
        end
        state_q <= state_d;
        screen_q <= screen_d;
        deadline_q <= deadline_d;
        fire_q <= fire_d;
        late_q <= late_d;
        late_gap_q <= late_gap_d;
        gap_hold_q <= gap_hold_d;
      end
    end

    assign hold[bus] = (state_q != TRAIL_IDLE) || gap_hold_q;
    assign fire[bus] = fire_q && !late_q && (state_q == TRAIL_WINDOW);

    // only the rt address of a status is looked at here
    logic unused;
    assign unused = ^{status.message_error, status.instrumentation, status.service_request,
                      status.reserved, status.broadcast_received, status.busy,
                      status.subsystem_flag, status.dynamic_bus_control, status.terminal_flag,
                      word_i[bus].contiguous, word_i[bus].tag[TimeW-1:WindowW]};

`ifndef SYNTHESIS
    `EP_ASSERT(HoldOnlyRtRt_A, hold[bus] |-> rt_rt_q)
    `EP_ASSERT(DeadlineOnce_A, fire[bus] |=> !fire[bus])
    `EP_ASSERT(DeadlineAtD_A, fire[bus] |-> (now_i == deadline_q))
    `EP_ASSERT(LateAfterD_A, fire_q && late_q |-> (now_i != deadline_q) && !age[WindowW-1])
    `EP_ASSERT(LateGapKept_A, started_i && late_gap_q |-> (age >= WindowW'(gap_i)))
    `EP_ASSERT(LateGapHeld_A, gap_hold_q |-> late_gap_q)
    `EP_COVER(SenderHeard_C, take_word && screen_q && from_sender)
    `EP_COVER(SenderStatusOnly_C, take_word && screen_q && from_sender && end_response)
    `EP_COVER(ReceiverHeard_C, (state_q == TRAIL_WINDOW) && begin_response)
    `EP_COVER(ReceiverSilent_C, fire[bus])
    `EP_COVER(ReceiverSilentLate_C, late_fire)
    `EP_COVER(LateGapHolds_C, gap_hold_q && (state_q == TRAIL_IDLE))
    `EP_COVER(SenderOnOtherBus_C, sender_word && (state_q != TRAIL_SENDER) && (bus_i != 1'(bus)))
`endif
  end

  assign hold_o = |hold;
  assign deadline_o = |fire;

  // the rest of the plan is the checker's
  logic unused;
  assign unused = ^{plan_i.broadcast, plan_i.receive_words, plan_i.status_exempt, plan_i.rt1};

`ifndef SYNTHESIS
  `EP_ASSERT(NoStartWhileHeld_A, started_i |-> !$past(hold_o))
  `EP_ASSERT(OneOpen_A, !(first_open_i && later_open_i))
  `EP_ASSERT_KNOWN(HoldKnown_A, {hold_o, deadline_o})
`endif

endmodule
