-- ownership of one subaddress's ping-pong buffers between the host and the
-- remote terminal's bus side, with the buffer manager's commit pipeline

-- Each rule is one event. A decided end sits in B_END until it reaches the
-- flops, and every flop change leaves the state row stale until the mirror
-- write rule copies the flops. A start, end or lock request that reaches the
-- buffer manager in a stage that does not expect it is an error.

-- Each variant constant selects an alternative that the specification
-- rejects. The model passes with all of them false, and each one alone must
-- fail with the counterexample listed in the models manual.

const
  LOCK_DONE_BEFORE_MIRROR: false;
  UNLOCK_FLIP_IN_MESSAGE: false;
  FLIP_WITHOUT_FRESH: false;
  SWAP_ON_TOGGLE_WRITE: false;

  MESSAGES: 4;
  WORDS: 2;

type
  buffer_t: 0..1;
  id_t: 0..MESSAGES;
  next_t: 1..MESSAGES+1;
  word_t: 0..WORDS-1;
  count_t: 0..WORDS;

  engine_state_t: enum { E_IDLE, E_STARTING, E_STARTING_ENDED, E_HELD_END, E_OPEN };
  stage_t: enum { B_IDLE, B_READ, B_OPEN, B_END };
  lock_state_t: enum { L_IDLE, L_WAIT, L_ANSWER };
  host_state_t: enum { H_UNLOCKED, H_LOCKING, H_LOCKED, H_READING, H_READ_DONE,
                       H_UNLOCKING };
  fill_state_t: enum { F_IDLE, F_FILLING, F_FILLED };

  flops_t: record
    current: buffer_t;
    fresh: boolean;
    swap_applied: boolean;
  end;

var
  transmit: boolean;

  -- message ram
  data: array [buffer_t] of array [word_t] of id_t;
  mirror: flops_t;
  row_toggle: boolean;
  row_version: boolean;

  -- buffer manager
  flops: flops_t;
  locked: boolean;
  dirty: boolean;
  stage: stage_t;
  start_queued: boolean;
  end_commit: boolean;
  lock_state: lock_state_t;
  lock_value: boolean;

  -- message engine and the open message
  engine: engine_state_t;
  next_id: next_t;
  engine_id: id_t;
  message: record
    id: id_t;
    buffer: buffer_t;
    version: boolean;
    words: count_t;
    first: id_t;
  end;

  -- host software
  host: host_state_t;
  host_buffer: buffer_t;
  host_word: count_t;
  host_first: id_t;
  host_toggle: boolean;
  fill: fill_state_t;
  fill_id: id_t;
  fill_buffer: buffer_t;
  fill_word: count_t;

  -- checker
  complete: array [id_t] of boolean;
  newest: id_t;
  newest_lost: boolean;

function whole(buffer: buffer_t): boolean;
begin
  for w: word_t do
    if data[buffer][w] != data[buffer][0] then
      return false;
    end;
  end;
  return complete[data[buffer][0]];
end;

function holds(buffer: buffer_t; id: id_t): boolean;
begin
  return whole(buffer) & data[buffer][0] = id;
end;

function host_reads(buffer: buffer_t): boolean;
begin
  return host = H_READING & host_buffer = buffer;
end;

-- receive: the other buffer becomes current
procedure flip();
begin
  flops.current := 1 - flops.current;
  flops.fresh := false;
  dirty := true;
  assert whole(flops.current) "a torn receive buffer was made current";
end;

procedure clear_message();
begin
  undefine message;
end;

-- the message engine's end reaches the buffer manager
procedure end_message(commit: boolean);
begin
  assert stage = B_OPEN "end not expected";
  stage := B_END;
  end_commit := commit;
  engine := E_IDLE;
end;

