-- message and retry protocol between the scheduler, the retry engine, the
-- sequencer with its encoders and decoders, and remote terminals on two buses

-- Pulses between units travel through one-slot mailboxes. A pulse that finds
-- its slot full, or reaches a unit in a state that does not expect it, is an
-- error. While a pulse is pending only its consumer, the external inputs
-- (tick, ENABLE clear), the scheduler's withdrawal and the encoder start may
-- fire, so two pulses can cross only as they would in one clock cycle.

-- EARLY_DECISION selects an alternative the specification rejects: the
-- no-response decision ignores a confirmation in its own cycle. The model
-- passes with it false and must fail with it true.

const
  EARLY_DECISION: false;
  FRAMES: 2;
  ENTRIES: 1;
  ITEMS: 3;
  APERIODIC: 2;
  MAX_RETRIES: 2;
  MASKS: 2;

type
  item_t: 0..ITEMS-1;
  frame_t: 0..FRAMES;
  position_t: 0..ENTRIES-1;
  bus_t: 0..1;
  attempt_t: 0..MAX_RETRIES+1;
  retries_t: 0..MAX_RETRIES;

  offer_kind_t: enum { OFFER_RUN, OFFER_SKIP };
  outcome_t: enum { OUT_OK, OUT_NO_RESPONSE, OUT_FORMAT, OUT_MSG_ERROR,
                    OUT_BUSY, OUT_SKIPPED };
  trigger_t: enum { TRIG_NO_RESPONSE, TRIG_FORMAT, TRIG_MSG_ERROR, TRIG_BUSY };
  plan_t: enum { RT_GOOD, RT_BUSY, RT_MSG_ERROR, RT_WRONG_ADDRESS, RT_LATE,
                 RT_MUTE, RT_WRONG_BUS, RT_NOISE };
  reply_t: enum { REPLY_GOOD, REPLY_BUSY, REPLY_MSG_ERROR, REPLY_FORMAT };
  status_t: enum { ST_WAITING, ST_OPEN, ST_ENDED };

  retry_state_t: enum { R_IDLE, R_ACCEPTED, R_ARMED, R_ABORTING, R_RUNNING };
  seq_state_t: enum { Q_IDLE, Q_ARMED, Q_TX, Q_WINDOW, Q_RESPONSE };
  line_state_t: enum { L_IDLE, L_ONSET, L_MID_SYNC, L_RECEIVING, L_NOISE };

  policy_t: record
    retries: retries_t;
    alternate_first: boolean;
    mask: array [trigger_t] of boolean;
  end;

  offer_t: record
    valid: boolean;
    item: item_t;
    kind: offer_kind_t;
  end;

  inflight_t: record
    valid: boolean;
    item: item_t;
    withdrawing: boolean;
  end;

  retry_t: record
    state: retry_state_t;
    item: item_t;
    started: boolean;
    attempts: attempt_t;
    bus: bus_t;
    requeue: boolean;
  end;

  seq_t: record
    state: seq_state_t;
    bus: bus_t;
    plan: plan_t;
    deadline_pending: boolean;
  end;

  line_t: record
    state: line_state_t;
    noise: boolean;
    reply: reply_t;
    counts: boolean;
  end;

  end_report_t: record
    valid: boolean;
    item: item_t;
    outcome: outcome_t;
  end;

  done_t: record
    valid: boolean;
    outcome: outcome_t;
  end;

  withdraw_t: record
    valid: boolean;
    requeue: boolean;
  end;

var
  policy: policy_t;

  -- scheduler
  enabled: boolean;
  frame: frame_t;
  list_frame: frame_t;
  list_position: position_t;
  offer: offer_t;
  inflight: inflight_t;
  aperiodic_queued: boolean;

  retry: retry_t;
  seq: seq_t;
  line: array [bus_t] of line_t;
  transmitting: array [bus_t] of boolean;
  late_reply: array [bus_t] of boolean;
  gap_expired: boolean;

  -- pulses
  withdraw: withdraw_t;
  started_to_sched: boolean;
  withdrawn: withdraw_t;
  abort: boolean;
  aborted: boolean;
  started_to_retry: boolean;
  done: done_t;

  -- end reports to the host
  end_report: end_report_t;

  -- checker state
  status: array [item_t] of status_t;
  attempts_seen: attempt_t;

function frame_of(item: item_t): frame_t;
begin
  return item / ENTRIES;
end;

