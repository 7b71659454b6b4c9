`include "ep_assert.svh"

module ep_mnch_enc
  import ep_common_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     out_rst_ni,
    input  frame_t                   frame_i,
    input  logic     [     GapW-1:0] gap_i,
    input  logic     [FailsafeW-1:0] failsafe_i,
    input  logic                     word_valid_i,
    input  tx_word_t                 word_i,
    input  logic                     word_first_i,
    input  target_t                  target_i,
    output logic                     word_ready_o,
    input  logic                     abort_i,
    input  logic                     stop_i,
    input  logic                     hold_i,
    input  logic                     gap_restart_i,
    input  logic                     gap_restart_rx_i,
    output logic                     gap_expired_o,
    output logic     [     GapW-1:0] gap_left_o,
    output logic                     started_o,
    output logic                     mid_parity_o,
    output logic                     active_o,
    output logic                     end_o,
    output logic                     failsafe_trip_o,
    output logic                     tx_p_o,
    output logic                     tx_n_o,
    output logic                     tx_inh_o
);

  localparam int unsigned HalvesPerWord = 2 * WordBits;
  localparam int unsigned DataBits = 16;
  localparam int unsigned WordClockW = $clog2(WordClks);
  localparam int unsigned HalfClockW = $clog2(HalfBitClks);
  localparam logic [WordClockW-1:0] LastWordClock = WordClockW'(WordClks - 1);
  localparam logic [WordClockW-1:0] MidParityClock = WordClockW'(MidParityClks);
  localparam logic [GapW-1:0] RxEndAge = GapW'(DecEndDelay);

  localparam int unsigned SyncHalves = 6;
  localparam logic [SyncHalves-1:0] CmdSyncHalves = 6'b111000;
  localparam logic [SyncHalves-1:0] DataSyncHalves = 6'b000111;

  typedef logic [HalvesPerWord-1:0] halves_t;

  // line levels of one word, first half-bit in the top bit
  function automatic halves_t manchester(tx_word_t word);
    halves_t halves;
    logic parity;
    parity = ~^word.data;
    halves[HalvesPerWord-1-:SyncHalves] = (word.sync == SYNC_CMD) ? CmdSyncHalves : DataSyncHalves;
    for (int bit_index = 0; bit_index < DataBits; bit_index++) begin
      halves[2*bit_index+3-:2] = word.data[bit_index] ? 2'b10 : 2'b01;
    end
    halves[1:0] = parity ? 2'b10 : 2'b01;
    return halves;
  endfunction

  // word buffer and the start conditions taken with a first word
  logic buffer_valid_q;
  logic buffer_valid_d;
  logic buffer_first_q;
  logic buffer_first_d;
  tx_word_t buffer_word_q;
  tx_word_t buffer_word_d;
  logic target_asap_q;
  logic target_asap_d;
  logic [FrameSeqW-1:0] target_frame_q;
  logic [FrameSeqW-1:0] target_frame_d;
  logic target_zero_q;
  logic target_zero_d;
  offset_t target_before_q;
  offset_t target_before_d;
  logic [GapW-1:0] gap_q;
  logic [GapW-1:0] gap_d;
  logic [FailsafeW-1:0] failsafe_q;
  logic [FailsafeW-1:0] failsafe_d;
  logic inhibit_q;
  logic inhibit_d;
  logic word_ready_q;
  logic word_ready_d;

  // transmission
  logic sending_q;
  logic sending_d;
  halves_t halves_q;
  halves_t halves_d;
  logic [WordClockW-1:0] word_clock_q;
  logic [WordClockW-1:0] word_clock_d;
  logic [FailsafeW-1:0] active_clocks_q;
  logic [FailsafeW-1:0] active_clocks_d;
  logic [FailsafeW-1:0] failsafe_last_q;
  logic [FailsafeW-1:0] failsafe_last_d;

  // gap timer
  logic [GapW-1:0] since_q;
  logic [GapW-1:0] since_now;
  logic [GapW-1:0] since_d;
  logic [GapW-1:0] gap_value;
  logic [GapW:0] gap_difference;

  // pulses and pins
  logic started_q;
  logic end_q;
  logic trip_q;
  logic tx_p_q;
  logic tx_n_q;
  logic tx_inh_q;

  logic accept;
  logic pending;
  logic reached;
  logic start;
  logic word_end;
  logic half_end;
  logic trip;
  logic bypass;
  logic chain;
  logic [FrameSeqW-1:0] next_frame;
  logic reached_in_frame;
  tx_word_t next_word;

  assign accept = word_valid_i && word_ready_q;
  assign pending = buffer_valid_q && buffer_first_q;

  // target reached by the frame time of the next cycle
  assign next_frame = frame_i.frame + FrameSeqW'(1);
  assign reached_in_frame = (frame_i.frame == target_frame_q) &&
      (target_zero_q || (frame_i.now >= target_before_q));

  // a previous-frame start that lands on T0 itself meets the tick's withdrawal in
  // one cycle, and the start wins
  always_comb begin
    if (target_asap_q) begin
      reached = 1'b1;
    end else if (frame_i.tick) begin
      reached = (target_zero_q && (next_frame == target_frame_q)) || reached_in_frame;
    end else begin
      reached = reached_in_frame;
    end
  end

  // gap timer
  // the receive end marks a reference cycle DecEndDelay clocks back, and the
  // most recent reference wins
  always_comb begin
    since_now = since_q;
    if (gap_restart_rx_i && (since_q > RxEndAge)) begin
      since_now = RxEndAge;
    end
    if (gap_restart_i) begin
      since_now = '0;
    end
  end

  assign since_d = (since_now == '1) ? since_now : since_now + GapW'(1);
  assign gap_value = pending ? gap_q : gap_i;
  assign gap_difference = {1'b0, gap_value} - {1'b0, since_now} - (GapW + 1)'(1);
  assign gap_left_o = gap_difference[GapW] ? '0 : gap_difference[GapW-1:0];
  assign gap_expired_o = (gap_left_o == '0);

  // start decision, one cycle ahead of the pins
  assign start = pending && !sending_q && reached && gap_expired_o && !hold_i && !stop_i;

  // word sequencing
  assign word_end = (word_clock_q == LastWordClock);
  assign half_end = (word_clock_q[HalfClockW-1:0] == '1);
  assign trip = sending_q && (active_clocks_q == failsafe_last_q) && !stop_i;
  assign bypass = sending_q && word_end && accept && !word_first_i && !inhibit_q;
  assign chain = sending_q && word_end && !trip && ((buffer_valid_q && !buffer_first_q) || bypass);
  assign next_word = buffer_valid_q ? buffer_word_q : word_i;

  always_comb begin
    sending_d = sending_q;
    halves_d = halves_q;
    word_clock_d = word_clock_q;
    active_clocks_d = active_clocks_q;
    failsafe_last_d = failsafe_last_q;

    if (start) begin
      sending_d = 1'b1;
      halves_d = manchester(buffer_word_q);
      word_clock_d = '0;
      active_clocks_d = '0;
      failsafe_last_d = failsafe_q;
    end else if (sending_q) begin
      active_clocks_d = active_clocks_q + FailsafeW'(1);
      if (trip) begin
        sending_d = 1'b0;
      end else if (chain) begin
        halves_d = manchester(next_word);
        word_clock_d = '0;
      end else if (word_end) begin
        sending_d = 1'b0;
      end else begin
        word_clock_d = word_clock_q + WordClockW'(1);
        if (half_end) begin
          halves_d = halves_q << 1;
        end
      end
    end

    // a stop cuts the transmission at the next edge
    if (stop_i) begin
      sending_d = 1'b0;
    end
  end

  // word buffer
  always_comb begin
    buffer_valid_d = buffer_valid_q;
    buffer_first_d = buffer_first_q;
    buffer_word_d = buffer_word_q;
    target_asap_d = target_asap_q;
    target_frame_d = target_frame_q;
    target_zero_d = target_zero_q;
    target_before_d = target_before_q;
    gap_d = gap_q;
    failsafe_d = failsafe_q;
    inhibit_d = inhibit_q;

    if (start || (chain && buffer_valid_q)) begin
      buffer_valid_d = 1'b0;
    end
    if (abort_i && pending && !start) begin
      buffer_valid_d = 1'b0;
    end

    // take a word; one that comes after its transmission ended is dropped
    if (accept && word_first_i) begin
      buffer_valid_d = 1'b1;
      buffer_first_d = 1'b1;
      buffer_word_d = word_i;
      target_asap_d = target_i.asap;
      target_frame_d = target_i.frame;
      target_zero_d = (target_i.offset == '0);
      target_before_d = target_i.offset - OffsetW'(1);
      gap_d = gap_i;
      failsafe_d = (failsafe_i == '0) ? '0 : failsafe_i - FailsafeW'(1);
      inhibit_d = 1'b0;
    end else if (accept && sending_q && !bypass && !inhibit_q) begin
      buffer_valid_d = 1'b1;
      buffer_first_d = 1'b0;
      buffer_word_d  = word_i;
    end

    // a fail-safe trip or a stop drops every word until the next first word
    if (trip || stop_i) begin
      buffer_valid_d = 1'b0;
      inhibit_d = 1'b1;
    end
  end

  assign word_ready_d = inhibit_d || !buffer_valid_d;

  // state flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= 1'b0;
      buffer_first_q <= 1'b0;
      buffer_word_q <= '0;
      target_asap_q <= 1'b0;
      target_frame_q <= '0;
      target_zero_q <= 1'b0;
      target_before_q <= '0;
      gap_q <= '0;
      failsafe_q <= '0;
      inhibit_q <= 1'b0;
      word_ready_q <= 1'b0;
      sending_q <= 1'b0;
      halves_q <= '0;
      word_clock_q <= '0;
      active_clocks_q <= '0;
      failsafe_last_q <= '0;
      since_q <= '1;
      started_q <= 1'b0;
      end_q <= 1'b0;
      trip_q <= 1'b0;
    end else begin
      buffer_valid_q <= buffer_valid_d;
      buffer_first_q <= buffer_first_d;
      buffer_word_q <= buffer_word_d;
      target_asap_q <= target_asap_d;
      target_frame_q <= target_frame_d;
      target_zero_q <= target_zero_d;
      target_before_q <= target_before_d;
      gap_q <= gap_d;
      failsafe_q <= failsafe_d;
      inhibit_q <= inhibit_d;
      word_ready_q <= word_ready_d;
      sending_q <= sending_d;
      halves_q <= halves_d;
      word_clock_q <= word_clock_d;
      active_clocks_q <= active_clocks_d;
      failsafe_last_q <= failsafe_last_d;
      since_q <= since_d;
      started_q <= start;
      end_q <= sending_q && word_end && !trip && !chain && !stop_i;
      trip_q <= trip;
    end
  end

  // the pins go idle on the raw reset, without waiting for the synchronizer
  always_ff @(posedge clk_i or negedge out_rst_ni) begin
    if (!out_rst_ni) begin
      tx_p_q   <= 1'b0;
      tx_n_q   <= 1'b0;
      tx_inh_q <= 1'b1;
    end else begin
      tx_p_q   <= sending_d && halves_d[HalvesPerWord-1];
      tx_n_q   <= sending_d && !halves_d[HalvesPerWord-1];
      tx_inh_q <= !sending_d;
    end
  end

  // outputs
  assign word_ready_o = word_ready_q;
  assign started_o = started_q;
  assign mid_parity_o = sending_q && (word_clock_q == MidParityClock);
  assign active_o = !tx_inh_q;
  assign end_o = end_q;
  assign failsafe_trip_o = trip_q;
  assign tx_p_o = tx_p_q;
  assign tx_n_o = tx_n_q;
  assign tx_inh_o = tx_inh_q;

  // the frame state is not used here
  logic unused;
  assign unused = frame_i.running;

  // checks
`ifndef SYNTHESIS
  // checks wait for a known reset, because the synchronized reset is unknown
  // until the clock has sampled rst_ni twice after power-up
  logic checked;
  logic pins_checked;
  logic out_checked;
  assign checked = (rst_ni === 1'b1);
  assign out_checked = (out_rst_ni === 1'b1);
  assign pins_checked = checked && out_checked;

  // length of the pin level run that ended in the previous cycle
  logic [7:0] run_clocks_q;
  logic run_level_q;
  logic run_active_q;
  logic tripped_q;
  logic cut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_clocks_q <= '0;
      run_level_q <= 1'b0;
      run_active_q <= 1'b0;
      tripped_q <= 1'b0;
      cut_q <= 1'b0;
    end else begin
      run_level_q <= tx_p_o;
      run_active_q <= !tx_inh_o;
      cut_q <= stop_i && sending_q;
      if ((tx_p_o != run_level_q) || (!tx_inh_o != run_active_q)) begin
        run_clocks_q <= 8'd1;
      end else if (run_clocks_q != '1) begin
        run_clocks_q <= run_clocks_q + 8'd1;
      end
      if (started_o) begin
        tripped_q <= 1'b0;
      end else if (failsafe_trip_o) begin
        tripped_q <= 1'b1;
      end
    end
  end

  // a level lasts one to four half-bits, four where a sync meets a bit
  `EP_ASSERT(
      HalfBitRun_A,
      !tx_inh_o && run_active_q && (tx_p_o != run_level_q) |-> (run_clocks_q[HalfClockW-1:0] == '0) && (run_clocks_q != '0) && (run_clocks_q <= 8'(4 * HalfBitClks)),
      clk_i, pins_checked)
  `EP_ASSERT(
      LastHalfBit_A,
      tx_inh_o && run_active_q && !failsafe_trip_o && !cut_q |-> run_clocks_q == 8'(HalfBitClks),
      clk_i, pins_checked)
  `EP_ASSERT(OneTripPerTransmission_A, failsafe_trip_o |-> !tripped_q, clk_i, checked)

  `EP_ASSERT(WordStable_A, word_valid_i && !word_ready_o && !abort_i |=> word_valid_i && $stable
                           (word_i) && $stable(word_first_i), clk_i, checked)
  `EP_ASSERT(ActiveIsNotInhibit_A, active_o == !tx_inh_o, clk_i, checked)
  `EP_ASSERT(NeverBothHigh_A, !(tx_p_o && tx_n_o), clk_i, out_checked)
  `EP_ASSERT(IdleWhenInhibited_A, tx_inh_o |-> !tx_p_o && !tx_n_o, clk_i, out_checked)
  `EP_ASSERT(DrivenWhenActive_A, !tx_inh_o |-> tx_p_o != tx_n_o, clk_i, out_checked)
  `EP_ASSERT(PinsFollowState_A, tx_inh_o == !sending_q, clk_i, pins_checked)
  `EP_ASSERT(StopIdles_A, stop_i |=> tx_inh_o && !started_o, clk_i, pins_checked)
  `EP_ASSERT(StartFromIdle_A, started_o |-> $past(tx_inh_o) && !tx_inh_o, clk_i, pins_checked)
  `EP_ASSERT(EndToIdle_A, end_o |-> $past(!tx_inh_o) && tx_inh_o, clk_i, pins_checked)
  `EP_ASSERT(TripToIdle_A, failsafe_trip_o |-> $past(!tx_inh_o) && tx_inh_o, clk_i, pins_checked)
  `EP_ASSERT(MidParityActive_A, mid_parity_o |-> active_o, clk_i, pins_checked)
  `EP_ASSERT(GapReference_A, end_o || failsafe_trip_o |-> gap_restart_i, clk_i, checked)
  `EP_ASSERT(InhibitEmpty_A, inhibit_q |-> !buffer_valid_q, clk_i, checked)
  `EP_ASSERT(NoLateWord_A, accept && !word_first_i && !inhibit_q |-> sending_q, clk_i, checked)
  `EP_ASSERT(GapExpiredLeft_A, gap_expired_o == (gap_left_o == '0), clk_i, checked)
  `EP_ASSERT_KNOWN(ControlKnown_A, {word_valid_i, abort_i, stop_i, hold_i, gap_restart_i,
                                    gap_restart_rx_i}, clk_i, checked)
  `EP_ASSERT_KNOWN(WordKnown_A, word_valid_i ? {word_first_i, word_i} : '0, clk_i, checked)
  `EP_ASSERT_KNOWN(OutputsKnown_A, {word_ready_o, started_o, mid_parity_o, end_o, failsafe_trip_o,
                                    gap_left_o}, clk_i, checked)
  `EP_ASSERT_KNOWN(PinsKnown_A, {tx_p_o, tx_n_o, tx_inh_o}, clk_i, out_checked)

  `EP_COVER(ChainedWord_C, chain, clk_i, checked)
  `EP_COVER(BypassWord_C, chain && bypass, clk_i, checked)
  `EP_COVER(AbortDrop_C, abort_i && pending && !start, clk_i, checked)
  `EP_COVER(AbortLost_C, abort_i && start, clk_i, checked)
  `EP_COVER(StartOnTick_C, start && frame_i.tick && !target_asap_q, clk_i, checked)
  `EP_COVER(HeldStart_C, pending && !sending_q && reached && gap_expired_o && hold_i, clk_i,
            checked)
  `EP_COVER(FailsafeTrip_C, trip, clk_i, checked)
  `EP_COVER(StopCut_C, stop_i && sending_q, clk_i, checked)
`endif

endmodule