ruleset direction: boolean do
startstate "reset"
begin
  transmit := direction;

  for b: buffer_t do
    for w: word_t do
      data[b][w] := 0;
    end;
  end;
  flops.current := 0;
  flops.fresh := false;
  flops.swap_applied := false;
  mirror := flops;
  row_toggle := false;
  row_version := false;

  locked := false;
  dirty := false;
  stage := B_IDLE;
  start_queued := false;
  undefine end_commit;
  lock_state := L_IDLE;
  undefine lock_value;

  engine := E_IDLE;
  next_id := 1;
  undefine engine_id;
  clear_message();

  host := H_UNLOCKED;
  undefine host_buffer;
  undefine host_word;
  undefine host_first;
  host_toggle := false;
  fill := F_IDLE;
  undefine fill_id;
  undefine fill_buffer;
  undefine fill_word;

  for i: id_t do
    complete[i] := i = 0;
  end;
  newest := 0;
  newest_lost := false;
end;
end;

-- bus side

rule "message start"
  engine = E_IDLE & (transmit | next_id <= MESSAGES)
==>
begin
  switch stage
  case B_IDLE:
    stage := B_READ;
  case B_END:
    assert !start_queued "start not expected";
    start_queued := true;
  else
    error "start not expected";
  end;
  engine := E_STARTING;
  if !transmit then
    engine_id := next_id;
    next_id := next_id + 1;
  end;
end;

-- descriptor read, the transmit swap and the buffer choice, then start_done
rule "descriptor read"
  stage = B_READ
==>
begin
  message.version := row_version;
  if !transmit then
    message.id := engine_id;
  end;
  if transmit & row_toggle != flops.swap_applied & !SWAP_ON_TOGGLE_WRITE then
    flops.current := 1 - flops.current;
    flops.swap_applied := row_toggle;
    dirty := true;
  end;
  if transmit then
    message.buffer := flops.current;
  else
    message.buffer := 1 - flops.current;
  end;
  message.words := 0;
  stage := B_OPEN;
  if engine = E_STARTING then
    engine := E_OPEN;
  else
    assert engine = E_STARTING_ENDED "start_done not expected";
    engine := E_HELD_END;
  end;
end;

rule "receive word"
  !transmit & engine = E_OPEN & message.words < WORDS
==>
begin
  assert message.buffer != flops.current "the current receive buffer was written";
  assert !host_reads(message.buffer) "a buffer was written while the host reads it";
  if data[message.buffer][message.words] = newest then
    newest_lost := true;
  end;
  data[message.buffer][message.words] := message.id;
  if message.words = 0 & flops.fresh then
    flops.fresh := false;
    dirty := true;
  end;
  message.words := message.words + 1;
end;

rule "transmit word"
  transmit & engine = E_OPEN & message.words < WORDS
==>
var
  id: id_t;
begin
  id := data[message.buffer][message.words];
  if message.words = 0 then
    message.first := id;
  else
    assert id = message.first "the transmit buffer changed inside a message";
  end;
  assert complete[id] "a transmit buffer was sent while the host filled it";
  message.words := message.words + 1;
end;

rule "valid end"
  engine = E_OPEN & message.words = WORDS
==>
begin
  end_message(true);
end;

-- a data error, a superseding command or a reset remote terminal mode code:
-- each ends the message with nothing committed
rule "error end"
  engine = E_OPEN
==>
begin
  end_message(false);
end;

-- an end found before start_done is held by the message engine until it
rule "error end before start_done"
  engine = E_STARTING
==>
begin
  engine := E_STARTING_ENDED;
end;

rule "held end"
  engine = E_HELD_END
==>
begin
  cover true "end held until start_done";
  end_message(false);
end;

-- the decided end reaches the flops
rule "commit"
  stage = B_END
==>
begin
  if !transmit then
    if end_commit then
      complete[message.id] := true;
      newest := message.id;
      newest_lost := false;
      flops.fresh := true;
      dirty := true;
      if !locked then
        flip();
      end;
    elsif !locked & flops.fresh then
      cover true "unlock applied at a failed end";
      flip();
    end;
  elsif end_commit then
    dirty := true;
  end;
  if start_queued then
    cover true "start waited for a decided end";
    start_queued := false;
    stage := B_READ;
  else
    stage := B_IDLE;
  end;
  undefine end_commit;
  clear_message();
end;

rule "state row write"
  dirty
==>
begin
  mirror := flops;
  dirty := false;
end;

-- lock register

rule "lock write"
  !transmit & (host = H_UNLOCKED | host = H_READ_DONE)
