-- descriptor capture, acceptance, commit, ping-pong and health read-modify-write,
-- one rule firing per clock cycle

-- Each variant constant selects an alternative that the specification
-- rejects. The model passes with all of them false, and each one alone must
-- fail with the counterexample listed in the models manual.

const
  BUFFER_AT_CAPTURE: false;
  TOGGLE_FROM_SNAPSHOT: false;
  END_TAKEN_BEFORE_RESULT_ROW: false;
  READY_WITHOUT_HEALTH_HANDOVER: false;
  STAGING_DURING_COMMIT: false;
  SNAPSHOT_DURING_UPDATE: false;

  READ_LATENCY: 2;
  STAGE_EMPTY: 0;
  STAGE_LO: 1;
  STAGE_BOTH: 2;

type
  version_t: 0..1;
  gen_t: 0..1;
  delay_t: 0..READ_LATENCY;

  copy_t: enum { SCHEDULED, APERIODIC };
  shadow_state_t: enum { SH_EMPTY, SH_REQUEST, SH_WAIT, SH_FULL };
  message_state_t: enum { M_IDLE, M_RUNNING, M_ENDING };
  health_state_t: enum { H_IDLE, H_UPDATE_READ, H_UPDATE_WAIT, H_WRITE0, H_WRITE1,
                         H_SNAP_READ0, H_SNAP_READ1, H_SNAP_WAIT };
  axi_state_t: enum { AXI_IDLE, AXI_COMMIT, AXI_TOGGLE };
  requester_t: enum { GRANT_NONE, GRANT_SEQ, GRANT_HEALTH, GRANT_SCHED, GRANT_WRITER,
                      GRANT_AXI };

  host_op_t: enum { HOST_NONE, HOST_STAGE_LO, HOST_STAGE_HI, HOST_COMMIT,
                    HOST_FLIP_TOGGLE, HOST_SNAPSHOT, HOST_RESTORE };
  progress_t: enum { RUN_ON, END_GOOD, END_BAD };
  offer_t: enum { OFFER_NONE, OFFER_SCHEDULED, OFFER_APERIODIC };

  config_t: record
    lo: version_t;
    hi: version_t;
    toggle: boolean;
  end;

  shadow_t: record
    state: shadow_state_t;
    delay: delay_t;
    config: config_t;
    buffer: boolean;
  end;

  health_row0_t: record
    demoted: boolean;
    gen: gen_t;
  end;

var
  transmit: boolean;

  -- message ram
  ram_config: config_t;
  ram_current: boolean;
  ram_swap_applied: boolean;
  ram_health0: health_row0_t;
  ram_health1: gen_t;

  -- block flops
  pp_current: boolean;
  pp_swap_applied: boolean;
  pp_toggle: boolean;
  demoted_flop: boolean;
  axi_won_last: boolean;

  -- host registers and the axi write in progress
  staging: config_t;
  axi: axi_state_t;
  commit_intent: config_t;

  -- scheduler shadows
  shadow: array [copy_t] of shadow_t;

  -- retry engine and sequencer
  message: record
    state: message_state_t;
    buffer: boolean;
    good: boolean;
    end_taken: boolean;
    new_current: boolean;
    new_swap_applied: boolean;
  end;
  event_pending: boolean;
  event_good: boolean;

  -- host end writer, it copies the ping-pong flops into the result row
  writer_pending: boolean;

  -- health table
  health: record
    state: health_state_t;
    restore: boolean;
    delay: delay_t;
    good: boolean;
    row0: health_row0_t;
    snap_row1: gen_t;
  end;
  snapshot_request: boolean;
  restore_request: boolean;

  -- host software and checker state
  host_toggle: boolean;
  host_version: version_t;
  host_stage: STAGE_EMPTY..STAGE_BOTH;
  reference0: health_row0_t;
  reference1: gen_t;
  snapshot_expected0: health_row0_t;
  snapshot_expected1: gen_t;
  events_outstanding: boolean;

function health_requests(): boolean;
begin
  return health.state = H_UPDATE_READ | health.state = H_WRITE0 |
         health.state = H_WRITE1 | health.state = H_SNAP_READ0 |
         health.state = H_SNAP_READ1;
end;

-- buffer the host is told it may use: for receive the last complete one,
-- for transmit the idle one once its swap has been applied
function host_may_use(buffer: boolean): boolean;
begin
  if transmit then
    return ram_swap_applied = host_toggle & buffer = !ram_current;
  else
    return buffer = ram_current;
  end;
end;

