`include "ep_assert.svh"

module ep_mnch_dec_grid
  import ep_common_pkg::*;
#(
    parameter  int unsigned LagW   = 4,
    parameter  int unsigned LevelW = 7,
    localparam int unsigned SlotW  = $clog2(WordClks / HalfBitClks),
    localparam int unsigned ClkW   = $clog2(HalfBitClks)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  line_e              line_i,
    input  logic  [  LagW-1:0] lag_i,
    input  logic               follow_i,
    input  logic               pinned_i,
    input  logic               found_i,
    input  logic  [LevelW-1:0] first_half_i,
    input  logic               data_i,
    input  logic               data_next_i,
    input  logic               blanked_i,
    output logic  [ SlotW-1:0] slot_o,
    output logic  [  ClkW-1:0] clk_o,
    output logic               window_end_o,
    output line_e              half_level_o,
    output logic               resolve_o,
    output line_e              resolve_half_o,
    output logic               mid_missed_o
);

  // a slot is one half-bit, numbered from the start of the sync, and the
  // phase counts sixteenths of a clock
  localparam int unsigned FracW = 4;
  localparam int unsigned WordSlots = WordClks / HalfBitClks;
  localparam int unsigned PhaseW = ClkW + FracW;
  localparam int unsigned GridW = SlotW + PhaseW;
  localparam int unsigned SyncOffsetW = PhaseW + 2;
  localparam int unsigned SumW = 6;
  localparam logic [SlotW-1:0] MidSyncSlot = SlotW'(MidSyncClks / HalfBitClks);
  localparam logic [SlotW-1:0] FirstDataSlot = SlotW'(2 * MidSyncClks / HalfBitClks);
  localparam logic [SlotW-1:0] LastSlot = SlotW'(WordSlots - 1);
  localparam logic [PhaseW-1:0] PhaseStep = PhaseW'(1 << FracW);
  localparam logic signed [SyncOffsetW-1:0] SyncOffsetMax = SyncOffsetW'((HalfBitClks / 2 << FracW) - 1);
  localparam logic signed [SyncOffsetW-1:0] SyncOffsetMin = -SyncOffsetW'(HalfBitClks / 2 << FracW);
  localparam logic [PhaseW-1:0] HalfSlot = PhaseW'(HalfBitClks / 2 << FracW);

  // a found sync whose first half is this close to nominal moves the grid
  // halfway between its two crossings, like a contiguous one
  localparam int unsigned PinLowClks = MidSyncClks - HalfBitClks / 2;
  localparam int unsigned PinHighClks = MidSyncClks + HalfBitClks / 2;

  // each half-bit level is the majority of the samples in the middle half of its slot
  localparam logic [ClkW-1:0] WindowFirstClk = ClkW'(HalfBitClks / 4);
  localparam logic [ClkW-1:0] WindowEndClk = ClkW'(3 * HalfBitClks / 4);
  localparam logic signed [SumW-1:0] SumMax = SumW'((1 << (SumW - 1)) - 1);
  localparam logic signed [SumW-1:0] SumMin = -SumMax;

  // half-bit grid
  logic [PhaseW-1:0] phase_q;
  logic [PhaseW-1:0] phase_d;
  logic [SlotW-1:0] slot_q;
  logic [SlotW-1:0] slot_d;
  logic [ClkW-1:0] phase_clk;
  logic [PhaseW-1:0] crossing_phase;
  logic signed [SyncOffsetW-1:0] sync_offset;
  logic signed [PhaseW-1:0] phase_error;
  logic signed [PhaseW+1:0] error_wide;
  logic signed [PhaseW+1:0] spread_wide;
  logic signed [PhaseW+1:0] beyond_late;
  logic signed [PhaseW+1:0] beyond_early;
  logic signed [PhaseW-1:0] correction_d;
  logic signed [PhaseW-1:0] correction_q;
  logic [PhaseW-1:0] spread_q;
  logic [PhaseW-1:0] spread_d;
  logic [PhaseW-1:0] spread_next;
  logic [PhaseW-1:0] found_spread;
  logic [LevelW-1:0] first_half_error;
  logic track;
  logic crossing_wrapped;
  logic late_mid;
  logic [SlotW-1:0] crossing_slot;
  logic [SlotW-1:0] mid_slot_q;
  logic [SlotW-1:0] mid_slot_d;

  // a late mid-bit crossing is followed within a half-bit by a bit boundary
  // or after a half-bit and more by the next mid-bit crossing; a crossing in
  // between shows that it was the early boundary after a bit without one
  localparam int unsigned LateFirstClks = HalfBitClks + 2;
  localparam int unsigned LateLastClks = 3 * HalfBitClks / 2;
  localparam int unsigned LateW = $clog2(LateLastClks + (1 << LagW));
  logic late_q;
  logic late_d;
  logic [LateW-1:0] late_age_q;
  logic [LateW-1:0] late_age_d;
  logic mid_missed;

  // crossing held between two readings
  localparam int unsigned DeferW = $clog2(HalfBitClks + 1);
  logic defer_q;
  logic defer_d;
  logic defer_start;
  logic defer_resolve;
  logic defer_first;
  logic [DeferW-1:0] defer_half_bit;
  logic [DeferW-1:0] defer_age_q;
  logic [DeferW-1:0] defer_age_d;
  logic [PhaseW-1:0] defer_phase_q;
  logic [SlotW-1:0] defer_slot_q;
  line_e defer_level_q;
  line_e defer_half;
  logic [PhaseW:0] phase_base;
  logic [PhaseW:0] phase_sum;
  logic grid_carry;
  logic grid_borrow;
  logic found_pinned;
  logic [GridW-1:0] found_grid;

  // half-bit majority
  logic decided_q;
  logic decided_d;
  logic in_window;
  logic window_end;
  logic signed [SumW-1:0] level_sum_q;
  logic signed [SumW-1:0] level_sum_d;
  logic signed [SumW-1:0] level_step;
  line_e half_level;

  assign phase_clk = phase_q[PhaseW-1:FracW];

  // grid tracking
  // the grid is kept in the middle of the spread of the crossings it has taken;
  // the mid-sync crossing of a contiguous word counts as one more crossing,
  // limited to half a slot
  assign crossing_phase = phase_q - PhaseW'({lag_i, FracW'(0)});
  assign sync_offset = SyncOffsetW'(phase_q) - SyncOffsetW'({lag_i, FracW'(0)})
                     - ((slot_q == MidSyncSlot) ? SyncOffsetW'(0) : SyncOffsetW'(HalfBitClks << FracW));
  assign track = (follow_i && !defer_start) || pinned_i || defer_resolve;

  // a crossing belongs to the nearest grid point, except that one within a
  // clock after the middle of a second half-bit is its late mid-bit crossing
  // while that has not been seen, which settles the tie where a run of early
  // crossings meets a late one; the next crossing checks that reading
  assign crossing_wrapped = (phase_q < PhaseW'({lag_i, FracW'(0)}));
  assign late_mid = follow_i && data_i && slot_q[0] && (mid_slot_q != slot_q)
                  && !crossing_wrapped && (crossing_phase >= HalfSlot)
                  && (crossing_phase < HalfSlot + PhaseStep);
  assign crossing_slot = (crossing_phase[PhaseW-1] && !crossing_wrapped && !late_mid)
                       ? slot_q + SlotW'(1) : slot_q;

  assign mid_missed = late_q && follow_i && (late_age_q >= LateW'(lag_i) + LateW'(LateFirstClks))
                    && (late_age_q <= LateW'(lag_i) + LateW'(LateLastClks));

  always_comb begin
    late_d = late_q;
    late_age_d = (late_age_q == '1) ? late_age_q : late_age_q + LateW'(1);
    if (late_mid) begin
      late_d = 1'b1;
      late_age_d = LateW'(lag_i) + LateW'(1);
    end else if (follow_i || pinned_i || found_i) begin
      late_d = 1'b0;
    end
  end

  // a crossing within half a clock of the middle of a bit's first half is the
  // bit's late first crossing or its early mid-bit crossing, and either fits
  // the crossings before it; it is held until the next crossing, which comes
  // within a half-bit only after a first crossing, and a next crossing exactly
  // a half-bit later leaves the choice to the held crossing's own place
  assign defer_start = follow_i && data_i && !defer_q && !slot_q[0]
                     && (slot_q >= FirstDataSlot) && !crossing_wrapped
                     && (crossing_phase >= HalfSlot - PhaseStep / 2)
                     && (crossing_phase < HalfSlot + PhaseStep / 2);
  assign defer_half_bit = DeferW'(lag_i) + DeferW'(HalfBitClks);
  assign defer_resolve = defer_q && (follow_i || (defer_age_q > DeferW'(HalfBitClks)));
  assign defer_first = follow_i && ((defer_age_q < defer_half_bit)
                     || ((defer_age_q == defer_half_bit) && !defer_phase_q[PhaseW-1]));

  always_comb begin
    defer_d = defer_q;
    defer_age_d = (defer_age_q == '1) ? defer_age_q : defer_age_q + DeferW'(1);
    if (defer_start) begin
      defer_d = 1'b1;
      defer_age_d = DeferW'(lag_i) + DeferW'(1);
    end else if (defer_resolve || !data_i || !data_next_i) begin
      defer_d = 1'b0;
    end
  end

  // the first half of the held crossing's bit takes the level after it for a
  // first crossing and the level before it for a mid-bit crossing
  always_comb begin
    defer_half = defer_level_q;
    if (!defer_first) begin
      defer_half = (defer_level_q == LINE_HIGH) ? LINE_LOW : LINE_HIGH;
    end
  end

  always_comb begin
    mid_slot_d = mid_slot_q;
    if (found_i) begin
      mid_slot_d = '0;
    end else if (defer_resolve) begin
      mid_slot_d = defer_slot_q + SlotW'(1);
    end else if (follow_i && !defer_start && data_i && crossing_slot[0]) begin
      mid_slot_d = crossing_slot;
    end
  end

  always_comb begin
    phase_error = crossing_phase;
    if (defer_resolve && defer_first) begin
      phase_error = defer_phase_q[PhaseW-1] ? PhaseW'(SyncOffsetMax) : defer_phase_q;
    end else if (defer_resolve) begin
      phase_error = defer_phase_q[PhaseW-1] ? defer_phase_q : PhaseW'(SyncOffsetMin);
    end else if (late_mid) begin
      phase_error = PhaseW'(SyncOffsetMax);
    end else if (pinned_i) begin
      if (sync_offset > SyncOffsetMax) begin
        phase_error = PhaseW'(SyncOffsetMax);
      end else if (sync_offset < SyncOffsetMin) begin
        phase_error = PhaseW'(SyncOffsetMin);
      end else begin
        phase_error = PhaseW'(sync_offset);
      end
    end
  end

  // a crossing inside the spread leaves the grid; one outside it moves that
  // edge of the spread out to itself and the grid by half the step; the spread
  // shrinks by one phase step at every crossing, so drift and old runs fade
  assign error_wide   = {{2{phase_error[PhaseW-1]}}, phase_error};
  assign spread_wide  = $signed({2'b00, spread_q});
  assign beyond_late  = error_wide - spread_wide;
  assign beyond_early = error_wide + spread_wide;

  always_comb begin
    correction_d = '0;
    spread_next  = spread_q;
    if (beyond_late > 0) begin
      correction_d = PhaseW'((beyond_late + (PhaseW + 2)'(1)) >>> 1);
      spread_next  = PhaseW'(beyond_early >>> 1);
    end else if (beyond_early < 0) begin
      correction_d = PhaseW'(beyond_early >>> 1);
      spread_next  = PhaseW'((-beyond_late) >>> 1);
    end
    if (!track) begin
      correction_d = '0;
    end
  end

  // a found sync starts the spread from the sync's two crossings
  assign first_half_error = (first_half_i >= LevelW'(MidSyncClks))
                          ? first_half_i - LevelW'(MidSyncClks) : LevelW'(MidSyncClks) - first_half_i;
  assign found_spread = found_pinned ? PhaseW'(first_half_error) << (FracW - 1) : '0;

  always_comb begin
    spread_d = spread_q;
    if (found_i) begin
      spread_d = found_spread;
    end else if (track) begin
      spread_d = (spread_next == '0) ? '0 : spread_next - PhaseW'(1);
    end
  end

  assign phase_base = {1'b0, phase_q} - {correction_q[PhaseW-1], correction_q};
  assign phase_sum = phase_base + {1'b0, PhaseStep};

  // only the correction of a held crossing can take the grid back over a
  // slot start, into a slot whose window has closed
  assign grid_borrow = !correction_q[PhaseW-1]
                     && ({1'b0, correction_q} > {1'b0, phase_q} + {1'b0, PhaseStep});
  assign grid_carry = phase_sum[PhaseW] && !grid_borrow;

  // a found sync starts the grid at its mid-sync crossing, moved by half the
  // error of its first half when that half is within the jitter limit
  assign found_pinned = (first_half_i >= LevelW'(PinLowClks)) && (first_half_i <= LevelW'(PinHighClks));
  assign found_grid = GridW'({MidSyncSlot, PhaseW'(0)}) + GridW'({lag_i, FracW'(0)})
                    + GridW'(PhaseStep)
                    + (found_pinned ? (GridW'(first_half_i) - GridW'(MidSyncClks)) << (FracW - 1) : '0);

  always_comb begin
    phase_d = phase_sum[PhaseW-1:0];
    slot_d  = slot_q;
    if (grid_carry) begin
      slot_d = (slot_q == LastSlot) ? '0 : slot_q + SlotW'(1);
    end else if (grid_borrow) begin
      slot_d = (slot_q == '0) ? LastSlot : slot_q - SlotW'(1);
    end
    if (found_i) begin
      {slot_d, phase_d} = found_grid;
    end
  end

  // half-bit majority
  // samples from a quarter to three quarters of a slot are summed, once per
  // slot even where the grid steps back over the window
  assign in_window  = !decided_q && (phase_clk >= WindowFirstClk) && (phase_clk < WindowEndClk);
  assign window_end = !decided_q && (phase_clk >= WindowEndClk);

  always_comb begin
    unique case (line_i)
      LINE_HIGH: level_step = SumW'(1);
      LINE_LOW:  level_step = -SumW'(1);
      default:   level_step = '0;
    endcase
  end

  always_comb begin
    level_sum_d = level_sum_q;
    decided_d   = decided_q || window_end;
    if (grid_carry || found_i) begin
      level_sum_d = '0;
      decided_d   = 1'b0;
    end else if (grid_borrow) begin
      level_sum_d = '0;
      decided_d   = 1'b1;
    end else if (window_end) begin
      level_sum_d = '0;
    end else if (in_window && !(level_sum_q == SumMax && level_step > 0)
                 && !(level_sum_q == SumMin && level_step < 0)) begin
      level_sum_d = level_sum_q + level_step;
    end
  end

  always_comb begin
    if (level_sum_q > 0) begin
      half_level = LINE_HIGH;
    end else if (level_sum_q < 0) begin
      half_level = LINE_LOW;
    end else begin
      half_level = LINE_BAD;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      slot_q <= '0;
      correction_q <= '0;
      spread_q <= '0;
      decided_q <= 1'b0;
      level_sum_q <= '0;
      mid_slot_q <= '0;
      defer_q <= 1'b0;
      defer_age_q <= '0;
      late_q <= 1'b0;
      late_age_q <= '0;
      defer_phase_q <= '0;
      defer_slot_q <= '0;
      defer_level_q <= LINE_IDLE;
    end else begin
      phase_q <= phase_d;
      slot_q <= slot_d;
      correction_q <= found_i ? '0 : correction_d;
      spread_q <= spread_d;
      decided_q <= decided_d;
      level_sum_q <= level_sum_d;
      mid_slot_q <= mid_slot_d;
      defer_q <= defer_d && !blanked_i;
      defer_age_q <= defer_age_d;
      late_q <= late_d && !blanked_i;
      late_age_q <= late_age_d;
      if (defer_start) begin
        defer_phase_q <= crossing_phase;
        defer_slot_q  <= slot_q;
        defer_level_q <= line_i;
      end
    end
  end

  assign slot_o = slot_q;
  assign clk_o = phase_clk;
  assign window_end_o = window_end;
  assign half_level_o = half_level;
  assign resolve_o = defer_resolve;
  assign resolve_half_o = defer_half;
  assign mid_missed_o = mid_missed;

`ifndef SYNTHESIS
  logic checked;
  assign checked = (rst_ni === 1'b1);

  localparam logic signed [PhaseW-1:0] CorrectionMax = PhaseW'(HalfBitClks / 4 << FracW);
  logic grid_wrap;
  assign grid_wrap = grid_carry || found_i;

  `EP_ASSERT(CorrectionBounded_A,
             (correction_q <= CorrectionMax) && (correction_q >= -CorrectionMax), clk_i, checked)
  `EP_ASSERT(DecisionInEverySlot_A, data_i && !blanked_i && grid_wrap |-> decided_q || window_end,
             clk_i, checked)
  `EP_ASSERT(DecidedPastWindow_A, decided_q && !grid_wrap && !$past(defer_resolve)
                                  |=> phase_clk >= WindowEndClk, clk_i, checked)
  `EP_ASSERT(WindowEndsOnce_A, window_end && !grid_wrap |=> !window_end, clk_i, checked)
  `EP_ASSERT(LateMidInSecondHalf_A, late_mid |-> slot_q[0] && (crossing_slot == slot_q), clk_i,
             checked)
  `EP_ASSERT(InsideSpreadHolds_A,
             track && (beyond_late <= 0) && (beyond_early >= 0) |=> correction_q == '0, clk_i,
             checked)
  `EP_ASSERT(BorrowOnlyWhenHeld_A, grid_borrow |-> $past(defer_resolve && defer_first), clk_i,
             checked)
  `EP_ASSERT(BorrowPastWindow_A, grid_borrow |=> phase_clk >= WindowEndClk, clk_i, checked)
  `EP_ASSERT(HeldWithinHalfBit_A, defer_q |-> (defer_age_q <= DeferW'(HalfBitClks + 1)) && data_i,
             clk_i, checked)
  `EP_ASSERT(HeldInFirstHalf_A,
             defer_q |-> !defer_slot_q[0] && (slot_q - defer_slot_q <= SlotW'(1)), clk_i, checked)
  `EP_ASSERT(SpreadWithinSlot_A, spread_q <= PhaseW'(HalfSlot), clk_i, checked)
  `EP_ASSERT(SlotInWord_A, slot_q < SlotW'(WordSlots), clk_i, checked)

  `EP_COVER(FoundLongFirstHalf_C, found_i && !found_pinned, clk_i, checked)
  `EP_COVER(LateMidCrossing_C, late_mid, clk_i, checked)
  `EP_COVER(LateMidMissed_C, mid_missed, clk_i, checked)
  `EP_COVER(HeldFirstCrossing_C, defer_resolve && defer_first, clk_i, checked)
  `EP_COVER(HeldMidBitCrossing_C, defer_resolve && !defer_first, clk_i, checked)
  `EP_COVER(HeldTie_C, defer_resolve && (defer_age_q == defer_half_bit), clk_i, checked)
  `EP_COVER(SpreadAtJitterLimit_C, track && (spread_q >= PhaseW'(7 << FracW)) && data_i, clk_i,
            checked)
  `EP_COVER(WindowStretched_C, in_window && (correction_q > 0), clk_i, checked)
  `EP_COVER(CrossingAtHalfSlot_C, follow_i && (phase_error == PhaseW'(SyncOffsetMin)), clk_i,
            checked)
`endif

endmodule
