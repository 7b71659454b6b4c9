Protocol models
===============

Two Murphi models check the parts of Epernay-BC in which requests meet on
shared state: the message and retry protocol between the scheduler, the
retry engine, the sequencer and the two buses, and the pipeline that captures
descriptors, accepts messages, commits configuration rows, flips ping-pong
buffers and updates the bus-health table. Both are kept at the smallest sizes
at which these requests collide. They are written from the architecture and
the interface specification, not from the RTL. A third model checks the
ownership of the remote terminal's ping-pong buffers, and two more, at the
end of this manual, the lockstep comparator's ordering and replay rules.

``make model`` generates each verifier with rumur, compiles it with
``cc -O2 -mcx16`` and runs it. The target fails when a property fails, a
cover point is not reached, or a run does not finish within five minutes.
Fields that carry no information in a state (an idle message, an empty
shadow) are undefined, which keeps equal situations in one state.

Message and retry protocol
--------------------------

``dv/model/msg_retry.m`` contains the scheduler's list walk with lookahead
into the next frame, frame ticks, ``ENABLE`` clear and one aperiodic message,
the retry engine with its policy, the sequencer with both encoders, the
decoders of both buses, remote terminals, and the host taking end reports.

Units exchange one-cycle pulses (withdraw, started, withdrawn, abort,
aborted, done) through one-slot mailboxes. A pulse that finds its slot full,
or that reaches a unit in a state that does not expect it, is an error.
While a pulse is pending only its receiver, the tick, the ``ENABLE`` clear,
the scheduler's withdrawal and the encoder start may act, so two pulses cross
only where they could meet in one clock cycle. A withdrawal that meets the
start is ignored by the retry engine, and an abort that meets the start is
ignored by the sequencer, as the interface specification requires.

Each attempt's remote terminal picks one behaviour: a good status, busy,
message error, a wrong RT address (a format error), a late reply whose
mid-sync crossing falls after ``D``, no reply, a reply on the other bus, or
noise that forms no sync. A late reply can outlive its attempt and arrive
while the next one waits. Time is not counted. Every event can happen in any
order the architecture allows, with two stated orders kept: a reply whose
mid-sync crossing is at or before ``D`` is confirmed no later than the
no-response decision, and a start needs the gap, ``D`` and the hold released.

================================ =========================================
Size                             Value
================================ =========================================
minor frames                     2, then the frames stop
scheduled entries per frame      1
aperiodic messages               1
retries                          0, 1 and 2
order                            same-bus-first and alternate-first
trigger masks                    no response with message error, and
                                 format error with busy
================================ =========================================

The twelve combinations of retries, order and mask are start states of one
run, so every trigger is both on and off in some run.

================================= =========================================
Property                          Check
================================= =========================================
every scheduled entry ends once   the host takes at most one end report per
                                  entry, and when everything is quiet every
                                  offered entry and every entry of a frame
                                  that began has ended
attempts within the policy        no start beyond ``retries + 1``, each on
                                  the bus the order gives
one transmitter at a time         no start while an encoder is active
no start while a reply arrives    no start while a reply is between its
                                  onset and its end on either bus
no lost or unexpected pulse       every pulse is taken, in a state that
                                  expects it
no deadlock or livelock           from every state, a state in which all
                                  work has ended can be reached
================================= =========================================

In this model the start waits for the decoder hold, so the fourth property
only shows that no other path (abort, re-arm, withdrawal) starts an encoder.
The hold's timing is checked by the decoder testbench.

Cover points, each of which must be reached, show that the collisions
happen: a withdrawal meeting the start, an abort meeting the start, an armed
entry withdrawn, an armed aperiodic message requeued, a lookahead entry
accepted before its tick, a skip of a past frame's entry, a retry held by a
reply on the other bus, a retry held by noise, a last attempt back on the
first bus, and a reply confirmed after ``D`` with its mid-sync crossing
before it.

The model leaves out time values (offsets, ``GAP``, ``TIMEOUT``, the start
target and the fit check, which is a free choice), the fail-safe, RT-RT and
broadcast windows, descriptor errors and other immediate failures, health
events and bus demotion (the first bus is always A, and the buses are
symmetric), the event log and counters, the flush command and
``FIT_TIMEOUT``.

Capture, commit, ping-pong and health pipeline
----------------------------------------------

``dv/model/pipeline.m`` fires one rule per clock cycle. It holds one
descriptor with a scheduled and an aperiodic copy, both captured ahead
through RAM reads of two cycles latency, the RAM arbiter (sequencer, health
table, scheduler and end writer in fixed priority, alternating with the
host), descriptor commit through the staging registers, direct host writes
of the swap toggle, the ping-pong flops with their copy of the toggle, the
end writer of the result row, one health entry of two RAM rows with its
demoted flop, and host software that follows the ping-pong rules of the
interface specification. The sequencer's own RAM traffic and the end of each
message are free inputs in every cycle.

