module ep_sched
  import ep_common_pkg::*;
  import ep_pkg::*;
  import ep_sched_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  chip_time_t                      time_i,
    input  logic                            sync_i,
    input  sched_cfg_t                      cfg_i,
    input  timing_t                         timing_i,
    input  policy_table_t                   policies_i,
    output frame_t                          frame_o,
    output logic          [MinorIndexW-1:0] minor_index_o,
    input  logic                            push_valid_i,
    input  desc_index_t                     push_index_i,
    output logic                            push_ready_o,
    input  logic                            flush_i,
    output logic          [ AperCountW-1:0] aper_count_o,
    output logic                            offer_valid_o,
    output offer_t                          offer_o,
    input  logic                            offer_ready_i,
    output logic                            withdraw_o,
    output logic                            withdraw_requeue_o,
    input  logic                            retry_busy_i,
    input  logic                            started_i,
    input  logic                            withdrawn_i,
    input  logic          [       GapW-1:0] gap_left_i,
    input  logic                            hold_i,
    output ram_req_t                        ram_req_o,
    input  ram_rsp_t                        ram_rsp_i,
    output logic                            event_valid_o,
    output event_t                          event_o,
    input  logic                            event_ready_i
);

  `include "ep_assert.svh"

  localparam int unsigned LatenessW = OffsetW + 2;
  localparam int unsigned AcceptLead = 64;

  // frame time base
  frame_t frame;
  logic tick;
  logic running;
  epoch_t epoch;
  logic [EpochCount-1:0] run_first;
  logic [MinorIndexW-1:0] minor;
  offset_t minor_period;

  // list walker and lookahead slot
  logic slot_valid;
  sched_entry_t slot;
  logic slot_take;
  logic slot_pop;
  logic slot_held_q;
  logic slot_held_d;
  logic slot_ordered_q;
  walk_state_e walk_state;
  epoch_t walk_epoch;
  logic [MinorIndexW-1:0] walk_minor;
  logic walk_ahead;
  logic walk_live;

  // aperiodic queue
  logic head_fetch;
  desc_index_t head_index;
  logic head_capture;
  snapshot_t capture;
  logic head_go;
  offer_e head_kind;
  outcome_e head_outcome;
  snapshot_t head_snap;
  logic head_flushed;
  logic head_fits;
  logic head_take;
  logic head_fly;
  logic head_pop;
  logic head_return;

  // fit limit
  entry_class_e slot_class;
  entry_class_e walk_class;
  logic limit_known;
  offset_t limit;

  // offer held until taken
  logic offer_valid_q;
  logic offer_valid_d;
  offer_t offer_q;
  offer_t offer_d;
  logic offer_aperiodic_q;
  logic offer_aperiodic_d;
  epoch_t offer_epoch_q;
  epoch_t offer_epoch_d;
  offset_t offer_offset_q;
  offset_t offer_offset_d;
  logic offer_out_of_order_q;
  logic offer_out_of_order_d;
  logic offer_logged_q;
  logic offer_logged_d;
  logic offer_drop_q;
  logic offer_drop_d;

  // accepted message that has not started
  logic flight_q;
  logic flight_d;
  logic flight_first_q;
  logic flight_first_d;
  logic flight_aperiodic_q;
  logic flight_aperiodic_d;
  epoch_t flight_epoch_q;
  epoch_t flight_epoch_d;
  offset_t flight_offset_q;
  offset_t flight_offset_d;
  logic flight_out_of_order_q;
  logic flight_out_of_order_d;
  logic flight_drop_q;
  logic flight_drop_d;
  desc_index_t flight_index_q;
  desc_index_t flight_index_d;
  logic flight_bus_q;
  logic flight_bus_d;
  logic started_q;
  logic started_d;
  logic withdraw_q;
  logic withdraw_d;
  logic requeue_q;
  logic requeue_d;
  logic withdraw_wait_q;
  logic withdraw_wait_d;
  logic requeue_wait_q;
  logic requeue_wait_d;

  // events
  logic overrun_valid_q;
  logic overrun_valid_d;
  event_t overrun_event_q;
  event_t overrun_event_d;
  logic late_valid_q;
  logic late_valid_d;
  event_t late_event_q;
  event_t late_event_d;
  logic order_valid_q;
  logic order_valid_d;
  event_t order_event_q;
  event_t order_event_d;
  logic event_valid_q;
  logic event_valid_d;
  event_t event_q;
  event_t event_d;

  logic accept;
  logic idle;
  logic sched_skip;
  logic sched_due;
  logic sched_yield;
  offset_t slot_start;
  logic sched_run;
  entry_class_e offer_class;
  entry_class_e flight_class;
  logic [OffsetW:0] frame_length_q;
  logic [LatenessW-1:0] start_frame_time;
  logic [LatenessW-1:0] lateness;
  logic late;
  logic overrun;
  logic ended_unstarted;

  ep_sched_timer u_timer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .sync_i        (sync_i),
      .cfg_i         (cfg_i),
      .walk_ahead_i  (walk_ahead),
      .walk_minor_i  (walk_minor),
      .frame_o       (frame),
      .tick_o        (tick),
      .running_o     (running),
      .epoch_o       (epoch),
      .run_first_o   (run_first),
      .minor_o       (minor),
      .minor_period_o(minor_period)
  );

  ep_sched_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .epoch_i       (epoch),
      .run_first_i   (run_first),
      .running_i     (running),
      .enable_i      (cfg_i.enable),
      .minor_i       (minor),
      .minor_count_i (cfg_i.minor_count),
      .timing_i      (timing_i),
      .policies_i    (policies_i),
      .slot_valid_o  (slot_valid),
      .slot_o        (slot),
      .slot_take_i   (slot_pop),
      .walk_state_o  (walk_state),
      .walk_epoch_o  (walk_epoch),
      .walk_minor_o  (walk_minor),
      .head_fetch_i  (head_fetch),
      .head_index_i  (head_index),
      .head_capture_o(head_capture),
      .capture_o     (capture),
      .ram_req_o     (ram_req_o),
      .ram_rsp_i     (ram_rsp_i)
  );

  ep_sched_aper u_aper (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (push_valid_i),
      .push_index_i   (push_index_i),
      .push_ready_o   (push_ready_o),
      .flush_i        (flush_i),
      .count_o        (aper_count_o),
      .aper_enable_i  (cfg_i.aper_enable),
      .enable_i       (cfg_i.enable),
      .running_i      (running),
      .tick_i         (tick),
      .minor_count_i  (cfg_i.minor_count),
      .minor_period_i (minor_period),
      .now_i          (frame.now),
      .gap_left_i     (gap_left_i),
      .limit_known_i  (limit_known),
      .limit_i        (limit),
      .head_fetch_o   (head_fetch),
      .head_index_o   (head_index),
      .capture_valid_i(head_capture),
      .capture_i      (capture),
      .head_go_o      (head_go),
      .head_kind_o    (head_kind),
      .head_outcome_o (head_outcome),
      .head_snap_o    (head_snap),
      .head_flushed_o (head_flushed),
      .head_fits_o    (head_fits),
      .head_take_i    (head_take),
      .head_fly_i     (head_fly),
      .head_pop_i     (head_pop),
      .head_return_i  (head_return)
  );

  assign walk_live = walk_state inside {WALK_TABLE, WALK_ENTRY, WALK_DESC};
  assign walk_ahead = (walk_state != WALK_IDLE) && (walk_epoch == epoch + EpochW'(1));
  assign slot_class = entry_class(slot.epoch, epoch, running, cfg_i.enable);
  assign walk_class = entry_class(walk_epoch, epoch, running, cfg_i.enable);
  assign offer_class = entry_class(offer_epoch_q, epoch, running, cfg_i.enable);
  assign flight_class = entry_class(flight_epoch_q, epoch, running, cfg_i.enable);
  assign slot_start = slot.out_of_order ? '0 : slot.offset;

  // next fixed start of the current frame, or the frame end when none is left
  always_comb begin
    limit_known = 1'b0;
    limit = minor_period;
    if (slot_valid) begin
      if (slot_class == ENTRY_CURRENT) begin
        limit_known = 1'b1;
        limit = slot_start;
      end else if (slot_class == ENTRY_AHEAD) begin
        limit_known = 1'b1;
      end
    end else if ((walk_state == WALK_IDLE) || (walk_class == ENTRY_AHEAD) ||
                 ((walk_class == ENTRY_CURRENT) && (walk_state == WALK_END))) begin
      limit_known = 1'b1;
    end
  end

  // an entry of the current frame waits in the slot until AcceptLead clocks
  // before its start, so an aperiodic head that fits first finds the retry
  // engine free
  // the tick that begins the next frame may come at any time, so an entry of
  // that frame with an offset below the lead is offered at once and is
  // withdrawn back to the slot when a head fits before it; the others wait
  // for the tick
  always_comb begin
    if (slot_class == ENTRY_CURRENT) begin
      sched_due = ({1'b0, frame.now} + (OffsetW + 1)'(AcceptLead) >= {1'b0, slot_start});
    end else begin
      sched_due = (slot_start < OffsetW'(AcceptLead));
    end
  end

  // choice at each idle moment of the retry engine
  assign accept = offer_valid_q && offer_ready_i;
  assign idle = !offer_valid_q && !retry_busy_i && !flight_q;
  assign sched_skip = slot_valid && (slot_class == ENTRY_STALE);
  assign sched_run = slot_valid && (slot_class inside {ENTRY_CURRENT, ENTRY_AHEAD}) && sched_due &&
      !late_valid_q && !order_valid_q;
  assign slot_take = idle && (sched_skip || (sched_run && !head_go));
  assign head_take = idle && !sched_skip && head_go;

  // an offered entry stays in the slot until it starts or ends, so one that
  // yields to an aperiodic head is offered again from there
  assign sched_yield = running && !tick && head_go;

  always_comb begin
    slot_held_d = slot_held_q;
    slot_pop = slot_take && sched_skip;
    if (slot_held_q) begin
      if (slot_valid && (slot_class == ENTRY_DROP)) begin
        slot_held_d = 1'b0;
      end else if (flight_q && (started_i || ended_unstarted || withdrawn_i)) begin
        slot_held_d = 1'b0;
        slot_pop = started_i || ended_unstarted || !requeue_wait_q;
      end
    end
    if (slot_take && !sched_skip) begin
      slot_held_d = 1'b1;
    end
  end

  always_comb begin
    offer_valid_d = offer_valid_q && !offer_ready_i;
    offer_d = offer_q;
    offer_aperiodic_d = offer_aperiodic_q;
    offer_epoch_d = offer_epoch_q;
    offer_offset_d = offer_offset_q;
    offer_out_of_order_d = offer_out_of_order_q;
    offer_logged_d = offer_logged_q;
    offer_drop_d = offer_drop_q;

    if (slot_take) begin
      offer_valid_d = 1'b1;
      offer_d.kind = sched_skip ? OFFER_SKIP : OFFER_RUN;
      offer_d.fail_outcome = sched_skip ? OUT_SKIPPED : OUT_OK;
      offer_d.aperiodic = 1'b0;
      offer_d.index = slot.index;
      offer_d.cfg = slot.snap.cfg;
      offer_d.policy = slot.snap.policy;
      offer_d.timing = slot.snap.timing;
      offer_d.target.asap = 1'b0;
      offer_d.target.frame = slot.epoch[FrameSeqW-1:0];
      offer_d.target.offset = slot_start;
      offer_aperiodic_d = 1'b0;
      offer_epoch_d = slot.epoch;
      offer_offset_d = slot.offset;
      offer_out_of_order_d = slot.out_of_order;
      offer_logged_d = slot_ordered_q;
      offer_drop_d = 1'b0;
    end else if (head_take) begin
      offer_valid_d = 1'b1;
      offer_d.kind = head_kind;
      offer_d.fail_outcome = head_outcome;
      offer_d.aperiodic = 1'b1;
      offer_d.index = head_index;
      offer_d.cfg = head_snap.cfg;
      offer_d.policy = head_snap.policy;
      offer_d.timing = head_snap.timing;
      offer_d.target.asap = 1'b1;
      offer_d.target.frame = '0;
      offer_d.target.offset = '0;
      offer_aperiodic_d = 1'b1;
      offer_epoch_d = epoch;
      offer_offset_d = '0;
      offer_out_of_order_d = 1'b0;
      offer_logged_d = 1'b0;
      offer_drop_d = 1'b0;
    end else if (offer_valid_q && !offer_aperiodic_q && (offer_class == ENTRY_DROP)) begin
      offer_drop_d = 1'b1;
    end
  end

  // a held entry logs out of order at its first acceptance only, and each offer
  // keeps that mark, since a drop clears it from the slot while the offer waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ordered_q <= 1'b0;
    end else if (slot_pop || (slot_valid && (slot_class == ENTRY_DROP))) begin
      slot_ordered_q <= 1'b0;
    end else if (accept && slot_held_q && offer_out_of_order_q) begin
      slot_ordered_q <= 1'b1;
    end
  end

  // message accepted until it starts, is withdrawn or ends unstarted
  // a start in the first cycle of the next frame still counts in its own frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_length_q <= '0;
    end else if (tick) begin
      frame_length_q <= {1'b0, frame.now} + (OffsetW + 1)'(1);
    end
  end

  assign start_frame_time = (flight_epoch_q == epoch) ? LatenessW'(frame.now) :
      LatenessW'(frame_length_q) + LatenessW'(frame.now);
  assign lateness = start_frame_time - LatenessW'(flight_offset_q);
  assign late = !lateness[LatenessW-1] && (lateness > LatenessW'(1));
  assign ended_unstarted = !retry_busy_i && !flight_first_q;

  always_comb begin
    flight_d = flight_q;
    flight_first_d = 1'b0;
    flight_aperiodic_d = flight_aperiodic_q;
    flight_epoch_d = flight_epoch_q;
    flight_offset_d = flight_offset_q;
    flight_out_of_order_d = flight_out_of_order_q;
    flight_drop_d = flight_drop_q;
    flight_index_d = flight_index_q;
    flight_bus_d = flight_bus_q;
    started_d = started_q && retry_busy_i;
    withdraw_d = 1'b0;
    requeue_d = 1'b0;
    withdraw_wait_d = withdraw_wait_q;
    requeue_wait_d = requeue_wait_q;
    head_fly = 1'b0;
    head_pop = 1'b0;
    head_return = 1'b0;

    if (flight_q) begin
      if (started_i) begin
        flight_d = 1'b0;
        withdraw_wait_d = 1'b0;
        started_d = 1'b1;
        head_pop = flight_aperiodic_q;
      end else if (withdrawn_i || ended_unstarted) begin
        flight_d = 1'b0;
        withdraw_wait_d = 1'b0;
        head_pop = flight_aperiodic_q && !(withdrawn_i && requeue_wait_q);
        head_return = flight_aperiodic_q && withdrawn_i && requeue_wait_q;
      end else if (!withdraw_wait_q) begin
        if (flight_aperiodic_q) begin
          if (head_flushed) begin
            withdraw_d = 1'b1;
          end else if (running && (tick || ((hold_i || flight_first_q) && !head_fits))) begin
            // a tick, which may come early, ends the frame the head was fitted to
            withdraw_d = 1'b1;
            requeue_d  = 1'b1;
          end
        end else if (flight_drop_q || (flight_class == ENTRY_DROP)) begin
          withdraw_d = 1'b1;
          requeue_d  = 1'b1;
        end else if (flight_class == ENTRY_STALE) begin
          withdraw_d = 1'b1;
        end else if (slot_held_q && sched_yield) begin
          withdraw_d = 1'b1;
          requeue_d  = 1'b1;
        end
        if (withdraw_d) begin
          withdraw_wait_d = 1'b1;
          requeue_wait_d  = requeue_d;
        end
      end
    end

    if (accept) begin
      started_d = 1'b0;
      if (offer_q.kind == OFFER_RUN) begin
        flight_d = 1'b1;
        flight_first_d = 1'b1;
        flight_aperiodic_d = offer_aperiodic_q;
        flight_epoch_d = offer_epoch_q;
        flight_offset_d = offer_offset_q;
        flight_out_of_order_d = offer_out_of_order_q;
        flight_drop_d = offer_drop_q || (!offer_aperiodic_q && (offer_class == ENTRY_DROP));
        flight_index_d = offer_q.index;
        flight_bus_d = offer_q.cfg.preferred_bus;
        head_fly = offer_aperiodic_q;
      end else begin
        head_pop = offer_aperiodic_q;
      end
    end
  end

  // overrun of the ending frame
  always_comb begin
    overrun = retry_busy_i && (started_q || started_i);
    if (offer_valid_q && !offer_aperiodic_q && (offer_q.kind == OFFER_RUN) &&
        (offer_epoch_q == epoch)) begin
      overrun = 1'b1;
    end
    if (flight_q && !flight_aperiodic_q && (flight_epoch_q == epoch)) begin
      overrun = 1'b1;
    end
    if (slot_valid && (slot.epoch == epoch)) begin
      overrun = 1'b1;
    end
    if (walk_live && (walk_epoch == epoch)) begin
      overrun = 1'b1;
    end
  end

  always_comb begin
    overrun_valid_d = overrun_valid_q;
    overrun_event_d = overrun_event_q;
    late_valid_d = late_valid_q;
    late_event_d = late_event_q;
    order_valid_d = order_valid_q;
    order_event_d = order_event_q;
    event_valid_d = event_valid_q;
    event_d = event_q;

    // next event once the port is free
    if (!event_valid_q || event_ready_i) begin
      event_valid_d = 1'b1;
      if (overrun_valid_q) begin
        event_d = overrun_event_q;
        overrun_valid_d = 1'b0;
      end else if (late_valid_q) begin
        event_d = late_event_q;
        late_valid_d = 1'b0;
      end else if (order_valid_q) begin
        event_d = order_event_q;
        order_valid_d = 1'b0;
      end else begin
        event_valid_d = 1'b0;
      end
    end

    if (tick && running && overrun) begin
      overrun_valid_d = 1'b1;
      overrun_event_d = '{
          code: EV_FRAME_OVERRUN,
          index: '0,
          bus: 1'b0,
          attempt: '0,
          detail: 32'(minor)
      };
    end

    if (flight_q && started_i && !flight_aperiodic_q && !flight_out_of_order_q && late) begin
      late_valid_d = 1'b1;
      late_event_d = '{
          code: EV_LATE_START,
          index: flight_index_q,
          bus: flight_bus_q,
          attempt: '0,
          detail: 32'(lateness[LatenessW-2:0])
      };
    end

    if (accept && (offer_q.kind == OFFER_RUN) && offer_out_of_order_q && !offer_logged_q) begin
      order_valid_d = 1'b1;
      order_event_d = '{
          code: EV_OUT_OF_ORDER,
          index: offer_q.index,
          bus: offer_q.cfg.preferred_bus,
          attempt: '0,
          detail: 32'(offer_offset_q)
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_held_q <= 1'b0;
      offer_valid_q <= 1'b0;
      offer_q <= '0;
      offer_aperiodic_q <= 1'b0;
      offer_epoch_q <= '0;
      offer_offset_q <= '0;
      offer_out_of_order_q <= 1'b0;
      offer_logged_q <= 1'b0;
      offer_drop_q <= 1'b0;
      flight_q <= 1'b0;
      flight_first_q <= 1'b0;
      flight_aperiodic_q <= 1'b0;
      flight_epoch_q <= '0;
      flight_offset_q <= '0;
      flight_out_of_order_q <= 1'b0;
      flight_drop_q <= 1'b0;
      flight_index_q <= '0;
      flight_bus_q <= 1'b0;
      started_q <= 1'b0;
      withdraw_q <= 1'b0;
      requeue_q <= 1'b0;
      withdraw_wait_q <= 1'b0;
      requeue_wait_q <= 1'b0;
      overrun_valid_q <= 1'b0;
      overrun_event_q <= '0;
      late_valid_q <= 1'b0;
      late_event_q <= '0;
      order_valid_q <= 1'b0;
      order_event_q <= '0;
      event_valid_q <= 1'b0;
      event_q <= '0;
    end else begin
      slot_held_q <= slot_held_d;
      offer_valid_q <= offer_valid_d;
      offer_q <= offer_d;
      offer_aperiodic_q <= offer_aperiodic_d;
      offer_epoch_q <= offer_epoch_d;
      offer_offset_q <= offer_offset_d;
      offer_out_of_order_q <= offer_out_of_order_d;
      offer_logged_q <= offer_logged_d;
      offer_drop_q <= offer_drop_d;
      flight_q <= flight_d;
      flight_first_q <= flight_first_d;
      flight_aperiodic_q <= flight_aperiodic_d;
      flight_epoch_q <= flight_epoch_d;
      flight_offset_q <= flight_offset_d;
      flight_out_of_order_q <= flight_out_of_order_d;
      flight_drop_q <= flight_drop_d;
      flight_index_q <= flight_index_d;
      flight_bus_q <= flight_bus_d;
      started_q <= started_d;
      withdraw_q <= withdraw_d;
      requeue_q <= requeue_d;
      withdraw_wait_q <= withdraw_wait_d;
      requeue_wait_q <= requeue_wait_d;
      overrun_valid_q <= overrun_valid_d;
      overrun_event_q <= overrun_event_d;
      late_valid_q <= late_valid_d;
      late_event_q <= late_event_d;
      order_valid_q <= order_valid_d;
      order_event_q <= order_event_d;
      event_valid_q <= event_valid_d;
      event_q <= event_d;
    end
  end

  assign frame_o = frame;
  assign minor_index_o = minor;
  assign offer_valid_o = offer_valid_q;
  assign offer_o = offer_q;
  assign withdraw_o = withdraw_q;
  assign withdraw_requeue_o = requeue_q;
  assign event_valid_o = event_valid_q;
  assign event_o = event_q;

  // frame time of a scheduled offer's start
`ifndef SYNTHESIS
  logic [OffsetW:0] offer_start;
  assign offer_start = {1'b0, offer_o.target.offset} +
      ((offer_class == ENTRY_CURRENT) ? '0 : {1'b0, minor_period});