function quiet(): boolean;
begin
  return !withdraw.valid & !started_to_sched & !withdrawn.valid & !abort &
         !aborted & !started_to_retry & !done.valid;
end;

-- the decoder cannot tell noise from a reply until its decision time ends
function hold(bus: bus_t): boolean;
begin
  return line[bus].state = L_ONSET | line[bus].state = L_MID_SYNC |
         line[bus].state = L_RECEIVING;
end;

function line_arriving(bus: bus_t): boolean;
begin
  return line[bus].state != L_IDLE & line[bus].state != L_NOISE & !line[bus].noise;
end;

function finished(): boolean;
begin
  return quiet() & !offer.valid & !inflight.valid & !aperiodic_queued &
         retry.state = R_IDLE & seq.state = Q_IDLE & !end_report.valid &
         (!enabled | frame = FRAMES) &
         !(list_frame < FRAMES & (list_frame <= frame | (enabled & list_frame = frame + 1)));
end;

function trigger_of(outcome: outcome_t): trigger_t;
begin
  switch outcome
  case OUT_NO_RESPONSE: return TRIG_NO_RESPONSE;
  case OUT_FORMAT: return TRIG_FORMAT;
  case OUT_MSG_ERROR: return TRIG_MSG_ERROR;
  else return TRIG_BUSY;
  end;
end;

function outcome_of(reply: reply_t): outcome_t;
begin
  switch reply
  case REPLY_GOOD: return OUT_OK;
  case REPLY_BUSY: return OUT_BUSY;
  case REPLY_MSG_ERROR: return OUT_MSG_ERROR;
  else return OUT_FORMAT;
  end;
end;

-- bus of attempt n (from 1) as the policy defines it
function policy_bus(first: bus_t; n: attempt_t): bus_t;
begin
  if n = 1 then return first; end;
  if policy.alternate_first then
    return (first + n - 1) % 2;
  else
    return (first + n - 2) % 2;
  end;
end;

procedure clear_offer();
begin
  offer.valid := false;
  undefine offer.item;
  undefine offer.kind;
end;

procedure clear_inflight();
begin
  inflight.valid := false;
  undefine inflight.item;
  undefine inflight.withdrawing;
end;

procedure clear_retry();
begin
  retry.state := R_IDLE;
  undefine retry.item;
  undefine retry.started;
  undefine retry.attempts;
  undefine retry.bus;
  undefine retry.requeue;
  undefine attempts_seen;
end;

procedure clear_seq();
begin
  seq.state := Q_IDLE;
  undefine seq.bus;
  undefine seq.plan;
end;

procedure clear_line(bus: bus_t);
begin
  line[bus].state := L_IDLE;
  undefine line[bus].noise;
  undefine line[bus].reply;
  undefine line[bus].counts;
end;

procedure send_end(item: item_t; outcome: outcome_t);
begin
  assert !end_report.valid "end report overwritten";
  end_report.valid := true;
  end_report.item := item;
  end_report.outcome := outcome;
end;

procedure send_done(outcome: outcome_t);
begin
  assert !done.valid "done pulse lost";
  done.valid := true;
  done.outcome := outcome;
  if seq.plan = RT_LATE then
    late_reply[seq.bus] := true;
  end;
  clear_seq();
end;

procedure send_withdrawn(requeue: boolean);
begin
  assert !withdrawn.valid "withdrawn pulse lost";
  withdrawn.valid := true;
  withdrawn.requeue := requeue;
end;

procedure restart_gap();
begin
  gap_expired := false;
end;

-- policy and start

-- two trigger masks, so every trigger is both on and off in some run
ruleset retries: retries_t; alternate: boolean; mask: 0..MASKS-1 do
startstate "reset"
begin
  policy.retries := retries;
  policy.alternate_first := alternate;
  policy.mask[TRIG_NO_RESPONSE] := mask = 0;
  policy.mask[TRIG_FORMAT] := mask = 1;
  policy.mask[TRIG_MSG_ERROR] := mask = 0;
  policy.mask[TRIG_BUSY] := mask = 1;

  enabled := true;
  frame := 0;
  list_frame := 0;
  list_position := 0;
  clear_offer();
  clear_inflight();
  aperiodic_queued := true;

  clear_retry();
  clear_seq();
  seq.deadline_pending := false;
  for b: bus_t do
    clear_line(b);
    transmitting[b] := false;
    late_reply[b] := false;
  end;
  gap_expired := true;

  withdraw.valid := false;
  undefine withdraw.requeue;
  started_to_sched := false;
  withdrawn.valid := false;
  undefine withdrawn.requeue;
  abort := false;
  aborted := false;
  started_to_retry := false;
  done.valid := false;
  undefine done.outcome;
  end_report.valid := false;
  undefine end_report.item;
  undefine end_report.outcome;

  for i: item_t do
    status[i] := ST_WAITING;
  end;
  status[APERIODIC] := ST_OPEN;