================================ =========================================
Size                             Value
================================ =========================================
descriptors                      1, with a scheduled and an aperiodic copy
configuration versions           2
health entries                   1 (one RT on one bus)
``DEMOTE_N``, ``RESTORE_M``      1, 1
transfer directions              receive and transmit, one run each
================================ =========================================

================================= =========================================
Property                          Check
================================= =========================================
exactly the old or the new row    a capture sees both halves of one
                                  committed row
commit writes what was committed  the row written equals the staging words
                                  at the commit
buffer in use is not the host's   no message is accepted into, or runs on,
                                  the buffer the result row tells the host
                                  it may use: the current buffer for
                                  receive, the idle one once its swap is
                                  applied for transmit
snapshots are never torn          the four words come from one state of the
                                  entry, the one at the snapshot's turn
events applied before acceptance  no acceptance while a health event of an
                                  earlier message is pending
demoted bitmap follows the table  with the health table idle, the flop
                                  equals the entry's demoted bit
every request can complete        from every state, a state with no message,
                                  commit, health request or result row
                                  pending can be reached
================================= =========================================

Cover points show a configuration write between the two captures, a host
write winning the RAM over the block, a health event waiting behind a
snapshot or restore, a transmit swap at acceptance, an acceptance during a
snapshot and an acceptance with a commit pending.

The model leaves out more descriptors and health entries, the data words
(the versions stand for the configuration words), direct writes of
configuration halves (which the specification allows to be torn), the list
walk and frame timing (a shadow is refilled whenever it is empty), retries
(one attempt and one health event per message), the failure and streak
counts, the event log, AXI reads and the post-reset clear.

Results
-------

====================== ============ ========== ==================================
Model                  States       Time       Result
====================== ============ ========== ==================================
message and retry      3,875,405    58 s       no error, all covers reached
pipeline               180,167      9 s        no error, all covers reached
====================== ============ ========== ==================================

Times are for eight threads. The message and retry model took 61 s with two
threads.

What the models found
---------------------

Neither model fails as specified. Writing them forced seven decisions, and
each rejected alternative is kept in its model as a constant that
``make model`` sets once to confirm that it still fails. Each case below is
the counterexample of one alternative, written as a test.

Status on the exact timeout cycle (``EARLY_DECISION``)
   An RT answers a BC-RT with a valid status whose ``S`` equals ``D``. The
   attempt must complete with that status, with no retry armed and no
   ``LATE_RESPONSE`` logged. A no-response decision at ``D`` plus the
   confirmation delay that ignores a confirmation arriving in the same cycle
   ends the attempt as no response while the counted reply is still being
   received.

Buffer resolved at capture (``BUFFER_AT_CAPTURE``)
   A receive descriptor with ``ping_pong`` runs once and its next copy is
   captured while the first run is in progress. The first run ends OK and the
   result row shows ``current_buffer`` 1. The second run must fill buffer 0.
   A buffer chosen at capture fills buffer 1 again, which the host was told
   holds the last complete data.

Toggle taken from the captured row (``TOGGLE_FROM_SNAPSHOT``)
   A transmit descriptor with ``ping_pong`` has its scheduled copy captured.
   The host fills buffer 1 and sets ``swap_toggle``, and an aperiodic copy of
   the descriptor is captured. The aperiodic copy runs first, swaps to buffer
   1 and reports ``swap_applied`` 1, so the host may refill buffer 0. The
   scheduled copy must then send buffer 1 again. With the toggle of its own
   capture it swaps back and sends buffer 0 while the host refills it.

End report taken before the result row (``END_TAKEN_BEFORE_RESULT_ROW``)
   Two copies of a receive descriptor with ``ping_pong`` run back to back
   while health and commit traffic delays the result row write of the first
   end. The second message must not be accepted before that row shows the
   new ``current_buffer``. If the retry engine counts the end report as taken
   when the host unit accepts it, the second run fills buffer 0 while the
   result row still tells the host that buffer 0 holds the last complete
   data.

Health event not yet taken (``READY_WITHOUT_HEALTH_HANDOVER``)
   The host writes ``HEALTH_SELECT`` just before a message ends with a fault,
   so the health event waits behind the snapshot. The next message must not
   be accepted until the event has updated the entry and the demoted bitmap.
   A retry engine that is ready once its end report is taken, with the
   health table idle of updates, accepts the next message with a stale
   bitmap.