==>
begin
  assert lock_state = L_IDLE "lock write not expected";
  lock_state := L_WAIT;
  lock_value := host = H_UNLOCKED;
  if host = H_UNLOCKED then
    host := H_LOCKING;
  else
    host := H_UNLOCKING;
    undefine host_buffer;
    undefine host_word;
    undefine host_first;
  end;
end;

-- a decided end goes to the flops ahead of the lock
rule "lock apply"
  lock_state = L_WAIT & stage != B_END
==>
begin
  cover stage = B_OPEN & !lock_value & flops.fresh "unlock during a message";
  locked := lock_value;
  if !locked & (flops.fresh | FLIP_WITHOUT_FRESH) &
     (stage != B_OPEN | UNLOCK_FLIP_IN_MESSAGE) then
    flip();
  end;
  lock_state := L_ANSWER;
end;

rule "lock response"
  lock_state = L_ANSWER & (!dirty | LOCK_DONE_BEFORE_MIRROR)
==>
begin
  if host = H_LOCKING then
    host := H_LOCKED;
  else
    assert host = H_UNLOCKING "lock response not expected";
    host := H_UNLOCKED;
  end;
  lock_state := L_IDLE;
  undefine lock_value;
end;

-- host reads the current buffer while it holds the lock
rule "host reads the state row"
  host = H_LOCKED
==>
begin
  host_buffer := mirror.current;
  host_word := 0;
  host := H_READING;
end;

rule "host reads a word"
  host = H_READING
==>
var
  id: id_t;
begin
  id := data[host_buffer][host_word];
  if host_word = 0 then
    host_first := id;
  else
    assert id = host_first "the host read a torn receive buffer";
  end;
  host_word := host_word + 1;
  if host_word = WORDS then
    assert complete[host_first] "the host read an incomplete message";
    host := H_READ_DONE;
  end;
end;

-- host fills the idle transmit buffer once its last swap is applied
rule "host starts a fill"
  transmit & fill = F_IDLE & mirror.swap_applied = host_toggle & next_id <= MESSAGES
==>
begin
  fill_id := next_id;
  next_id := next_id + 1;
  fill_buffer := 1 - mirror.current;
  fill_word := 0;
  fill := F_FILLING;
end;

rule "host fills a word"
  fill = F_FILLING
==>
begin
  assert !(engine = E_OPEN & message.buffer = fill_buffer)
    "the host wrote the buffer being sent";
  data[fill_buffer][fill_word] := fill_id;
  fill_word := fill_word + 1;
  if fill_word = WORDS then
    fill := F_FILLED;
  end;
end;

rule "swap toggle write"
  fill = F_FILLED
==>
begin
  cover engine = E_OPEN "swap toggle written during a message";
  complete[fill_id] := true;
  host_toggle := !host_toggle;
  row_toggle := host_toggle;
  if SWAP_ON_TOGGLE_WRITE then
    flops.current := 1 - flops.current;
    flops.swap_applied := row_toggle;
    dirty := true;
  end;
  fill := F_IDLE;
  undefine fill_id;
  undefine fill_buffer;
  undefine fill_word;
end;

-- a rewrite of the configuration row keeps the swap toggle the host last set
rule "descriptor rewrite"
  !row_version
==>
begin
  cover engine = E_OPEN "descriptor rewritten during a message";
  row_version := true;
  row_toggle := host_toggle;
end;

invariant "the state row follows the flops"
  !dirty -> mirror = flops;

invariant "a locked current buffer holds a whole message"
  !transmit & locked & lock_state = L_IDLE -> whole(flops.current);

invariant "the newest complete message is kept"
  !transmit & stage != B_END & !newest_lost ->
    holds(flops.current, newest) | flops.fresh & holds(1 - flops.current, newest);

invariant "an idle unlocked subaddress shows the newest message"
  !transmit & !locked & stage = B_IDLE & !dirty & lock_state = L_IDLE & !newest_lost ->
    holds(mirror.current, newest) & !mirror.fresh;

liveness "every request can complete"
  engine = E_IDLE & stage = B_IDLE & lock_state = L_IDLE & !dirty & fill = F_IDLE;