end;
end;

-- scheduler

rule "tick"
  enabled & frame < FRAMES
==>
begin
  frame := frame + 1;
end;

rule "enable clear"
  enabled
==>
begin
  enabled := false;
end;

-- the list walk runs ahead into the next frame once the current one is
-- exhausted, entries of a past frame or of a disabled frame go out as skips
rule "offer scheduled entry"
  quiet() & !offer.valid & list_frame < FRAMES &
  (list_frame <= frame | (enabled & list_frame = frame + 1))
==>
var item: item_t;
begin
  item := list_frame * ENTRIES + list_position;
  assert status[item] = ST_WAITING "entry offered twice";
  status[item] := ST_OPEN;
  offer.valid := true;
  offer.item := item;
  if enabled & list_frame >= frame then
    offer.kind := OFFER_RUN;
  else
    offer.kind := OFFER_SKIP;
  end;
  if list_position = ENTRIES - 1 then
    list_position := 0;
    list_frame := list_frame + 1;
  else
    list_position := list_position + 1;
  end;
end;

-- the fit check is not modelled, the head may be offered whenever the
-- offer register is free
rule "offer aperiodic head"
  quiet() & !offer.valid & aperiodic_queued
==>
begin
  aperiodic_queued := false;
  offer.valid := true;
  offer.item := APERIODIC;
  offer.kind := OFFER_RUN;
end;

rule "withdraw stale entry"
  inflight.valid & !inflight.withdrawing & inflight.item != APERIODIC &
  (frame_of(inflight.item) < frame | !enabled)
==>
begin
  assert !withdraw.valid "withdraw pulse lost";
  withdraw.valid := true;
  withdraw.requeue := false;
  inflight.withdrawing := true;
end;

rule "withdraw aperiodic that no longer fits"
  inflight.valid & !inflight.withdrawing & inflight.item = APERIODIC & enabled
==>
begin
  assert !withdraw.valid "withdraw pulse lost";
  withdraw.valid := true;
  withdraw.requeue := true;
  inflight.withdrawing := true;
end;

rule "scheduler takes started"
  started_to_sched
==>
begin
  started_to_sched := false;
  if !inflight.valid then
    error "started with no message in flight";
  end;
  clear_inflight();
end;

rule "scheduler takes withdrawn"
  withdrawn.valid & !started_to_sched
==>
begin
  if !inflight.valid then
    error "withdrawn with no message in flight";
  end;
  if !inflight.withdrawing then
    error "withdrawn without a withdraw";
  end;
  if withdrawn.requeue then
    aperiodic_queued := true;
  end;
  withdrawn.valid := false;
  undefine withdrawn.requeue;
  clear_inflight();
end;

-- retry engine

rule "retry accepts offer"
  quiet() & offer.valid & retry.state = R_IDLE & !end_report.valid
==>
begin
  if offer.kind = OFFER_SKIP then
    send_end(offer.item, OUT_SKIPPED);
  else
    assert !inflight.valid "second message accepted before the first resolved";
    inflight.valid := true;
    inflight.item := offer.item;
    inflight.withdrawing := false;
    cover offer.item != APERIODIC & frame_of(offer.item) > frame "lookahead accepted before its tick";
    retry.state := R_ACCEPTED;
    retry.item := offer.item;
    retry.started := false;
    retry.attempts := 0;
    retry.bus := 0;
    retry.requeue := false;
    attempts_seen := 0;
  end;
  clear_offer();
end;

rule "retry arms attempt"
  quiet() & retry.state = R_ACCEPTED & seq.state = Q_IDLE
==>
begin
  retry.state := R_ARMED;
  seq.state := Q_ARMED;
  seq.bus := retry.bus;
end;

rule "retry takes withdraw"
  withdraw.valid & !started_to_retry