Staging writes during a commit (``STAGING_DURING_COMMIT``)
   The host writes ``COMMIT_LO`` and ``COMMIT_HI`` for a new row while the
   previous commit waits for its RAM cycle. The previous commit must write
   exactly the words it was given. Staging writes that are not held let it
   write half of the next row.

Snapshot beside an update (``SNAPSHOT_DURING_UPDATE``)
   A snapshot request arrives while an update has written row 0 of the entry
   and not yet row 1. The snapshot must show the entry before or after the
   update. Served between the two writes, it returns the new row 0 with the
   old row 1.

The interface specification states the rules of the first three cases and
of the last three. Two rules are missing where a designer would look for
them. The microarchitecture makes the retry engine ready when no message is
in flight, its end report has been taken and the health table is not busy,
which does not cover a health event the retry engine still holds. The
interface specification does not say that the result row of an end is
written before the next message is accepted.

Remote terminal buffer ownership
--------------------------------

``dv/model/rt_buffers.m`` checks the ownership of one subaddress's two
ping-pong buffers between the host and the remote terminal's bus side, as
the interface specification of the remote terminal states it in "Subaddress
buffers". It holds the buffer manager's current buffer, ``fresh`` flag,
swap-applied toggle and lock in flops, the state row that mirrors them, the
configuration row with its swap toggle, and the data words of both buffers.
Each rule is one event, and the commit pipeline is kept as the RTL has it. A
decided end waits in its own stage until it reaches the flops, every change
of the flops leaves the state row stale until a separate row write copies
them, and a ``LOCK`` write is applied only when no decided end waits and is
answered only when the state row is written.

The message engine starts a message, writes or reads its data words, and
ends it valid or in error (a data error, a superseding command and reset
remote terminal end it alike). A new start may come while the last end has
not reached the flops, and it waits. An end found before ``start_done`` is
held by the message engine until ``start_done`` arrives, so the buffer
manager only sees ends of open messages. A start, end or lock request that
reaches the buffer manager in a stage that does not expect it is an error.
On the receive side the host locks, reads ``current`` from the state row,
reads both words of that buffer and unlocks. On the transmit side it fills
the idle buffer once the state row shows its last swap applied, then inverts
``swap_toggle``. In both it may rewrite the configuration row at any time,
keeping the toggle it last set.

================================ =========================================
Size                             Value
================================ =========================================
subaddresses                     1, receive and transmit in one run each
buffers                          2 of 2 words
messages or fills                4
================================ =========================================

================================= =========================================
Property                          Check
================================= =========================================
no torn buffer is made current    a receive buffer becomes current only
                                  with every word of one valid message
no torn buffer is read            the host's two reads under the lock see
                                  one complete message
current receive buffer unwritten  no data word goes to the current buffer
                                  or to the buffer the host is reading
transmit buffer stable            every word of a message comes from one
                                  fill, and the host never writes the
                                  buffer being sent
newest message kept               until a later message writes a word, the
                                  last valid message is current, or is in
                                  the other buffer with ``fresh`` set
unlocked state row is up to date  an idle unlocked subaddress shows the
                                  newest message as current in its row
no lost or unexpected request     every start, end and lock request comes
                                  in a stage that expects it
every request can complete        from every state, a state with no
                                  message, lock request or row write
                                  pending can be reached
================================= =========================================

Cover points show an end held until ``start_done``, a start waiting for a
decided end, an unlock during a message, an unlock applied at a failed end,
a swap toggle written during a message and a descriptor rewritten during a
message.

The model leaves out single and circular modes, which have no ownership
rule, more subaddresses and the unlock of several at once, word counts
above two, the counts and tag of the state row, the RAM arbiter (a write
may wait any number of events), the post-reset pass and ``rst_ni``, and the
mode of the configuration row (a rewrite only changes a version that the
message takes at its start).

The model runs in under a second with about 50,000 states and finds no
error, with every cover reached. Writing it forced one rule that the
specification lacked: an unlock that meets a receive message in progress
must wait for its end. Each rejected alternative below is a constant that
``make model`` sets once to confirm that it still fails, and each is written
as a test.

Unlock flips during a message (``UNLOCK_FLIP_IN_MESSAGE``)
   Receive ping-pong with buffer 0 current. The host locks, and a valid
   message fills buffer 1 and sets ``fresh``. The next message is validated
   and the host unlocks before its first data word. Buffer 0 must stay
   current until that message ends. A flip at the unlock makes buffer 1
   current while the message writes it, so a host that locks again can read
   the new first word with the old second word.

Lock answered before the state row (``LOCK_DONE_BEFORE_MIRROR``)
   Receive ping-pong, unlocked. A valid message ends and the host writes
   ``LOCK`` in the cycles between the flip and its state row write. The
   response must wait for the row. Answered at once, the host reads the old
   ``current`` and reads that buffer while the next message writes it.

