Protocol models
===============

Two Murphi models check the parts of Epernay-BC in which requests meet on
shared state: the message and retry protocol between the scheduler, the
retry engine, the sequencer and the two buses, and the pipeline that captures
descriptors, accepts messages, commits configuration rows, flips ping-pong
buffers and updates the bus-health table. Both are kept at the smallest sizes
at which these requests collide. They are written from the architecture and
the interface specification, not from the RTL.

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