==>
var requeue: boolean;
begin
  requeue := withdraw.requeue;
  withdraw.valid := false;
  undefine withdraw.requeue;
  switch retry.state
  case R_IDLE:
    error "withdraw with no message accepted";
  case R_ABORTING:
    error "second withdraw";
  case R_ACCEPTED:
    if !retry.started then
      send_withdrawn(requeue);
      if !requeue then
        send_end(retry.item, OUT_SKIPPED);
      end;
      clear_retry();
    end;
  case R_ARMED:
    if !retry.started then
      assert !abort "abort pulse lost";
      abort := true;
      retry.requeue := requeue;
      retry.state := R_ABORTING;
    end;
  case R_RUNNING:
    -- the start won in the same cycle
    cover true "withdraw meets the start";
  end;
end;

rule "retry takes started"
  started_to_retry
==>
begin
  started_to_retry := false;
  if retry.state != R_ARMED & retry.state != R_ABORTING then
    error "started in an unexpected state";
  end;
  retry.attempts := retry.attempts + 1;
  retry.state := R_RUNNING;
  if !retry.started then
    retry.started := true;
    assert !started_to_sched "started pulse lost";
    started_to_sched := true;
  end;
end;

rule "retry takes aborted"
  aborted & !started_to_retry
==>
begin
  aborted := false;
  if retry.state != R_ABORTING then
    error "aborted in an unexpected state";
  end;
  send_withdrawn(retry.requeue);
  if !retry.requeue then
    send_end(retry.item, OUT_SKIPPED);
  end;
  cover retry.requeue "armed aperiodic requeued";
  cover !retry.requeue "armed entry withdrawn";
  clear_retry();
end;

rule "retry takes done"
  done.valid & !started_to_retry
==>
var outcome: outcome_t;
begin
  outcome := done.outcome;
  done.valid := false;
  undefine done.outcome;
  if retry.state != R_RUNNING then
    error "done in an unexpected state";
  end;
  if outcome = OUT_OK then
    send_end(retry.item, outcome);
    clear_retry();
  elsif policy.mask[trigger_of(outcome)] & retry.attempts <= policy.retries then
    if policy.alternate_first | retry.attempts > 1 then
      retry.bus := 1 - retry.bus;
    end;
    retry.state := R_ACCEPTED;
  else
    send_end(retry.item, outcome);
    clear_retry();
  end;
end;

-- host

rule "host takes end report"
  end_report.valid
==>
begin
  assert status[end_report.item] = ST_OPEN "entry ended twice or before it was offered";
  status[end_report.item] := ST_ENDED;
  end_report.valid := false;
  undefine end_report.item;
  undefine end_report.outcome;
end;

-- sequencer, encoders and decoders

rule "gap expires"
  !gap_expired & !seq.deadline_pending
==>
begin
  gap_expired := true;
end;

-- the start target is not modelled, so a start may come at any point after
-- arming, and an abort in the same cycle loses to it
rule "encoder starts"
  seq.state = Q_ARMED & gap_expired & !seq.deadline_pending &
  !hold(0) & !hold(1) & !started_to_retry
==>
begin
  assert !transmitting[0] & !transmitting[1] "second transmitter";
  assert !line_arriving(0) & !line_arriving(1) "start while a reply is arriving";
  assert attempts_seen < policy.retries + 1 "more attempts than the policy allows";
  attempts_seen := attempts_seen + 1;
  assert seq.bus = policy_bus(0, attempts_seen) "attempt on the wrong bus";
  cover attempts_seen = MAX_RETRIES + 1 & seq.bus = 0 "last attempt back on the first bus";
  transmitting[seq.bus] := true;
  started_to_retry := true;
  seq.state := Q_TX;
end;

rule "sequencer takes abort"
  abort
==>
begin
  abort := false;
  switch seq.state
  case Q_ARMED:
    assert !aborted "aborted pulse lost";
    aborted := true;
    clear_seq();
  case Q_TX:
    -- the start won in the same cycle
    cover true "abort meets the start";
  else
    error "abort in an unexpected state";
  end;
end;

ruleset plan: plan_t do
rule "transmission ends"
  quiet() & seq.state = Q_TX
==>
begin
  transmitting[seq.bus] := false;
  restart_gap();
  seq.deadline_pending := true;
  seq.plan := plan;
  seq.state := Q_WINDOW;
end;
end;

rule "deadline"
  quiet() & seq.deadline_pending
==>
begin
  seq.deadline_pending := false;
  restart_gap();
end;

-- a sync with mid-sync at or before the deadline is confirmed no later than
-- the no-response decision, which therefore waits for it
rule "no response decided"
  quiet() & seq.state = Q_WINDOW & !seq.deadline_pending &
  (EARLY_DECISION | !(line[seq.bus].state = L_MID_SYNC & line[seq.bus].counts))