Flip without the fresh flag (``FLIP_WITHOUT_FRESH``)
   Receive ping-pong. A message writes its first data word and fails. The
   host locks and unlocks. The failed buffer must never become current. An
   unlock that flips without checking ``fresh`` makes it current.

Swap at the toggle write (``SWAP_ON_TOGGLE_WRITE``)
   Transmit ping-pong. A transmit message is in progress when the host fills
   the idle buffer and inverts ``swap_toggle``. The swap must wait for the
   next transmit command. Applied at the write, the state row shows the swap
   applied, and the host refills the buffer the message is still sending.

Lockstep comparator
-------------------

Two models check the lockstep comparator's ordering and replay rules. Both
are written from its architecture and interface specification, before its
RTL.

The protocol model (``ls_protocol.m``) works at the level of whole
requests. Core A and core B are one core, and a fault makes them diverge. A
divergence is reported by the comparator at any later step, and a request
made while the cores diverge is taken as wrong. The program is fixed at the
smallest form in which the rules meet: a normal store, two device stores to
one address, a device load and two normal stores to one word, the second of
which merges. The store buffer holds three entries and asks for a
checkpoint when full. The model has the checkpoint steps (halt with up to two
stores after the request, state save, the comparison wait, the parity check,
the drain and the commit), the rollback with the committed slot or a restart
when there is none, ``MAX_ROLLBACKS`` at 0 and the fatal state, one
``ENABLE`` clear and every ``ENABLE`` set, two faults in all (in a core or in
a buffered entry), and a device that keeps the ordered list of its writes.

It checks that memory and the device equal the image of the committed
checkpoint whenever no drain is under way, and a prefix of the checkpoint
being drained while one is, that no unchecked store reaches the system, that
a device load is issued only with the buffer empty, every earlier store
drained and an equal verdict, that a device load repeats only after a
rollback marked ``device_repeat``, that every checkpoint halt and every drain
ends, and that the program always can finish and commit. The state is
deadlock-checked. The model runs in under a second with about 61,000 states.

The forwarding model (``ls_forward.m``) is clock by clock. Core A presents
at most one request a clock to one word of two bytes, stores enter a buffer
of three entries with the merge rule of the specification, a load's look-up
address is registered at its grant, its match vector one clock later into a
queue of two, and the system answers at the earliest a clock after its
grant, with any grant and response delay. It checks every load's merged
bytes against the stores granted before it, in about 4,000 states.

Writing the models fixed these rules of the specification: a device load
waits ungranted behind buffered stores and is withdrawn at the halt; a load
closes the youngest entry to merging; the match vector is taken in the clock
after the grant from the entries valid then, not at the response; a mismatch
during a drain waits for the commit. The models leave out the register
slices, the comparator's latency, ``rst_ni``, the interval timer, the halt
timeout, slot errors and normal loads in the protocol model, and a
buffer entry that changes after the parity check: such a fault is drained
unseen (listed as a known issue).

Each rejected alternative is a constant that ``make model`` sets once to
confirm that it still fails.

Merged device stores (``MERGE_DEVICE_STORES``)
   The two device stores to one address merge into one entry. The device
   then sees one write, and its list stops being the program's.

Device load ahead of buffered stores (``DEVICE_LOAD_PASSES_STORES``)
   The device load is granted with the two device stores still buffered, so
   it reads the device before the stores that precede it.

Device load without its verdict (``DEVICE_LOAD_WITHOUT_VERDICT``)
   A fault makes the cores diverge before the device load, and the load is
   issued at once. The device is read by a wrong request.

No withdrawal at the halt (``NO_WITHDRAW_AT_HALT``)
   The buffer is full and the core's next store waits. A checkpoint halt
   that the core does not answer until its store is granted never ends.

Drain before the comparison (``DRAIN_BEFORE_COMPARE``)
   A fault makes the cores diverge before a store. The drain starts before
   the comparator has checked the last state word and writes the wrong store.

Rollback cuts the drain (``ROLLBACK_CUTS_DRAIN``)
   A mismatch during a drain starts the rollback at once. Memory then holds
   half a checkpoint that no slot describes.

Merge after a look-up (``MERGE_AFTER_LOOKUP``)
   A store that follows a load to the same word merges into the entry the
   load matched, so the load sees a store granted after it.

Match at the response (``MATCH_AT_RESPONSE``)
   The match vector is formed when the system answers. A store granted in
   between is then forwarded to the older load.

Oldest byte wins (``OLDEST_BYTE_WINS``)
   With two entries for one byte, the older one is forwarded.
