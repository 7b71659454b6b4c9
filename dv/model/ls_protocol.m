-- the lockstep comparator's store buffer, checkpoint and rollback rules at
-- the level of whole requests

-- Core A and core B are one core here: a fault makes them diverge, and the
-- comparator reports a divergence at some later step. A request made while
-- the cores diverge is wrong. The program is fixed: a normal store, two
-- device stores to one address, a device load, and two normal stores to one
-- word, the second of which merges. Memory is one word,
-- and the device keeps the ordered list of the values written to it.

-- Each variant constant selects an alternative that the specification
-- rejects. The model passes with all of them false, and each one alone must
-- fail with the counterexample listed in the models manual.

const
  MERGE_DEVICE_STORES: false;
  DEVICE_LOAD_PASSES_STORES: false;
  DEVICE_LOAD_WITHOUT_VERDICT: false;
  NO_WITHDRAW_AT_HALT: false;
  DRAIN_BEFORE_COMPARE: false;
  ROLLBACK_CUTS_DRAIN: false;

  DEPTH: 3;
  OPS: 6;
  FAULTS: 2;
  DISABLES: 1;
  MAX_ROLLBACKS: 0;
  STORES_AFTER_HALT: 2;
  LOG_MAX: 6;

type
  pc_t: 0..OPS;
  value_t: 0..LOG_MAX;
  index_t: 0..DEPTH-1;
  count_t: 0..DEPTH;
  log_index_t: 0..LOG_MAX-1;
  log_len_t: 0..LOG_MAX;
  rollback_count_t: 0..MAX_ROLLBACKS+2;

  op_kind_t: enum { OP_STORE, OP_DEVICE_STORE, OP_DEVICE_LOAD };
  phase_t: enum { P_DISABLED, P_RUN, P_CKPT_HALT, P_CKPT_SAVE, P_CKPT_PARITY,
                  P_CKPT_DRAIN, P_RB_QUIESCE, P_STOPPING, P_FATAL };

  entry_t: record
    device: boolean;
    value: value_t;
    bad: boolean;
  end;

var
  phase: phase_t;
  enable: boolean;

  -- core
  pc: pc_t;
  load_value: value_t;
  halted: boolean;
  waiting: boolean;
  after_halt: 0..STORES_AFTER_HALT;
  diverged: boolean;
  faults: 0..FAULTS;
  disables: 0..DISABLES;

  -- store buffer
  entries: array [index_t] of entry_t;
  count: count_t;
  parity_bad: boolean;
  draining: boolean;
  drained: count_t;

  -- checkpoint controller
  ckpt_request: boolean;
  slot_valid: boolean;
  slot_pc: pc_t;
  slot_load: value_t;
  save_pc: pc_t;
  save_load: value_t;
  pending_rollback: boolean;
  rollbacks: rollback_count_t;
  device_load_since_commit: boolean;
  repeat_allowed: boolean;
  load_issued_this_run: boolean;

  -- system
  memory: value_t;
  device_log: array [log_index_t] of value_t;
  device_len: log_len_t;
  base_memory: value_t;
  base_len: log_len_t;

function op_kind(p: pc_t): op_kind_t;
begin
  if p = 1 | p = 2 then return OP_DEVICE_STORE; endif;
  if p = 3 then return OP_DEVICE_LOAD; endif;
  return OP_STORE;
end;

function op_value(p: pc_t): value_t;
begin
  if p = 0 | p = 1 then return 1; endif;
  if p = 2 | p = 4 then return 2; endif;
  return 3;
end;

-- memory and device writes of the fault-free program before op p
function image_memory(p: pc_t): value_t;
begin
  if p > 5 then return 3; endif;
  if p > 4 then return 2; endif;
  if p > 0 then return 1; endif;
  return base_memory;
end;

function image_device_writes(p: pc_t): log_len_t;
var n: log_len_t;
begin
  n := 0;
  if p > 1 then n := n + 1; endif;
  if p > 2 then n := n + 1; endif;
  return n;
end;

function device_value(k: log_len_t): value_t;
begin
  if k = 0 then return 1; endif;
  return 2;
end;

-- the device has seen exactly the writes of the program before op p, in order
function device_matches(p: pc_t; partial: boolean): boolean;
begin
  if device_len < base_len then return false; endif;
  if partial then
    if device_len > base_len + image_device_writes(p) then return false; endif;
  else
    if device_len != base_len + image_device_writes(p) then return false; endif;
  endif;
  for i: log_index_t do
    if i >= base_len & i < device_len then
      if device_log[i] != device_value(i - base_len) then return false; endif;
    endif;
  endfor;
  return true;