==>
begin
  send_done(OUT_NO_RESPONSE);
end;

ruleset bus: bus_t do

  -- a reply starts inside the window, its mid-sync may still fall after
  -- the deadline, which makes it late
  rule "reply onset"
    quiet() & seq.state = Q_WINDOW & seq.deadline_pending & line[bus].state = L_IDLE &
    ((bus = seq.bus & (seq.plan = RT_GOOD | seq.plan = RT_BUSY |
                       seq.plan = RT_MSG_ERROR | seq.plan = RT_WRONG_ADDRESS |
                       seq.plan = RT_NOISE)) |
     (bus != seq.bus & seq.plan = RT_WRONG_BUS))
  ==>
  begin
    line[bus].state := L_ONSET;
    line[bus].noise := seq.plan = RT_NOISE;
    switch seq.plan
    case RT_GOOD, RT_WRONG_BUS:
      line[bus].reply := REPLY_GOOD;
    case RT_BUSY:
      line[bus].reply := REPLY_BUSY;
    case RT_MSG_ERROR:
      line[bus].reply := REPLY_MSG_ERROR;
    case RT_WRONG_ADDRESS:
      line[bus].reply := REPLY_FORMAT;
    end;
    seq.plan := RT_MUTE;
  end;

  -- a late reply starts after the deadline and may outlive its attempt,
  -- its onset during the own transmission is blanked
  rule "late reply onset"
    quiet() & line[bus].state = L_IDLE & !transmitting[bus] &
    (late_reply[bus] |
     (seq.state = Q_WINDOW & !seq.deadline_pending & seq.bus = bus & seq.plan = RT_LATE))
  ==>
  begin
    line[bus].state := L_ONSET;
    line[bus].noise := false;
    line[bus].reply := REPLY_GOOD;
    if late_reply[bus] then
      late_reply[bus] := false;
    else
      seq.plan := RT_MUTE;
    end;
  end;

  rule "late reply never comes"
    quiet() & late_reply[bus]
  ==>
  begin
    late_reply[bus] := false;
  end;

  rule "mid-sync"
    quiet() & line[bus].state = L_ONSET & !line[bus].noise
  ==>
  begin
    line[bus].state := L_MID_SYNC;
    line[bus].counts := seq.state = Q_WINDOW & seq.bus = bus & seq.deadline_pending;
    if !line[bus].counts then
      undefine line[bus].reply;
    end;
  end;

  rule "no sync formed"
    quiet() & line[bus].state = L_ONSET & line[bus].noise
  ==>
  begin
    line[bus].state := L_NOISE;
  end;

  rule "noise ends"
    quiet() & line[bus].state = L_NOISE
  ==>
  begin
    clear_line(bus);
  end;

  rule "sync confirmed"
    quiet() & line[bus].state = L_MID_SYNC
  ==>
  begin
    line[bus].state := L_RECEIVING;
    if line[bus].counts then
      assert seq.state = Q_WINDOW & seq.bus = bus "counted reply without its attempt";
      seq.state := Q_RESPONSE;
    end;
  end;

  rule "reply ends"
    quiet() & line[bus].state = L_RECEIVING
  ==>
  begin
    restart_gap();
    if line[bus].counts then
      assert seq.state = Q_RESPONSE "reply end without its attempt";
      send_done(outcome_of(line[bus].reply));
    end;
    clear_line(bus);
  end;

end;

-- properties

invariant "one transmitter"
  !(transmitting[0] & transmitting[1]);

invariant "every entry ends exactly once"
  finished() ->
  forall i: item_t do
    status[i] != ST_OPEN & (frame_of(i) <= frame & frame_of(i) < FRAMES -> status[i] = ST_ENDED)
  end;

cover "retry held by a reply on the other bus"
  seq.state = Q_ARMED & gap_expired & !seq.deadline_pending & !started_to_retry &
  line[1 - seq.bus].state = L_RECEIVING;

cover "noise hold on the retry bus"
  seq.state = Q_ARMED & line[seq.bus].state = L_ONSET & line[seq.bus].noise;

cover "mid-sync before the deadline, confirmation after it"
  seq.state = Q_WINDOW & !seq.deadline_pending &
  line[seq.bus].state = L_MID_SYNC & line[seq.bus].counts;

cover "entry of a past frame skipped"
  offer.valid & offer.kind = OFFER_SKIP & enabled;

liveness "every run can finish"
  finished();