function health_busy(): boolean;
begin
  return health.state = H_UPDATE_READ | health.state = H_UPDATE_WAIT |
         (health.state = H_WRITE0 | health.state = H_WRITE1) & !health.restore;
end;

function restoring(): boolean;
begin
  return (health.state = H_WRITE0 | health.state = H_WRITE1) & health.restore;
end;

function all_idle(): boolean;
begin
  return message.state = M_IDLE & !event_pending & !writer_pending & axi = AXI_IDLE &
         health.state = H_IDLE & !snapshot_request & !restore_request;
end;

procedure clear_shadow(copy: copy_t);
begin
  shadow[copy].state := SH_EMPTY;
  undefine shadow[copy].delay;
  undefine shadow[copy].config;
  undefine shadow[copy].buffer;
end;

procedure clear_message();
begin
  message.state := M_IDLE;
  undefine message.buffer;
  undefine message.good;
  undefine message.end_taken;
  undefine message.new_current;
  undefine message.new_swap_applied;
end;

procedure clear_health();
begin
  health.state := H_IDLE;
  undefine health.restore;
  undefine health.delay;
  undefine health.good;
  undefine health.row0;
  undefine health.snap_row1;
end;

procedure apply_event(var row0: health_row0_t; good: boolean);
begin
  row0.demoted := !good;
  row0.gen := 1 - row0.gen;
end;

ruleset direction: boolean do
startstate "reset"
begin
  transmit := direction;

  ram_config.lo := 0;
  ram_config.hi := 0;
  ram_config.toggle := false;
  ram_current := false;
  ram_swap_applied := false;
  ram_health0.demoted := false;
  ram_health0.gen := 0;
  ram_health1 := 0;

  pp_current := false;
  pp_swap_applied := false;
  pp_toggle := false;
  demoted_flop := false;
  axi_won_last := false;

  staging.lo := 0;
  staging.hi := 0;
  undefine staging.toggle;
  axi := AXI_IDLE;
  undefine commit_intent;

  for c: copy_t do
    clear_shadow(c);
  end;
  clear_message();
  event_pending := false;
  undefine event_good;
  writer_pending := false;

  clear_health();
  snapshot_request := false;
  restore_request := false;

  host_toggle := false;
  host_version := 0;
  host_stage := STAGE_EMPTY;
  reference0 := ram_health0;
  reference1 := ram_health1;
  undefine snapshot_expected0;
  undefine snapshot_expected1;
  events_outstanding := false;
end;
end;

ruleset host_op: host_op_t; seq_uses_ram: boolean; progress: progress_t;
        offer: offer_t do
rule "clock"
  -- inputs that do not apply in this cycle are pinned to one value
  (seq_uses_ram -> message.state = M_RUNNING) &
  (progress != RUN_ON -> message.state = M_RUNNING) &
  (offer = OFFER_SCHEDULED -> shadow[SCHEDULED].state = SH_FULL) &
  (offer = OFFER_APERIODIC -> shadow[APERIODIC].state = SH_FULL) &
  (offer != OFFER_NONE -> message.state = M_IDLE & !health_busy()) &
  (host_op = HOST_STAGE_LO -> host_stage = STAGE_EMPTY & axi != AXI_TOGGLE &
                              (axi != AXI_COMMIT | STAGING_DURING_COMMIT)) &
  (host_op = HOST_STAGE_HI -> host_stage = STAGE_LO & axi != AXI_TOGGLE &
                              (axi != AXI_COMMIT | STAGING_DURING_COMMIT)) &
  (host_op = HOST_COMMIT -> host_stage = STAGE_BOTH & axi = AXI_IDLE) &
  (host_op = HOST_FLIP_TOGGLE -> host_stage = STAGE_EMPTY & axi = AXI_IDLE & transmit &
                                 ram_swap_applied = host_toggle) &
  (host_op = HOST_SNAPSHOT -> !snapshot_request & !restore_request) &
  (host_op = HOST_RESTORE -> !snapshot_request & !restore_request)
==>
var
  grant: requester_t;
  block_grant: requester_t;
  sched_copy: copy_t;
  accept: copy_t;