end;

function committed_pc(): pc_t;
begin
  if slot_valid then return slot_pc; endif;
  return 0;
end;

procedure clear_buffer();
begin
  undefine entries;
  count := 0;
  parity_bad := false;
  drained := 0;
end;

procedure start_rollback();
begin
  if device_load_since_commit then repeat_allowed := true; endif;
  device_load_since_commit := false;
  if rollbacks < MAX_ROLLBACKS + 2 then rollbacks := rollbacks + 1; endif;
  pending_rollback := false;
  phase := P_RB_QUIESCE;
end;

procedure reset_core();
begin
  pc := 0;
  load_value := 0;
  halted := false;
  waiting := false;
  after_halt := 0;
  diverged := false;
end;

procedure commit();
begin
  slot_valid := true;
  slot_pc := save_pc;
  slot_load := save_load;
  clear_buffer();
  draining := false;
  rollbacks := 0;
  device_load_since_commit := false;
end;

procedure push(device: boolean; value: value_t);
begin
  if count > 0 & !device & !entries[count - 1].device then
    entries[count - 1].value := value;
    entries[count - 1].bad := entries[count - 1].bad | diverged;
  elsif count > 0 & device & entries[count - 1].device & MERGE_DEVICE_STORES then
    entries[count - 1].value := value;
    entries[count - 1].bad := entries[count - 1].bad | diverged;
  else
    entries[count].device := device;
    entries[count].value := value;
    entries[count].bad := diverged;
    count := count + 1;
  endif;
  if count = DEPTH | device then ckpt_request := true; endif;
end;

startstate
begin
  phase := P_DISABLED;
  enable := false;
  reset_core();
  faults := 0;
  disables := 0;
  clear_buffer();
  draining := false;
  ckpt_request := false;
  slot_valid := false;
  undefine slot_pc;
  undefine slot_load;
  undefine save_pc;
  undefine save_load;
  pending_rollback := false;
  rollbacks := 0;
  device_load_since_commit := false;
  repeat_allowed := false;
  load_issued_this_run := false;
  memory := 0;
  undefine device_log;
  device_len := 0;
  base_memory := 0;
  base_len := 0;
end;

-- host

rule "host sets ENABLE"
  !enable & (phase = P_DISABLED | phase = P_FATAL) & device_len + 2 <= LOG_MAX
==>
begin
  enable := true;
  reset_core();
  slot_valid := false;
  undefine slot_pc;
  undefine slot_load;
  rollbacks := 0;
  ckpt_request := false;
  repeat_allowed := false;
  load_issued_this_run := false;
  base_memory := memory;
  base_len := device_len;
  phase := P_RUN;
end;

rule "host clears ENABLE"
  enable & disables < DISABLES & phase != P_DISABLED & phase != P_FATAL
==>
begin
  enable := false;
  disables := disables + 1;
  phase := P_STOPPING;
end;

-- core

rule "core executes a store"
  (phase = P_RUN | (phase = P_CKPT_HALT & after_halt < STORES_AFTER_HALT)) &
  !halted & !waiting & pc < OPS & op_kind(pc) != OP_DEVICE_LOAD
==>
begin
  if count = DEPTH then
    waiting := true;
  else
    push(op_kind(pc) = OP_DEVICE_STORE, op_value(pc));
    if phase = P_CKPT_HALT then after_halt := after_halt + 1; endif;
    pc := pc + 1;
  endif;
end;

rule "core presents a device load"
  phase = P_RUN & !halted & !waiting & pc < OPS & op_kind(pc) = OP_DEVICE_LOAD &
  count > 0 & !DEVICE_LOAD_PASSES_STORES
==>
begin
  ckpt_request := true;
  waiting := true;
end;

-- the hold ends with the comparator's equal verdict, which a divergence denies
rule "device load issued"
  phase = P_RUN & !halted & pc < OPS & op_kind(pc) = OP_DEVICE_LOAD &
  (count = 0 | DEVICE_LOAD_PASSES_STORES) & (!diverged | DEVICE_LOAD_WITHOUT_VERDICT)
