`include "ep_assert.svh"

module ep_mnch_dec
  import ep_common_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  chip_time_t time_i,
    input  logic       rx_p_i,
    input  logic       rx_n_i,
    input  logic       blank_i,
    output logic       sync_valid_o,
    output sync_e      sync_type_o,
    output chip_time_t sync_tag_o,
    output logic       word_valid_o,
    output rx_word_t   word_o,
    output logic       hold_o,
    output logic       receiving_o,
    output logic       end_o
);

  localparam int unsigned SyncStages = 2;
  localparam int unsigned FilterSamples = 4;
  localparam int unsigned GapSamples = HalfBitClks / 2;
  localparam int unsigned LagW = $clog2(GapSamples);
  localparam int unsigned MaxCrossingLag = GapSamples / 2 - 1;

  // sync qualification, in clocks
  localparam int unsigned ConfirmClks = 76;
  localparam int unsigned FirstHalfMaxClks = 116;
  localparam int unsigned EndWindowClks = HalfBitClks / 2;
  localparam int unsigned SyncToEndClks = SyncToParityClks + HalfBitClks;

  // decision hold: a sync half lasts at most 111 clocks with full jitter
  localparam int unsigned JitterHalfMaxClks = 111;
  localparam int unsigned DecisionClks = DecConfirmDelay + JitterHalfMaxClks;

  // half-bit slots, numbered from the start of the sync
  localparam int unsigned WordSlots = WordClks / HalfBitClks;
  localparam int unsigned SlotW = $clog2(WordSlots);
  localparam int unsigned ClkW = $clog2(HalfBitClks);
  localparam int unsigned RunW = SlotW + ClkW;
  localparam int unsigned SecondW = $clog2(ConfirmClks + 1);
  localparam int unsigned LevelW = $clog2(FirstHalfMaxClks + MaxCrossingLag + 1);
  localparam int unsigned DecideW = $clog2(DecisionClks);
  localparam logic [LevelW-1:0] LevelMaxClks = LevelW'(FirstHalfMaxClks + MaxCrossingLag);
  localparam int unsigned DataBits = 16;
  localparam int unsigned BitIndexW = $clog2(DataBits + 1);
  localparam int unsigned DataIndexW = $clog2(DataBits);
  localparam logic [SlotW-1:0] FirstDataSlot = SlotW'(2 * MidSyncClks / HalfBitClks);
  localparam logic [SlotW-1:0] LastSlot = SlotW'(WordSlots - 1);

  // the blanking tail is counted from the pins, behind the input latency
  localparam int unsigned BlankLoad = DecBlankClks + DecInputLatency;
  localparam int unsigned BlankW = $clog2(BlankLoad + 1);
  localparam int unsigned EndLoad = SyncToEndClks + DecEndDelay - DecInputLatency - ConfirmClks;
  localparam int unsigned EndW = $clog2(EndLoad + 1);

  // no legal response outlasts a status word and 32 data words, so a line
  // still active this long after the mid-sync crossing of the sync that
  // began a response is ignored until it goes idle
  localparam int unsigned ResponseEndClks = (MaxDataWords + 1) * WordClks + HalfBitClks;
  localparam int unsigned ResponseLoad = ResponseEndClks - DecConfirmDelay - 1;
  localparam int unsigned ResponseW = $clog2(ResponseLoad + 1);

  typedef enum logic [2:0] {
    ST_LISTEN,
    ST_FIRST,
    ST_SECOND,
    ST_DATA,
    ST_TAIL
  } state_e;

  // the tag arithmetic below depends on these latencies
  if (DecInputLatency != SyncStages + FilterSamples) begin : gen_latency_check
    $error("DecInputLatency must be the synchronizer and filter latency");
  end
  if (DecConfirmDelay != DecInputLatency + ConfirmClks) begin : gen_confirm_check
    $error("DecConfirmDelay must be the input latency plus the confirmation time");
  end

  // input filter
  logic [1:0] line_raw;
  logic [1:0] line_next_raw;
  logic line_change;
  logic [LagW-1:0] line_lag;
  logic sample_level;
  line_e line;
  line_e line_next;

  ep_mnch_dec_filter #(
      .SignalSamples(FilterSamples),
      .GapSamples   (GapSamples)
  ) u_filter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rx_p_i        (rx_p_i),
      .rx_n_i        (rx_n_i),
      .line_next_o   (line_next_raw),
      .line_o        (line_raw),
      .change_o      (line_change),
      .lag_o         (line_lag),
      .sample_level_o(sample_level)
  );

  assign line = line_e'(line_raw);
  assign line_next = line_e'(line_next_raw);

  // pin time of the level now at the filter output
  // the upper part is also kept one less, for a lag that borrows from the
  // lower part, so the tag needs no carry chain behind the sync decision
  localparam int unsigned TagLowW = LagW;
  localparam int unsigned PinLessClks = DecInputLatency - 1 + (1 << TagLowW);
  chip_time_t pin_time_q;
  chip_time_t pin_time_less;
  logic [TimeW-1:TagLowW] pin_upper_less_q;
  logic [TagLowW:0] tag_low;
  chip_time_t tag_d;
  logic unused_less;

  assign pin_time_less = time_i - TimeW'(PinLessClks);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_time_q <= '0;
      pin_upper_less_q <= '0;
    end else begin
      pin_time_q <= time_i - TimeW'(DecInputLatency - 1);
      pin_upper_less_q <= pin_time_less[TimeW-1:TagLowW];
    end
  end

  // pin time less the lag, which is below one lower part
  assign tag_low = {1'b0, pin_time_q[TagLowW-1:0]} - {1'b0, line_lag};
  assign unused_less = ^pin_time_less[TagLowW-1:0];
  assign tag_d[TagLowW-1:0] = tag_low[TagLowW-1:0];
  assign tag_d[TimeW-1:TagLowW] = tag_low[TagLowW] ? pin_upper_less_q : pin_time_q[TimeW-1:TagLowW];

  // blanking after the own transmission
  logic [BlankW-1:0] blank_count_q;
  logic blanked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blank_count_q <= '0;
    end else if (blank_i) begin
      blank_count_q <= BlankW'(BlankLoad);
    end else if (blank_count_q != '0) begin
      blank_count_q <= blank_count_q - BlankW'(1);
    end
  end

  assign blanked = blank_i || (blank_count_q != '0);

  // receiver state
  state_e state_q;
  state_e state_d;
  logic pending_q;
  logic pending_d;
  logic receiving_q;
  logic receiving_d;
  logic quiet_q;
  logic quiet_d;
  logic signal_q;
  logic [SecondW-1:0] second_q;
  logic [SecondW-1:0] second_d;
  logic [LevelW-1:0] level_clks_q;
  logic [LevelW-1:0] level_clks_d;
  logic [DecideW-1:0] decide_q;
  logic [DecideW-1:0] decide_d;
  logic [ResponseW-1:0] response_left_q;
  logic mute_q;
  logic mute_d;

  // half-bit grid
  logic [SlotW-1:0] slot;
  logic [ClkW-1:0] phase_clk;
  logic window_end;
  line_e half_level;
  logic held_resolve;
  line_e held_half;
  logic mid_missed;

  // word being assembled
  chip_time_t tag_q;
  sync_e sync_q;
  logic contiguous_q;
  logic [DataBits-1:0] data_q;
  logic parity_q;
  line_e first_half_q;
  logic err_manchester_q;
  logic [BitIndexW-1:0] bit_index;
  logic [DataIndexW-1:0] data_index;
  logic bit_value;
  logic bit_valid;

  // outputs
  logic sync_valid_q;
  logic word_valid_q;
  rx_word_t word_q;
  rx_word_t word_d;
  logic [EndW-1:0] end_count_q;
  logic end_q;

  // events of this cycle
  logic line_onset;
  logic early_onset;
  logic onset;
  logic [DecideW-1:0] onset_decide;
  logic signal;
  logic crossing;
  logic [RunW-1:0] first_clks;
  logic [RunW-1:0] event_clks;
  logic [LevelW-1:0] first_half;
  logic found;
  logic grid_follow;
  logic sync_pinned;
  logic sync_found;
  logic mid_sync;
  logic confirm;
  logic sample;
  logic deliver;
  logic short_word;
  logic overrun;
  logic listen;
  logic decision_over;
  logic overtime;
  logic expire;

  // an activity starts at the first bus level after an idle line, after
  // reset or after blanking
  assign signal = (line == LINE_HIGH) || (line == LINE_LOW);
  assign line_onset = quiet_q && !blanked && ((line_next == LINE_HIGH) || (line_next == LINE_LOW));

  // until the filter has qualified a level after reset, a bus level at the
  // synchronizer output is taken as an onset, because the level that was on
  // the line when reset ended may be cut shorter than the filter needs
  assign early_onset = quiet_q && !blanked && (line == LINE_BAD) && sample_level;
  assign onset = line_onset || early_onset;

  // the decision time is counted from the onset at the pins
  always_comb begin
    if (!line_onset) begin
      onset_decide = DecideW'(DecisionClks - 1 - SyncStages);
    end else if (signal) begin
      onset_decide = DecideW'(DecisionClks - 1 - DecInputLatency);
    end else begin
      onset_decide = DecideW'(DecisionClks - DecInputLatency);
    end
  end
  assign crossing = line_change && signal;
  assign first_clks = {slot, phase_clk};
  assign event_clks = first_clks - RunW'(line_lag);

  // length of every bus level, for the sync hunt
  assign first_half = level_clks_q - LevelW'(line_lag);
  assign found = crossing && signal_q && (first_half >= LevelW'(ConfirmClks));

  always_comb begin
    level_clks_d = (level_clks_q == '1) ? level_clks_q : level_clks_q + LevelW'(1);
    if (crossing) begin
      level_clks_d = signal_q ? LevelW'(line_lag) + LevelW'(1) : LevelW'(1);
    end else if (onset) begin
      level_clks_d = (line_onset && signal) ? LevelW'(1) : '0;
    end
  end

  // sequence of a word
  always_comb begin
    state_d = state_q;
    pending_d = pending_q;
    receiving_d = receiving_q;
    quiet_d = quiet_q;
    mute_d = mute_q && (line != LINE_IDLE);
    second_d = (second_q == '1) ? second_q : second_q + SecondW'(1);
    decide_d = (decide_q <= DecideW'(1)) ? decide_q : decide_q - DecideW'(1);
    grid_follow = 1'b0;
    sync_pinned = 1'b0;
    sync_found = 1'b0;
    confirm = 1'b0;
    sample = 1'b0;
    deliver = 1'b0;
    short_word = 1'b0;
    overrun = 1'b0;
    listen = 1'b0;
    decision_over = 1'b0;

    unique case (state_q)
      ST_LISTEN: begin
        listen = 1'b1;
      end

      // first half of a sync that may follow the previous word with no gap
      ST_FIRST: begin
        if (!line_change) begin
          if (first_clks > RunW'(FirstHalfMaxClks + MaxCrossingLag)) begin
            listen = 1'b1;
          end else if (pending_q && (first_clks == RunW'(ConfirmClks))) begin
            deliver   = 1'b1;
            pending_d = 1'b0;
          end
        end else if (crossing && (event_clks >= RunW'(ConfirmClks))
                     && (event_clks <= RunW'(FirstHalfMaxClks))) begin
          sync_pinned = 1'b1;
          state_d = ST_SECOND;
          if (pending_q) begin
            deliver   = 1'b1;
            pending_d = 1'b0;
          end
        end else begin
          // a pending word ends well if the line went idle within a quarter bit
          // of the word end, and otherwise was followed by activity that is not a sync
          deliver = pending_q;
          overrun = pending_q && !((line == LINE_IDLE) && (event_clks <= RunW'(EndWindowClks)));
          listen  = 1'b1;
        end
      end

      ST_SECOND: begin
        if (line_change) begin
          listen = 1'b1;
        end else if (second_q == SecondW'(ConfirmClks - 1)) begin
          confirm = 1'b1;
          receiving_d = 1'b1;
          state_d = ST_DATA;
        end
      end

      // an idle line cuts the word at once
      ST_DATA: begin
        grid_follow = crossing;
        if (line == LINE_IDLE) begin
          deliver = 1'b1;
          short_word = 1'b1;
          listen = 1'b1;
        end else if (window_end && (slot >= FirstDataSlot)) begin
          sample = 1'b1;
          if (slot == LastSlot) begin
            state_d = ST_TAIL;
          end
        end
      end

      // after the parity bit: the line goes idle or the next sync begins
      ST_TAIL: begin
        if (line == LINE_IDLE) begin
          deliver = 1'b1;
          listen  = 1'b1;
        end else begin
          grid_follow = crossing;
          if (window_end && (slot == '0)) begin
            if (signal) begin
              pending_d = 1'b1;
              state_d   = ST_FIRST;
            end else begin
              deliver = 1'b1;
              overrun = 1'b1;
              listen  = 1'b1;
            end
          end
        end
      end

      default: begin
        listen = 1'b1;
      end
    endcase

    // between words: a response lasts until the line goes idle, and every
    // crossing after a long enough level is a sync
    if (listen) begin
      pending_d = 1'b0;
      state_d   = ST_LISTEN;
      if (onset) begin
        quiet_d  = 1'b0;
        decide_d = onset_decide;
      end else if (line == LINE_IDLE) begin
        receiving_d = 1'b0;
        quiet_d = 1'b1;
        decision_over = 1'b1;
      end else if (!quiet_q && found) begin
        sync_found = 1'b1;
        state_d = ST_SECOND;
      end
    end

    // past its time the decision hold stays at its last count until the
    // level then on the line has ended, or the sync it began has been
    // confirmed or has failed, because that level may be a sync's first half
    if (overtime) begin
      decision_over = decision_over || (line_change && !sync_found)
              || (level_clks_q > LevelMaxClks);
    end
    if (decision_over) begin
      decide_d = '0;
    end

    if (sync_pinned || sync_found) begin
      second_d = SecondW'(1) + SecondW'(line_lag);
    end

    // a response past its longest legal length ends at once and the line is
    // ignored until idle; a word begun after the last one delivered, even one
    // whose sync is still undecided, is delivered cut short, so a sender that
    // runs on past its word count is still seen to
    if (expire) begin
      deliver = (state_q != ST_LISTEN);
      short_word = !pending_q && (state_q != ST_TAIL);
      overrun = pending_q || (state_q == ST_TAIL);
      mute_d = (line != LINE_IDLE);
    end
    if (expire || mute_q) begin
      state_d = ST_LISTEN;
      pending_d = 1'b0;
      receiving_d = 1'b0;
      quiet_d = (line == LINE_IDLE);
      decide_d = '0;
      sync_pinned = 1'b0;
      sync_found = 1'b0;
      confirm = 1'b0;
      sample = 1'b0;
    end
    if (mute_q) begin
      deliver = 1'b0;
    end

    if (blanked) begin
      state_d = ST_LISTEN;
      pending_d = 1'b0;
      receiving_d = 1'b0;
      quiet_d = 1'b1;
      mute_d = 1'b0;
      decide_d = '0;
      sync_pinned = 1'b0;
      sync_found = 1'b0;
      confirm = 1'b0;
      sample = 1'b0;
      deliver = 1'b0;
    end
  end

  assign mid_sync = sync_pinned || sync_found;
  assign overtime = !receiving_q && !quiet_q && (decide_q == DecideW'(1));
  assign expire = receiving_q && (response_left_q == ResponseW'(1));

  // length of the response being received
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_left_q <= '0;
    end else if (confirm && !receiving_q) begin
      response_left_q <= ResponseW'(ResponseLoad);
    end else if (!receiving_q) begin
      response_left_q <= '0;
    end else if (response_left_q != '0) begin
      response_left_q <= response_left_q - ResponseW'(1);
    end
  end

  // half-bit grid, held crossing and majority
  ep_mnch_dec_grid #(
      .LagW  (LagW),
      .LevelW(LevelW)
  ) u_grid (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .line_i        (line),
      .lag_i         (line_lag),
      .follow_i      (grid_follow),
      .pinned_i      (sync_pinned),
      .found_i       (sync_found),
      .first_half_i  (first_half),
      .data_i        (state_q == ST_DATA),
      .data_next_i   (state_d == ST_DATA),
      .blanked_i     (blanked),
      .slot_o        (slot),
      .clk_o         (phase_clk),
      .window_end_o  (window_end),
      .half_level_o  (half_level),
      .resolve_o     (held_resolve),
      .resolve_half_o(held_half),
      .mid_missed_o  (mid_missed)
  );

  // bit decision from the two half-bit levels
  assign bit_index = BitIndexW'((slot - FirstDataSlot) >> 1);
  assign data_index = DataIndexW'(DataBits - 1) - bit_index[DataIndexW-1:0];
  assign bit_value = (first_half_q == LINE_HIGH);
  assign bit_valid = ((first_half_q == LINE_HIGH) && (half_level == LINE_LOW))
                  || ((first_half_q == LINE_LOW) && (half_level == LINE_HIGH));

  always_comb begin
    word_d = '0;
    word_d.err_manchester = err_manchester_q;
    word_d.err_parity = !short_word && !(^{data_q, parity_q});
    word_d.err_bit_count = short_word || overrun;
    word_d.contiguous = contiguous_q;
    word_d.sync = sync_q;
    word_d.data = data_q;
    word_d.tag = tag_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_LISTEN;
      pending_q <= 1'b0;
      receiving_q <= 1'b0;
      quiet_q <= 1'b1;
      mute_q <= 1'b0;
      signal_q <= 1'b0;
      second_q <= '0;
      level_clks_q <= '0;
      decide_q <= '0;
    end else begin
      state_q <= state_d;
      pending_q <= pending_d;
      receiving_q <= receiving_d;
      quiet_q <= quiet_d;
      mute_q <= mute_d;
      signal_q <= signal;
      second_q <= second_d;
      level_clks_q <= level_clks_d;
      decide_q <= decide_d;
    end
  end

  // word assembly
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      sync_q <= SYNC_DATA;
      contiguous_q <= 1'b0;
      data_q <= '0;
      parity_q <= 1'b0;
      first_half_q <= LINE_IDLE;
      err_manchester_q <= 1'b0;
    end else if (mid_sync) begin
      tag_q <= tag_d;
      sync_q <= (line == LINE_LOW) ? SYNC_CMD : SYNC_DATA;
      contiguous_q <= sync_pinned;
      data_q <= '0;
      parity_q <= 1'b0;
      err_manchester_q <= 1'b0;
    end else begin
      if (held_resolve) begin
        first_half_q <= held_half;
      end
      if (mid_missed) begin
        err_manchester_q <= 1'b1;
      end
      if (sample) begin
        if (!slot[0]) begin
          first_half_q <= half_level;
        end else begin
          if (!bit_valid) begin
            err_manchester_q <= 1'b1;
          end
          if (bit_index == BitIndexW'(DataBits)) begin
            parity_q <= bit_value;
          end else begin
            data_q[data_index] <= bit_value;
          end
        end
      end
    end
  end

  // outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_valid_q <= 1'b0;
      word_valid_q <= 1'b0;
      word_q <= '0;
      end_count_q <= '0;
      end_q <= 1'b0;
    end else begin
      sync_valid_q <= confirm;
      word_valid_q <= deliver;
      if (deliver) begin
        word_q <= word_d;
      end
      if (blanked || expire) begin
        end_count_q <= '0;
      end else if (confirm) begin
        end_count_q <= EndW'(EndLoad);
      end else if (end_count_q != '0) begin
        end_count_q <= end_count_q - EndW'(1);
      end
      end_q <= !blanked && (end_count_q == EndW'(1));
    end
  end

  assign sync_valid_o = sync_valid_q && !blanked;
  assign sync_type_o = sync_q;
  assign sync_tag_o = tag_q;
  assign word_valid_o = word_valid_q && !blanked;
  assign word_o = word_q;
  assign receiving_o = receiving_q && !blanked;
  // a word cut short by an idle line keeps the hold until its end pulse,
  // which restarts the gap timers, so no start comes before its end
  assign hold_o = !blanked && (receiving_q || (decide_q != '0) || onset || (end_count_q != '0));
  assign end_o = end_q && !blanked;

`ifndef SYNTHESIS
  logic checked;
  assign checked = (rst_ni === 1'b1);

  // words owed to confirmed syncs, and the tag of the last confirmed sync
  localparam int unsigned OwedW = $clog2(WordClks);
  logic owed_q;
  logic [OwedW-1:0] owed_clks_q;
  chip_time_t end_tag_q;
  logic end_owed_q;
  logic level_ended_q;

  // the tag checks hold only while the chip time counts one per clock
  localparam int unsigned SteadyW = $clog2(SyncToEndClks + DecEndDelay + 1);
  logic [SteadyW-1:0] steady_clks_q;
  chip_time_t time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steady_clks_q <= '0;
      time_q <= '0;
    end else begin
      time_q <= time_i;
      if (time_i != time_q + TimeW'(1)) begin
        steady_clks_q <= '0;
      end else if (steady_clks_q != '1) begin
        steady_clks_q <= steady_clks_q + SteadyW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
      owed_clks_q <= '0;
      end_tag_q <= '0;
      end_owed_q <= 1'b0;
      level_ended_q <= 1'b0;
    end else begin
      level_ended_q <= overtime && (line_change || (level_clks_q > LevelMaxClks));
      if (sync_valid_o) begin
        end_owed_q <= 1'b1;
      end else if (end_o || blanked || expire) begin
        end_owed_q <= 1'b0;
      end
      if (sync_valid_o) begin
        owed_q <= 1'b1;
        owed_clks_q <= '0;
        end_tag_q <= sync_tag_o;
      end else if (word_valid_o || blanked) begin
        owed_q <= 1'b0;
      end else if (owed_q && (owed_clks_q != '1)) begin
        owed_clks_q <= owed_clks_q + OwedW'(1);
      end
    end
  end

  `EP_ASSERT(SyncBeforeWord_A, word_valid_o |-> owed_q || $past(expire), clk_i, checked)
  `EP_ASSERT(OneWordPerSync_A, sync_valid_o |-> !owed_q, clk_i, checked)
  `EP_ASSERT(WordInTime_A, owed_q |-> owed_clks_q < OwedW'(SyncToEndClks + FirstHalfMaxClks),
             clk_i, checked)
  `EP_ASSERT(
      TagAtMidSync_A,
      sync_valid_o && (steady_clks_q > SteadyW'(DecConfirmDelay)) |-> time_i - sync_tag_o == TimeW'(DecConfirmDelay),
      clk_i, checked)
  `EP_ASSERT(
      EndAfterTag_A,
      end_o && (steady_clks_q > SteadyW'(SyncToEndClks + DecEndDelay - 1)) |-> time_i - end_tag_q == TimeW'(SyncToEndClks + DecEndDelay),
      clk_i, checked)
  `EP_ASSERT(HoldWhileReceiving_A, receiving_o |-> hold_o, clk_i, checked)

  // the hold ends on an idle line, with the end pulse of a word cut short,
  // or after the decision time at the end of the level then on the line
  `EP_ASSERT(HoldEndsOnLevelEnd_A,
             $fell(hold_o) && !blanked |-> quiet_q || end_o || level_ended_q || mute_q, clk_i,
             checked)
  `EP_ASSERT(HoldUntilWordEnd_A, end_owed_q && !blanked |-> hold_o || end_o, clk_i, checked)
  `EP_ASSERT(ReceivingFromSync_A, receiving_o && !$past(receiving_o) |-> sync_valid_o, clk_i,
             checked)
  `EP_ASSERT(ReceivingToIdle_A,
             receiving_q && !receiving_d |-> line == LINE_IDLE || blanked || expire, clk_i, checked)
  `EP_ASSERT(MuteUntilIdle_A, mute_q |-> !hold_o && !receiving_o && !sync_valid_o, clk_i, checked)
  `EP_ASSERT(ResponseBounded_A, receiving_q |-> response_left_q != '0, clk_i, checked)
  `EP_ASSERT(QuietWhenBlanked_A,
             blanked |-> !(sync_valid_o || word_valid_o || hold_o || receiving_o || end_o), clk_i,
             checked)
  `EP_ASSERT(QuietListens_A, quiet_q |-> state_q == ST_LISTEN && !receiving_q && decide_q == '0,
             clk_i, checked)
  `EP_ASSERT(DecisionAfterOnset_A, decide_q > $past(decide_q) |-> $past(onset), clk_i, checked)
  `EP_ASSERT(PendingInFirstHalf_A, pending_q |-> state_q == ST_FIRST && receiving_q, clk_i, checked)
  `EP_ASSERT(ReceivingInWord_A, state_q inside {ST_DATA, ST_TAIL} |-> receiving_q, clk_i, checked)
  `EP_ASSERT(FirstAfterWord_A, state_q == ST_FIRST |-> receiving_q, clk_i, checked)
  `EP_ASSERT_KNOWN(BlankKnown_A, blank_i, clk_i, checked)
  `EP_ASSERT_KNOWN(ControlKnown_A, {sync_valid_o, word_valid_o, hold_o, receiving_o, end_o}, clk_i,
                   checked)
  `EP_ASSERT_KNOWN(SyncKnown_A, sync_valid_o ? {sync_type_o, sync_tag_o} : '0, clk_i, checked)
  `EP_ASSERT_KNOWN(WordKnown_A, word_valid_o ? word_o : '0, clk_i, checked)

  `EP_COVER(ContiguousWord_C, word_valid_o && word_o.contiguous, clk_i, checked)
  `EP_COVER(ManchesterError_C, word_valid_o && word_o.err_manchester, clk_i, checked)
  `EP_COVER(ParityError_C, word_valid_o && word_o.err_parity, clk_i, checked)
  `EP_COVER(ShortWord_C, deliver && short_word, clk_i, checked)
  `EP_COVER(Overrun_C, deliver && overrun, clk_i, checked)
  `EP_COVER(WordAtNextMidSync_C, deliver && mid_sync, clk_i, checked)
  `EP_COVER(ContiguousFails_C, state_q == ST_FIRST && listen, clk_i, checked)
  `EP_COVER(SecondHalfFails_C, state_q == ST_SECOND && listen, clk_i, checked)
  `EP_COVER(FoundAfterNoise_C, sync_found && !receiving_q && (decide_q != '0), clk_i, checked)
  `EP_COVER(FoundInResponse_C, sync_found && receiving_q, clk_i, checked)
  `EP_COVER(OvertimeLevelEnds_C, overtime && decision_over && signal, clk_i, checked)
  `EP_COVER(OvertimeSync_C, overtime && sync_found, clk_i, checked)
  `EP_COVER(ResponseTooLong_C, expire, clk_i, checked)
  `EP_COVER(ResponseTooLongInWord_C, expire && (state_q == ST_DATA), clk_i, checked)
  `EP_COVER(MuteEndsOnIdle_C, mute_q && !mute_d && !blanked, clk_i, checked)
  `EP_COVER(CutWordHeld_C, hold_o && quiet_q && !onset && (end_count_q != '0), clk_i, checked)
  `EP_COVER(OnsetOnActiveLine_C, line_onset && signal, clk_i, checked)
  `EP_COVER(EarlyOnset_C, early_onset, clk_i, checked)
  `EP_COVER(BlankedWhileReceiving_C, receiving_q && blank_i, clk_i, checked)
  `EP_COVER(BridgedCrossing_C, crossing && (line_lag != '0) && (state_q == ST_DATA), clk_i, checked)
  `EP_COVER(HalfWithoutMajority_C, sample && (half_level == LINE_BAD), clk_i, checked)
`endif

endmodule
