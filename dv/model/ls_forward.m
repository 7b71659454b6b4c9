-- the lockstep comparator's load forwarding pipeline, clock by clock

-- One rule is one clock. Core A presents at most one request a clock to one
-- word of two bytes. A store is granted into the buffer, merging into the
-- youngest entry while that entry is open. A load is granted into the slice
-- and its look-up address is registered. In the next clock the match vector
-- of the valid entries is registered into a queue of two, and the system
-- answers at the earliest one clock after it grants. The response merges, for
-- each byte, the youngest matching entry that enables it over memory. Memory
-- holds the value 0 throughout, because the buffer drains only while the
-- core is halted with nothing outstanding.

-- Each variant constant selects an alternative that the specification
-- rejects. The model passes with all of them false, and each one alone must
-- fail with the counterexample listed in the models manual.

const
  MERGE_AFTER_LOOKUP: false;
  MATCH_AT_RESPONSE: false;
  OLDEST_BYTE_WINS: false;

  DEPTH: 3;
  OPS: 6;
  IN_FLIGHT: 2;

type
  op_id_t: 0..OPS;
  entry_index_t: 0..DEPTH-1;
  count_t: 0..DEPTH;
  byte_t: 0..1;
  bytes_t: array [byte_t] of op_id_t;
  flight_t: 0..IN_FLIGHT;
  slot_t: 0..IN_FLIGHT-1;
  request_t: enum { R_NONE, R_LOAD, R_STORE_LOW, R_STORE_HIGH, R_STORE_WORD };

  entry_t: record
    enables: array [byte_t] of boolean;
    data: bytes_t;
  end;

  load_t: record
    expected: bytes_t;
  end;

  match_t: array [entry_index_t] of boolean;

var
  issued: op_id_t;
  program_view: bytes_t;

  entries: array [entry_index_t] of entry_t;
  count: count_t;
  youngest_open: boolean;

  slice_valid: boolean;
  slice_load: load_t;
  lookup_valid: boolean;

  queue: array [slot_t] of match_t;
  queued: flight_t;

  system: array [slot_t] of load_t;
  at_system: flight_t;

function in_flight(): flight_t;
var n: 0..3*IN_FLIGHT;
begin
  n := at_system;
  if slice_valid then n := n + 1; endif;
  if n > IN_FLIGHT then return IN_FLIGHT; endif;
  return n;
end;

function enables_byte(r: request_t; b: byte_t): boolean;
begin
  if r = R_STORE_WORD then return true; endif;
  if r = R_STORE_LOW then return b = 0; endif;
  return b = 1;
end;

function match_now(): match_t;
var m: match_t;
begin
  for i: entry_index_t do
    m[i] := i < count;
  endfor;
  return m;
end;

-- the forwarded bytes over memory's zero
function merged(m: match_t): bytes_t;
var result: bytes_t;
var found: boolean;
begin
  for b: byte_t do
    result[b] := 0;
    found := false;
    for i: entry_index_t do
      if m[i] & entries[i].enables[b] & (!found | !OLDEST_BYTE_WINS) then
        result[b] := entries[i].data[b];
        found := true;
      endif;
    endfor;
  endfor;
  return result;
end;

startstate
begin
  issued := 0;
  for b: byte_t do program_view[b] := 0; endfor;
  undefine entries;
  count := 0;
  youngest_open := false;
  slice_valid := false;
  undefine slice_load;
  lookup_valid := false;
  undefine queue;
  queued := 0;
  undefine system;
  at_system := 0;
end;

ruleset request: request_t; grant: boolean; respond: boolean do
rule "clock"
  (request = R_NONE | issued < OPS) &
  !(respond & at_system = 0) &
  !(grant & !slice_valid)
==>
var head: match_t;
var response: bytes_t;
var slice_free: boolean;
begin
  -- system response for the oldest load at the system
  if respond then
    if MATCH_AT_RESPONSE then
      head := match_now();
    else
      assert queued > 0 "a response came before its match vector";
      head := queue[0];
      for s: slot_t do
        if s < IN_FLIGHT - 1 then queue[s] := queue[s + 1]; endif;
      endfor;
      undefine queue[IN_FLIGHT - 1];
      queued := queued - 1;
    endif;
    response := merged(head);
    assert response[0] = system[0].expected[0] & response[1] = system[0].expected[1]
      "a load saw other stores than those granted before it";
    for s: slot_t do
      if s < IN_FLIGHT - 1 then system[s] := system[s + 1]; endif;
    endfor;
    undefine system[IN_FLIGHT - 1];
    at_system := at_system - 1;
  endif;

  -- system grant of the slice
  slice_free := !slice_valid;
  if grant then
    system[at_system] := slice_load;
    at_system := at_system + 1;
    slice_valid := false;
    undefine slice_load;
    slice_free := true;
  endif;

  -- match vector of the look-up granted last clock
  if lookup_valid then
    if !MATCH_AT_RESPONSE then
      queue[queued] := match_now();
      queued := queued + 1;
    endif;
    lookup_valid := false;
  endif;

  -- core A's request and its grant
  if request = R_LOAD & slice_free & in_flight() < IN_FLIGHT then
    slice_valid := true;
    slice_load.expected := program_view;
    lookup_valid := true;
    if !MERGE_AFTER_LOOKUP then youngest_open := false; endif;
    issued := issued + 1;
  elsif request != R_NONE & request != R_LOAD & count < DEPTH then
    issued := issued + 1;
    if count > 0 & youngest_open then
      for b: byte_t do
        if enables_byte(request, b) then
          entries[count - 1].enables[b] := true;
          entries[count - 1].data[b] := issued;
        endif;
      endfor;
    else
      for b: byte_t do
        entries[count].enables[b] := enables_byte(request, b);
        if enables_byte(request, b) then
          entries[count].data[b] := issued;
        else
          entries[count].data[b] := 0;
        endif;
      endfor;
      count := count + 1;
      youngest_open := true;
    endif;
    for b: byte_t do
      if enables_byte(request, b) then program_view[b] := issued; endif;
    endfor;
  endif;
end;
endruleset;

invariant "at most two loads in flight"
  at_system + (slice_valid ? 1 : 0) <= IN_FLIGHT;

invariant "every load at the system has its match vector or is a clock behind"
  MATCH_AT_RESPONSE | queued + (lookup_valid ? 1 : 0) = at_system + (slice_valid ? 1 : 0);

cover "a load forwarded from two entries"
  at_system > 0 & queued > 0 & count > 1;

cover "a store merged while a load is outstanding"
  at_system > 0 & youngest_open & count > 1;