==>
begin
  assert !diverged "device load issued before its comparison";
  assert memory = image_memory(pc) & device_matches(pc, false) & count = 0
    "device load passed an earlier store";
  assert !load_issued_this_run | repeat_allowed
    "device load repeated without a marked rollback";
  repeat_allowed := false;
  load_issued_this_run := true;
  load_value := device_len;
  device_load_since_commit := true;
  ckpt_request := true;
  waiting := false;
  pc := pc + 1;
end;

rule "core halts"
  phase = P_CKPT_HALT & !halted & (!waiting | !NO_WITHDRAW_AT_HALT)
==>
begin
  waiting := false;
  halted := true;
  save_pc := pc;
  save_load := load_value;
  phase := P_CKPT_SAVE;
end;

rule "fault in a core"
  faults < FAULTS & enable & phase != P_FATAL
==>
begin
  faults := faults + 1;
  diverged := true;
end;

rule "fault in a buffered entry"
  faults < FAULTS & count > 0 &
  (phase = P_RUN | phase = P_CKPT_HALT | phase = P_CKPT_SAVE)
==>
begin
  faults := faults + 1;
  parity_bad := true;
  entries[0].bad := true;
end;

-- checkpoint controller

rule "checkpoint starts"
  phase = P_RUN
==>
begin
  ckpt_request := false;
  after_halt := 0;
  phase := P_CKPT_HALT;
end;

rule "comparator reports a mismatch"
  diverged &
  (phase = P_RUN | phase = P_CKPT_HALT | phase = P_CKPT_SAVE | phase = P_CKPT_PARITY |
   phase = P_CKPT_DRAIN)
==>
begin
  if phase = P_CKPT_DRAIN & !ROLLBACK_CUTS_DRAIN then
    pending_rollback := true;
  else
    start_rollback();
  endif;
end;

rule "last state word compared"
  phase = P_CKPT_SAVE & (!diverged | DRAIN_BEFORE_COMPARE)
==>
begin
  phase := P_CKPT_PARITY;
end;

rule "parity checked"
  phase = P_CKPT_PARITY
==>
begin
  if parity_bad then
    start_rollback();
  else
    draining := true;
    drained := 0;
    phase := P_CKPT_DRAIN;
  endif;
end;

rule "drain writes an entry"
  draining & drained < count
==>
begin
  assert !entries[drained].bad "an unchecked store reached the system";
  if entries[drained].device then
    device_log[device_len] := entries[drained].value;
    device_len := device_len + 1;
  else
    memory := entries[drained].value;
  endif;
  drained := drained + 1;
end;

rule "drain ends and the checkpoint commits"
  draining & drained = count
==>
begin
  commit();
  if phase = P_CKPT_DRAIN then
    if pending_rollback then
      start_rollback();
    else
      halted := false;
      phase := P_RUN;
    endif;
  endif;
end;

rule "rollback restores the committed slot"
  phase = P_RB_QUIESCE & (!draining | ROLLBACK_CUTS_DRAIN)
==>
begin
  draining := false;
  clear_buffer();
  ckpt_request := false;
  if rollbacks > MAX_ROLLBACKS + 1 then
    reset_core();
    enable := false;
    phase := P_FATAL;
  else
    reset_core();
    if slot_valid then
      pc := slot_pc;
      load_value := slot_load;
    endif;
    phase := P_RUN;
  endif;
end;

rule "stopping ends"
  phase = P_STOPPING & !draining
==>
begin
  clear_buffer();
  ckpt_request := false;
  reset_core();
  pending_rollback := false;
  phase := P_DISABLED;
end;

-- properties

invariant "memory is the committed image"
  draining | (memory = image_memory(committed_pc()) & device_matches(committed_pc(), false));

invariant "device writes are a prefix of the checkpoint being drained"
  !draining | device_matches(save_pc, true);

invariant "only the youngest entry can be a merge target"
  count <= DEPTH;

liveness "every checkpoint halt ends"
  phase != P_CKPT_HALT;

liveness "every drain ends"
  !draining;

liveness "the program completes and commits"
  phase = P_RUN & pc = OPS & slot_valid & slot_pc = OPS;

cover "a device load repeated after a marked rollback"
  load_issued_this_run & repeat_allowed & pc = 3;

cover "a mismatch during a drain"
  draining & pending_rollback;

cover "the fatal state"
  phase = P_FATAL;

cover "a store withdrawn at a full buffer"
  phase = P_CKPT_HALT & waiting & count = DEPTH;