`endif

  // offers and withdrawal
  `EP_ASSERT(OfferStable_A, offer_valid_o && !offer_ready_i |=> offer_valid_o && $stable(offer_o))
  `EP_ASSERT(OneOfferOutstanding_A, offer_valid_o |-> !flight_q)
  `EP_ASSERT(AcceptMakesBusy_A, accept |=> retry_busy_i)
  `EP_ASSERT(WithdrawOnlyUnstarted_A, withdraw_o |-> flight_q && withdraw_wait_q)
  `EP_ASSERT(RequeueWithWithdraw_A, withdraw_requeue_o |-> withdraw_o)
  `EP_ASSERT(WithdrawnAnswersWithdraw_A, withdrawn_i |-> withdraw_wait_q)
  `EP_ASSERT(StartedOnlyInFlight_A, started_i |-> flight_q)
  `EP_ASSERT(StartOrWithdrawn_A, !(started_i && withdrawn_i))

  // an offered entry keeps the slot until it starts or ends
  `EP_ASSERT(HeldSlotOffered_A, slot_held_q |-> slot_valid && (offer_valid_q || flight_q))
  `EP_ASSERT(HeldSlotIsFlight_A,
             slot_held_q && flight_q |-> !flight_aperiodic_q && (flight_index_q == slot.index)
             && (flight_epoch_q == slot.epoch))
  `EP_ASSERT(NoTakeWhileHeld_A, slot_held_q |-> !slot_take)
  `EP_ASSERT(OrderedOnlyInSlot_A, slot_ordered_q |-> slot_valid && slot.out_of_order)
  `EP_ASSERT(LoggedOfferOutOfOrder_A,
             offer_valid_q && offer_logged_q |-> !offer_aperiodic_q && offer_out_of_order_q)
  `EP_ASSERT(NextFrameOfferShort_A,
             offer_valid_o && !$past(offer_valid_o) && !offer_o.aperiodic
             && (offer_o.kind == OFFER_RUN) && (offer_class == ENTRY_AHEAD)
             |-> (offer_o.target.offset < OffsetW'(AcceptLead)))

  // every captured entry leaves the slot once it has started or ended, or, unbegun, by a drop
  `EP_ASSERT(SlotNotLost_A,
             slot_valid && !slot_pop && (slot_class != ENTRY_DROP) |=> slot_valid && $stable(slot))
  `EP_ASSERT(
      SkipOnlyStale_A,
      offer_valid_o && !offer_o.aperiodic && (offer_o.kind != OFFER_RUN) |-> (offer_class == ENTRY_STALE))
  `EP_ASSERT(ScheduledNeverAsap_A, offer_valid_o && !offer_o.aperiodic |-> !offer_o.target.asap)
  `EP_ASSERT(ScheduledOfferLead_A,
             offer_valid_o && !$past(offer_valid_o) && !offer_o.aperiodic
             && (offer_o.kind == OFFER_RUN) && (offer_class == ENTRY_CURRENT) && !$past(tick)
             |-> ({1'b0, frame.now} + (OffsetW + 1)'(AcceptLead) >= offer_start))
  `EP_ASSERT(
      FrameZeroOfferLead_A,
      !$past(running || tick) && offer_valid_o && !$past(offer_valid_o)
      && !offer_o.aperiodic && (offer_o.kind == OFFER_RUN) |-> (offer_o.target.offset < OffsetW'(AcceptLead)))

  // events
  `EP_ASSERT(EventStable_A, event_valid_o && !event_ready_i |=> event_valid_o && $stable(event_o))
  `EP_ASSERT(OverrunSlotFree_A,
             tick && running && overrun |-> !overrun_valid_q || !event_valid_q || event_ready_i)
  `EP_ASSERT(LateSlotFree_A, flight_q && started_i && late |-> !late_valid_q)

  `EP_ASSERT_KNOWN(OfferValidKnown_A, offer_valid_o)
  `EP_ASSERT_KNOWN(WithdrawKnown_A, withdraw_o)
  `EP_ASSERT_KNOWN(EventValidKnown_A, event_valid_o)
  `EP_ASSERT_KNOWN(PushReadyKnown_A, push_ready_o)

  `EP_COVER(AperiodicBeforeScheduled_C, head_take && slot_valid && (slot_class == ENTRY_CURRENT))
  `EP_COVER(AperiodicBeforeAhead_C,
            head_take && slot_valid && (slot_class == ENTRY_AHEAD) && running)
  `EP_COVER(ScheduledAhead_C, accept && !offer_aperiodic_q && (offer_class == ENTRY_AHEAD))
  `EP_COVER(WithdrawMeetsStart_C, withdraw_o && started_i)
  `EP_COVER(RequeueWithdraw_C, withdraw_requeue_o && flight_aperiodic_q)
  `EP_COVER(YieldToHead_C, withdraw_requeue_o && !flight_aperiodic_q && (flight_class != ENTRY_DROP))
  `EP_COVER(SkipWithdraw_C, withdraw_o && !withdraw_requeue_o && !flight_aperiodic_q)
  `EP_COVER(LateStart_C, late_valid_d && !late_valid_q)
  `EP_COVER(Overrun_C, tick && running && overrun)

endmodule
