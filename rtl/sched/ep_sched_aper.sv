module ep_sched_aper
  import ep_common_pkg::*;
  import ep_pkg::*;
  import ep_sched_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          push_valid_i,
    input  desc_index_t                   push_index_i,
    output logic                          push_ready_o,
    input  logic                          flush_i,
    output logic        [ AperCountW-1:0] count_o,
    input  logic                          aper_enable_i,
    input  logic                          enable_i,
    input  logic                          running_i,
    input  logic                          tick_i,
    input  logic        [MinorCountW-1:0] minor_count_i,
    input  offset_t                       minor_period_i,
    input  offset_t                       now_i,
    input  logic        [       GapW-1:0] gap_left_i,
    input  logic                          limit_known_i,
    input  offset_t                       limit_i,
    output logic                          head_fetch_o,
    output desc_index_t                   head_index_o,
    input  logic                          capture_valid_i,
    input  snapshot_t                     capture_i,
    output logic                          head_go_o,
    output offer_e                        head_kind_o,
    output outcome_e                      head_outcome_o,
    output snapshot_t                     head_snap_o,
    output logic                          head_flushed_o,
    output logic                          head_fits_o,
    input  logic                          head_take_i,
    input  logic                          head_fly_i,
    input  logic                          head_pop_i,
    input  logic                          head_return_i
);

  `include "ep_assert.svh"

  localparam int unsigned FitSumW = FitW;

  // queue
  desc_index_t [AperPlaces-1:0] entries_q;
  logic [AperPlacePtrW-1:0] head_ptr_q;
  logic [AperCountW-1:0] queued_q;
  logic [AperCountW-1:0] queued_d;
  logic [AperPlaceW-1:0] owed_q;
  logic [AperPlaceW-1:0] owed_d;
  logic kept_q;
  logic kept_d;
  logic [AperPlaceW-1:0] held;
  logic [AperPlacePtrW-1:0] tail_ptr;
  logic head_flushed;
  logic head_spared;
  logic push;

  // head
  head_state_e head_state_q;
  head_state_e head_state_d;
  snapshot_t head_snap_q;
  logic [SpanW-1:0] span_q;
  logic never_fits;
  logic [MinorCountW-1:0] wait_ticks_q;
  logic [MinorCountW-1:0] wait_ticks_d;
  logic span_valid;
  logic [SpanW-1:0] span;
  logic head_waiting;
  logic head_active;
  logic timed_out;
  logic decide;
  logic failing;
  logic failed_q;
  outcome_e failed_outcome_q;

  // fit check
  logic [FitSumW-1:0] earliest_q;
  logic [SpanW-1:0] need_q;
  offset_t limit_q;
  logic check_valid_q;
  logic fits_q;
  logic [GapW:0] release_left;
  logic [GapW:0] lead;

  // the head is the oldest entry, flushed or not
  assign held = owed_q + AperPlaceW'(queued_q);
  assign tail_ptr = head_ptr_q + AperPlacePtrW'(held);
  assign push_ready_o = (queued_q < AperCountW'(AperDepth)) && (held < AperPlaceW'(AperPlaces));
  assign push = push_valid_i && push_ready_o;
  assign head_flushed = !kept_q && (owed_q != '0);
  assign head_spared = !head_flushed && (queued_q != '0) && ((head_state_q == HEAD_FLIGHT) || failing);

  // a flush turns every queued entry into an owed skip end at once, except
  // an accepted head or a head that has already failed, which stays queued
  // in front of the owed entries
  always_comb begin
    queued_d = queued_q;
    owed_d   = owed_q;
    kept_d   = kept_q;

    if (flush_i) begin
      if (head_spared) begin
        owed_d   = held - AperPlaceW'(1);
        queued_d = AperCountW'(1);
        kept_d   = (held != AperPlaceW'(1));
      end else begin
        owed_d   = held;
        queued_d = '0;
        kept_d   = 1'b0;
      end
    end

    if (head_pop_i) begin
      if (kept_d || (owed_d == '0)) begin
        queued_d = queued_d - AperCountW'(1);
      end else begin
        owed_d = owed_d - AperPlaceW'(1);
      end
      kept_d = 1'b0;
    end

    if (push) begin
      queued_d = queued_d + AperCountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
      head_ptr_q <= '0;
      queued_q <= '0;
      owed_q <= '0;
      kept_q <= 1'b0;
    end else begin
      if (push) begin
        entries_q[tail_ptr] <= push_index_i;
      end
      if (head_pop_i) begin
        head_ptr_q <= head_ptr_q + AperPlacePtrW'(1);
      end
      queued_q <= queued_d;
      owed_q   <= owed_d;
      kept_q   <= kept_d;
    end
  end

  // head capture and duration
  ep_sched_span u_span (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(capture_valid_i),
      .snap_i (capture_i),
      .valid_o(span_valid),
      .span_o (span)
  );

  always_comb begin
    head_state_d = head_state_q;
    unique case (head_state_q)
      HEAD_EMPTY: begin
        if (held != '0) begin
          head_state_d = HEAD_FETCH;
        end
      end
      HEAD_FETCH: begin
        if (capture_valid_i) begin
          head_state_d = HEAD_SPAN;
        end
      end
      HEAD_SPAN: begin
        if (span_valid) begin
          head_state_d = HEAD_READY;
        end
      end
      HEAD_READY: begin
        if (head_take_i) begin
          head_state_d = HEAD_OFFERED;
        end
      end
      HEAD_OFFERED: begin
        if (head_pop_i) begin
          head_state_d = HEAD_EMPTY;
        end else if (head_fly_i) begin
          head_state_d = HEAD_FLIGHT;
        end
      end
      HEAD_FLIGHT: begin
        if (head_pop_i) begin
          head_state_d = HEAD_EMPTY;
        end else if (head_return_i) begin
          head_state_d = HEAD_READY;
        end
      end
      default: head_state_d = HEAD_EMPTY;
    endcase
  end

  // ticks that passed while the head waited for room
  assign head_waiting = head_state_q inside {HEAD_FETCH, HEAD_SPAN, HEAD_READY};
  assign timed_out = (wait_ticks_q >= minor_count_i);
  assign never_fits = (OffsetW'(span_q) > minor_period_i);

  always_comb begin
    wait_ticks_d = wait_ticks_q;
    if (head_pop_i || head_fly_i) begin
      wait_ticks_d = '0;
    end else if (tick_i && running_i && aper_enable_i && head_waiting && !head_flushed &&
                 (wait_ticks_q != '1)) begin
      wait_ticks_d = wait_ticks_q + MinorCountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_state_q <= HEAD_EMPTY;
      head_snap_q <= '0;
      span_q <= '0;
      wait_ticks_q <= '0;
    end else begin
      head_state_q <= head_state_d;
      if (capture_valid_i) begin
        head_snap_q <= capture_i;
      end
      if (span_valid) begin
        span_q <= span;
      end
      wait_ticks_q <= wait_ticks_d;
    end
  end

  // a head that fails while frames run has ended, so its outcome is kept
  // through a later flush or a stop of the frames until the engine takes it
  assign decide = (head_state_q == HEAD_READY) && !head_flushed && !failed_q && running_i &&
      (never_fits || timed_out);
  assign failing = failed_q || decide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= 1'b0;
      failed_outcome_q <= OUT_OK;
    end else if (head_pop_i) begin
      failed_q <= 1'b0;
    end else if (decide) begin
      failed_q <= 1'b1;
      failed_outcome_q <= never_fits ? OUT_NEVER_FITS : OUT_FIT_TIMEOUT;
    end
  end

  // offer kind of the head
  always_comb begin
    head_kind_o = OFFER_RUN;
    head_outcome_o = OUT_OK;
    if (failed_q) begin
      head_kind_o = OFFER_FAIL;
      head_outcome_o = failed_outcome_q;
    end else if (head_flushed) begin
      head_kind_o = OFFER_SKIP;
      head_outcome_o = OUT_SKIPPED;
    end else if (decide) begin
      head_kind_o = OFFER_FAIL;
      head_outcome_o = never_fits ? OUT_NEVER_FITS : OUT_FIT_TIMEOUT;
    end
  end

  // earliest start plus span against the limit
  assign head_active = head_state_q inside {HEAD_READY, HEAD_OFFERED, HEAD_FLIGHT};
  // gap_left reaches 0 in the decision cycle, one clock before the pins can start
  assign release_left = {1'b0, gap_left_i} + (GapW + 1)'(1);
  assign lead = (release_left > (GapW + 1)'(FitLeadMin)) ? release_left : (GapW + 1)'(FitLeadMin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      earliest_q <= '0;
      need_q <= '0;
      limit_q <= '0;
      check_valid_q <= 1'b0;
      fits_q <= 1'b0;
    end else begin
      earliest_q <= FitSumW'(now_i) + FitSumW'(lead);
      need_q <= (head_kind_o == OFFER_RUN) ? span_q : SpanW'(EndRoom);
      limit_q <= limit_i;
      check_valid_q <= head_active && running_i && limit_known_i && !tick_i;
      fits_q <= check_valid_q && !tick_i && (earliest_q + FitSumW'(need_q) <= FitSumW'(limit_q));
    end
  end

  always_comb begin
    head_go_o = 1'b0;
    if (head_state_q == HEAD_READY) begin
      if (head_flushed || failing) begin
        head_go_o = !running_i || fits_q;
      end else if (!aper_enable_i || (enable_i && !running_i)) begin
        head_go_o = 1'b0;
      end else if (!enable_i) begin
        head_go_o = 1'b1;
      end else begin
        head_go_o = fits_q;
      end
    end
  end

  assign count_o = queued_q;
  assign head_fetch_o = (head_state_q == HEAD_FETCH);
  assign head_index_o = entries_q[head_ptr_q];
  assign head_snap_o = head_snap_q;
  assign head_flushed_o = head_flushed;
  assign head_fits_o = fits_q;

  // queue places and owed skip ends
  `EP_ASSERT(QueuedNotOver_A, queued_q <= AperCountW'(AperDepth))
  `EP_ASSERT(PlacesNotOver_A, held <= AperPlaceW'(AperPlaces))
  `EP_ASSERT(
      KeptBeforeOwed_A,
      kept_q |-> (owed_q != '0) && (queued_q != '0) && (head_state_q inside {HEAD_READY, HEAD_OFFERED, HEAD_FLIGHT}))
  `EP_ASSERT(FlushFreesQueue_A, flush_i && !head_spared && !push |=> (queued_q == '0))
  `EP_ASSERT(
      FlushSparesFlight_A,
      flush_i && head_spared && !head_pop_i && !push |=> (queued_q == AperCountW'(1)) && kept_q == (owed_q != '0))
  `EP_ASSERT(FlushReturnsDepth_A, flush_i && (owed_q == '0) |=> push_ready_o)
  `EP_ASSERT(FlushKeepsPlaces_A, flush_i && !head_pop_i && !push |=> $stable(held))
  `EP_ASSERT(OwedDrainsByPop_A, !flush_i && !(head_pop_i && head_flushed) |=> owed_q == $past
                                (owed_q))
  `EP_ASSERT(OwedPopCounted_A, !flush_i && head_pop_i && head_flushed |=> owed_q == $past(owed_q)
                               - AperPlaceW'(1))
  `EP_ASSERT(OwedOfferedAsSkip_A,
             head_go_o && head_flushed && !failed_q |-> (head_kind_o == OFFER_SKIP))
  `EP_ASSERT(FailedNeverFlushed_A, failed_q |-> !head_flushed)
  `EP_ASSERT(FailedKept_A, failed_q && !head_pop_i |=> failed_q && $stable(failed_outcome_q))
  `EP_ASSERT(FailedOnlyReady_A, failed_q |-> (head_state_q inside {HEAD_READY, HEAD_OFFERED}))

  // head handshake
  `EP_ASSERT(NoPushWhenFull_A, push_valid_i |-> push_ready_o)
  `EP_ASSERT(PopOnlyHead_A, head_pop_i |-> (head_state_q inside {HEAD_OFFERED, HEAD_FLIGHT}))
  `EP_ASSERT(ReturnOnlyFlight_A, head_return_i |-> (head_state_q == HEAD_FLIGHT))
  `EP_ASSERT(FlyOnlyOffered_A, head_fly_i |-> (head_state_q == HEAD_OFFERED))
  `EP_ASSERT(TakeOnlyReady_A, head_take_i |-> head_go_o)
  `EP_ASSERT(HeadNeedsEntry_A, (head_state_q != HEAD_EMPTY) |-> (held != '0))
  `EP_ASSERT(CaptureOnlyFetch_A, capture_valid_i |-> (head_state_q == HEAD_FETCH))
  `EP_ASSERT_KNOWN(QueuedKnown_A, queued_q)
  `EP_ASSERT_KNOWN(OwedKnown_A, owed_q)
  `EP_COVER(QueueFull_C, queued_q == AperCountW'(AperDepth))
  `EP_COVER(FlushFullQueue_C, flush_i && (queued_q == AperCountW'(AperDepth)))
  `EP_COVER(PushWhileOwed_C, push && head_flushed)
  `EP_COVER(PlacesFull_C, !push_ready_o && (queued_q < AperCountW'(AperDepth)))
  `EP_COVER(FlushWithFlight_C, flush_i && head_spared && (queued_q > 1))
  `EP_COVER(FlushSparesFailed_C, flush_i && failing && (queued_q > 1))
  `EP_COVER(FailedWhenFramesStop_C, failed_q && !running_i)
  `EP_COVER(NeverFits_C, head_go_o && (head_outcome_o == OUT_NEVER_FITS))
  `EP_COVER(FitTimeout_C, head_go_o && (head_outcome_o == OUT_FIT_TIMEOUT))
  `EP_COVER(ReturnedToHead_C, head_return_i)

endmodule