begin

  -- ram arbiter
  block_grant := GRANT_NONE;
  if seq_uses_ram then
    block_grant := GRANT_SEQ;
  elsif health_requests() then
    block_grant := GRANT_HEALTH;
  elsif shadow[SCHEDULED].state = SH_REQUEST | shadow[APERIODIC].state = SH_REQUEST then
    block_grant := GRANT_SCHED;
  elsif writer_pending then
    block_grant := GRANT_WRITER;
  end;
  if axi != AXI_IDLE & (block_grant = GRANT_NONE | !axi_won_last) then
    grant := GRANT_AXI;
  else
    grant := block_grant;
  end;
  if axi != AXI_IDLE & block_grant != GRANT_NONE then
    axi_won_last := grant = GRANT_AXI;
  end;

  -- scheduler capture pipeline
  for c: copy_t do
    if shadow[c].state = SH_WAIT then
      if shadow[c].delay = 1 then
        shadow[c].state := SH_FULL;
        undefine shadow[c].delay;
        assert shadow[c].config.lo = shadow[c].config.hi "capture saw a torn configuration";
        undefine shadow[c].config.lo;
        undefine shadow[c].config.hi;
        if !TOGGLE_FROM_SNAPSHOT & !BUFFER_AT_CAPTURE then
          undefine shadow[c].config.toggle;
        end;
      else
        shadow[c].delay := shadow[c].delay - 1;
      end;
    end;
  end;
  if grant = GRANT_SCHED then
    if shadow[SCHEDULED].state = SH_REQUEST then
      sched_copy := SCHEDULED;
    else
      sched_copy := APERIODIC;
    end;
    shadow[sched_copy].state := SH_WAIT;
    shadow[sched_copy].delay := READ_LATENCY;
    shadow[sched_copy].config := ram_config;
    if BUFFER_AT_CAPTURE then
      if transmit then
        shadow[sched_copy].buffer := pp_current != (ram_config.toggle != pp_swap_applied);
      else
        shadow[sched_copy].buffer := !pp_current;
      end;
    end;
  end;

  -- axi writes to the configuration row
  if grant = GRANT_AXI then
    cover shadow[SCHEDULED].state = SH_FULL & shadow[APERIODIC].state = SH_WAIT
      "configuration write between the two captures";
    cover block_grant != GRANT_NONE "configuration write wins over the block";
    if axi = AXI_COMMIT then
      assert staging = commit_intent "commit wrote other words than were committed";
      ram_config := staging;
      undefine staging.toggle;
    else
      ram_config.toggle := !ram_config.toggle;
    end;
    pp_toggle := ram_config.toggle;
    axi := AXI_IDLE;
    undefine commit_intent;
  end;

  -- host end writer
  if grant = GRANT_WRITER then
    ram_current := pp_current;
    ram_swap_applied := pp_swap_applied;
    writer_pending := false;
    if !END_TAKEN_BEFORE_RESULT_ROW then
      message.end_taken := true;
    end;
  end;

  -- health table, one operation at a time
  switch health.state
  case H_UPDATE_READ:
    if grant = GRANT_HEALTH then
      health.row0 := ram_health0;
      health.state := H_UPDATE_WAIT;
      health.delay := READ_LATENCY;
    end;
  case H_UPDATE_WAIT:
    if health.delay = 1 then
      undefine health.delay;
      apply_event(health.row0, health.good);
      health.state := H_WRITE0;
    else
      health.delay := health.delay - 1;
    end;
  case H_WRITE0:
    if grant = GRANT_HEALTH then
      ram_health0 := health.row0;
      health.state := H_WRITE1;
    end;
  case H_WRITE1:
    if grant = GRANT_HEALTH then
      ram_health1 := health.row0.gen;
      demoted_flop := health.row0.demoted;
      if health.restore then
        restore_request := false;
      else
        events_outstanding := false;
      end;
      clear_health();
    end;
  case H_SNAP_READ0:
    if grant = GRANT_HEALTH then
      health.row0 := ram_health0;
      health.state := H_SNAP_READ1;
    end;
  case H_SNAP_READ1:
    if grant = GRANT_HEALTH then
      health.snap_row1 := ram_health1;
      health.state := H_SNAP_WAIT;
      health.delay := READ_LATENCY;
    end;
  case H_SNAP_WAIT:
    if health.delay = 1 then
      assert health.row0.gen = health.snap_row1 "torn snapshot";
      assert health.row0 = snapshot_expected0 & health.snap_row1 = snapshot_expected1
        "snapshot differs from the entry at its turn";
      undefine snapshot_expected0;
      undefine snapshot_expected1;
      snapshot_request := false;
      clear_health();
    else
      health.delay := health.delay - 1;
    end;
  case H_IDLE:
    -- pick the next operation below
  end;

  -- the variant serves a snapshot beside an update between its two writes
  if SNAPSHOT_DURING_UPDATE & snapshot_request & health.state = H_WRITE1 & !health.restore then
    assert ram_health0.gen = ram_health1 "torn snapshot";
    snapshot_request := false;
  end;

  -- retry engine hands over the end report and the health event
  if message.state = M_ENDING & !message.end_taken & !writer_pending &
     grant != GRANT_WRITER then
    writer_pending := true;
    pp_current := message.new_current;
    pp_swap_applied := message.new_swap_applied;
    if END_TAKEN_BEFORE_RESULT_ROW then
      message.end_taken := true;
    end;
  end;
  cover event_pending & (health.state = H_SNAP_READ1 | restoring())
    "health event waits behind a snapshot or restore";
  if event_pending & health.state = H_IDLE then
    event_pending := false;
    health.state := H_UPDATE_READ;
    health.restore := false;
    health.good := event_good;
    undefine event_good;
    apply_event(reference0, health.good);
    reference1 := reference0.gen;
  elsif health.state = H_IDLE & restore_request then
    health.state := H_WRITE0;
    health.restore := true;
    health.row0.demoted := false;
    health.row0.gen := 1 - reference0.gen;
    reference0 := health.row0;
    reference1 := health.row0.gen;
  elsif health.state = H_IDLE & snapshot_request then
    health.state := H_SNAP_READ0;
    snapshot_expected0 := reference0;
    snapshot_expected1 := reference1;
  end;
  if message.state = M_ENDING & message.end_taken &
     (READY_WITHOUT_HEALTH_HANDOVER | !event_pending) then
    clear_message();
  end;

  -- message end
  if progress != RUN_ON then
    message.state := M_ENDING;
    message.good := progress = END_GOOD;
    message.end_taken := false;
    assert !event_pending "health event overwritten";
    event_pending := true;
    event_good := message.good;
    events_outstanding := true;
    if transmit | message.good then
      message.new_current := message.buffer;
    else
      message.new_current := pp_current;
    end;
  end;

  -- the buffer a running message uses is never the host's
  if message.state = M_RUNNING then
    assert !host_may_use(message.buffer) "the block uses a buffer the host may use";
  end;

  -- acceptance reads the ping-pong flops and the demoted bitmap
  if offer != OFFER_NONE then
    if offer = OFFER_SCHEDULED then
      accept := SCHEDULED;
    else
      accept := APERIODIC;
    end;
    assert !events_outstanding "acceptance before the last health event was applied";
    assert restoring() | demoted_flop = reference0.demoted "acceptance with a stale demoted bitmap";
    message.state := M_RUNNING;
    if BUFFER_AT_CAPTURE then
      message.buffer := shadow[accept].buffer;
      message.new_swap_applied := shadow[accept].config.toggle;
    elsif transmit then
      if TOGGLE_FROM_SNAPSHOT then
        message.new_swap_applied := shadow[accept].config.toggle;
      else
        message.new_swap_applied := pp_toggle;
      end;
      message.buffer := pp_current != (message.new_swap_applied != pp_swap_applied);
    else
      message.new_swap_applied := pp_swap_applied;
      message.buffer := !pp_current;
    end;
    assert !host_may_use(message.buffer) "the block uses a buffer the host may use";
    cover transmit & message.new_swap_applied != pp_swap_applied "swap at acceptance";
    cover health.state = H_SNAP_READ0 | health.state = H_SNAP_READ1 |
          health.state = H_SNAP_WAIT "acceptance during a snapshot";
    cover axi = AXI_COMMIT "acceptance with a commit pending";
    clear_shadow(accept);
  end;

  -- lookahead keeps both shadows captured
  for c: copy_t do
    if shadow[c].state = SH_EMPTY then
      shadow[c].state := SH_REQUEST;
    end;
  end;

  -- host software
  switch host_op
  case HOST_STAGE_LO:
    staging.lo := 1 - host_version;
    host_stage := STAGE_LO;
  case HOST_STAGE_HI:
    staging.hi := 1 - host_version;
    staging.toggle := host_toggle;
    host_stage := STAGE_BOTH;
  case HOST_COMMIT:
    axi := AXI_COMMIT;
    commit_intent := staging;
    host_version := 1 - host_version;
    host_stage := STAGE_EMPTY;
  case HOST_FLIP_TOGGLE:
    axi := AXI_TOGGLE;
    host_toggle := !host_toggle;
  case HOST_SNAPSHOT:
    snapshot_request := true;
  case HOST_RESTORE:
    restore_request := true;
  case HOST_NONE:
  end;

end;
end;

invariant "demoted bitmap follows the table"
  health.state = H_IDLE & !events_outstanding -> demoted_flop = ram_health0.demoted;

liveness "every request can complete"
  all_idle();
