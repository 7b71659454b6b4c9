Formal proofs
=============

Five blocks carry rules that simulation reaches too rarely to trust: the
Manchester encoder, the scheduler's aperiodic queue, the message RAM arbiter,
the retry engine and the event log writer. Each is proved on its own with
SymbiYosys, and each property is written a second time as concurrent SVA and
checked in the simulator under random traffic.

Harnesses
---------

A harness module in ``dv/formal`` instantiates one unit and an observer. The
observer is plain RTL that computes, from the unit's ports alone, the
reference values a property needs (the fail-safe limit taken with the first
word, the age of the last gap reference, one followed queue entry, the
content of one followed RAM row, the end report still owed for a message).
Every property is a clocked ``assert property`` of one expression, because
that is what the proof front end accepts. Cover statements show that each
checked case is reachable.

The proofs run k-induction with the smtbmc engine and Yices, and the one
bounded check runs with Bitwuzla. Where the property alone is not inductive,
the harness adds strengthening lemmas that tie the observer to the unit's own
registers. The lemmas are assertions too and are proved in the same run, so
they add no assumption. They name internal registers and state codes of the
unit and must follow it when the unit changes.

The RAM arbiter is proved with a model of the RAM macro that keeps one row,
chosen freely by the proof and then held, and returns arbitrary data for every
other row. The real macro is left out because the proof only needs one row to
show that data reaches its requester.

Assumptions
-----------

Inputs not named here are free in every cycle. Reset is low in the first
clock, and in the first three for the encoder, whose reset passes the reset
synchronizer.

=========== ===================================================================
Unit        Assumed of the neighbours
=========== ===================================================================
encoder     ``FAILSAFE`` is at least 1 (the register holds at least 43,520);
            the frame time counts up by one and restarts at 0 after a tick
queue       the scheduler takes the head only while ``head_go`` is high and no
            offer is open, accepts it into flight only while it is offered
            to run, pops it only while offered or in flight, returns it only
            from flight, gives at most one of these three per cycle, and
            captures only while asked to
arbiter     none besides the followed row staying the same
retry       the scheduler withdraws an accepted message at most once; the
            sequencer is ready only when idle, starts an attempt at most once,
            reports an end only for an armed attempt, and answers an abort
            only before a start
log writer  ``LOG_SIZE`` is 4 to 9; the ring settings change only in the
            cycle after a restart; the host moves its read index only forward
            over written entries; a grant comes only with a request
=========== ===================================================================

Properties and results
----------------------

The table gives the result of the last ``make formal``. "Proved" means
k-induction closed at the stated depth, which is an unbounded proof. "Bounded"
means that no counterexample exists within the stated number of clocks from
reset, which is enough for an event to wait behind three others and be
written, though not for the ring to fill. ``log_event_rows`` is bounded
because its proof would need the contents of the writer's event queue, which
the proof front end cannot name, and k-induction without them does not close.

========================= ========== ======================================== =================
Property                  Unit       Rule                                     Result
========================= ========== ======================================== =================
enc_never_both_high       encoder    ``tx_p`` and ``tx_n`` never both high    proved, k = 8
enc_idle_when_inhibited   encoder    both pins low while ``tx_inh`` is high   proved, k = 8
enc_failsafe_bound        encoder    active no longer than the ``FAILSAFE``   proved, k = 8
                                     taken with the first word
enc_start_from_idle       encoder    a start follows an idle cycle            proved, k = 8
enc_start_when_armed      encoder    a start needs a first word that was      proved, k = 8
                                     neither aborted nor dropped by a trip
enc_start_not_held        encoder    no start in the cycle after ``hold``     proved, k = 8
enc_start_after_gap       encoder    a start comes at least ``GAP`` clocks    proved, k = 8
                                     after the last gap reference
enc_start_not_early       encoder    a scheduled start is never before its    proved, k = 8
                                     target frame time
enc_start_on_time         encoder    an armed first word starts in the cycle  proved, k = 8
                                     its target, the gap and an idle
                                     transmitter allow, unless held
aper_count_bound          queue      at most 16 entries queued and 32 places  proved, k = 4
                                     held, ``APER_STATUS`` not above them
aper_status_count         queue      ``APER_STATUS`` counts the entries not   proved, k = 4
                                     ended by a flush
aper_no_pop_empty         queue      no pop from an empty queue               proved, k = 4
aper_flush_frees          queue      a push is taken in the cycle after a     proved, k = 4
                                     flush that found no skip end owed
aper_entry_kept           queue      an entry stays queued until its pop      proved, k = 4
aper_entry_order          queue      an entry reaches the head in push order  proved, k = 4
                                     with its own index
aper_entry_flush          queue      an entry is a skip exactly when a flush  proved, k = 4
                                     came after its push while it was neither
                                     accepted nor failed
aper_full_refused         queue      a push is refused only when 16 entries   proved, k = 4
                                     are queued or when they and the flushed
                                     entries owed a skip fill all 32 places
arb_one_grant             arbiter    at most one grant per cycle              proved, k = 4
arb_grant_to_requester    arbiter    a grant only to a requester              proved, k = 4
arb_no_idle               arbiter    a cycle with a request grants one        proved, k = 4
arb_host_wait             arbiter    the host waits at most two cycles        proved, k = 4
arb_block_wait            arbiter    the block class waits at most two cycles proved, k = 4
arb_read_return           arbiter    every read is answered once, to its own  proved, k = 4
                                     requester, two cycles after its grant
arb_read_data             arbiter    a read returns the bytes last written    proved, k = 4
                                     through the arbiter
retry_end_owed            retry      no end report without an accepted offer  proved, k = 6
retry_offer_after_end     retry      no new offer before the end report, or   proved, k = 6
                                     the requeue, of the last one
retry_arm_bound           retry      at most 1 + retries attempts are armed   proved, k = 6
retry_attempts_reported   retry      the end report counts the attempts that  proved, k = 6
                                     started
retry_bus_choice          retry      a forced bus holds for every attempt;    proved, k = 6
                                     otherwise each retry takes the other
                                     bus, except a first retry under
                                     same-bus-first
retry_started_once        retry      ``started`` once per message             proved, k = 6
retry_withdrawn_unstarted retry      a started message is never withdrawn     proved, k = 6
log_rows_before_index     log writer ``LOG_WR_INDEX`` moves by one, only      proved, k = 6
                                     after row 0 and then row 1 are written
log_row_slot              log writer rows go only to the entry at the write   proved, k = 6
                                     index
log_no_overrun            log writer the write index never runs onto the read proved, k = 6
                                     index
log_event_kept            log writer an accepted event stays queued until it  proved, k = 6
                                     leaves the writer
log_event_rows            log writer an event's two rows carry its own tag    bounded, 18 clocks
                                     and fields, in acceptance order
log_drop_counted          log writer every drop counts once in                proved, k = 6
                                     ``LOG_OVERFLOW``
========================= ========== ======================================== =================

``aper_full_refused`` is checked in its own task (``aper_full``) with the
queue's other lemmas. It follows the interface specification, by which a
flush frees the places of the entries it ends while their skip ends still
pass the retry engine, in up to 32 places shared with the queued entries.
The cover task does not reach a wrap of that ring within its 40 clocks,
because a wrap needs 33 pushes. The wrap is reached by the concurrent twins
below ("ring wraps").

Concurrent twins
----------------

Without ``FORMAL`` each harness instantiates a checker from ``dv/formal/sim``
in place of the proof statements. The checkers state the same rules as
concurrent SVA, with implications, ``until``, ``$past`` and local variables
where the rule has a temporal form (the fail-safe count, the order of every
queued entry, the attempts of every message), and read the observer where it
supplies the reference value. The testbench ``tb_formal`` drives all five
harnesses at once with random traffic that keeps the assumptions above, resets
the harnesses now and then, and runs 400,000 clocks. Its cocotb test fails on
any assertion and when one of the counted cases (fail-safe trips, aborts,
starts after a hold, starts that land on the next tick, a full queue, flushed
heads, returned heads, ring wraps, host waits, reads of a fully written row,
retries up to the last permitted attempt, requeued withdrawals, aborted
attempts, log drops and restarts during an entry) was not reached. In the last
run every case was reached and every twin held.

The twin of a property carries its name in mixed case with ``_A`` appended
(``enc_failsafe_bound`` becomes ``EncFailsafeBound_A``). The read return of
the arbiter has two twins, one for each direction. ``aper_entry_kept`` and
``log_event_kept`` have none of their own, because the order twins end only at
the entry's pop.

Running
-------

``make formal`` runs every proof task and then the twins, and fails when a
proof fails or stays undecided or the simulation fails. ``make formal-enc``,
``formal-aper``, ``formal-arb``, ``formal-retry``, ``formal-log`` and
``formal-sva`` run one part. Work folders and logs go to ``build/formal``. The
whole target used 6 minutes of processor time in its last run, four of them
in the bounded log check, which runs on one core.

Not covered
-----------

The proofs are safety properties. That a message eventually ends, or that a
queued entry eventually leaves the queue, depends on the sequencer and the
scheduler and is not proved. The encoder proof does not check the Manchester
levels of the words. The queue proof leaves out the fit check and the fit
timeout. The retry proof does not check the first bus against the health
table, the ping-pong buffer or the health events. The content of the log rows
is checked only to 18 clocks from reset. The decoder, the sequencer, the
health table and the descriptor commit have no proof.

Remote terminal buffer manager
------------------------------

The ping-pong rules of ``ep_rt_buf`` decide whether the host can ever read a
torn buffer, and they hinge on races between a message end, a ``LOCK`` write
and the state-row writer that random traffic meets rarely. They are proved on
the unit alone with the harness ``rt_buf_formal`` and the observer
``rt_buf_observer``.

The harness gives the unit a RAM port whose grant is free in every cycle and
whose reads return two cycles after their grant. Read data is free, except
that the receive configuration row of one followed subaddress reads the same
value every time. The followed subaddress (1 or 2) is chosen by the proof and
then held. The observer follows that subaddress's receive and transmit
descriptors from the unit's ports and its descriptor flops.

The proof runs at a small size: commands go to subaddresses 1 and 2 only,
with one to three data words, and ``LOCK`` writes set only bits 1 and 2. The
unit's widths are those of the product, so the other 60 descriptors are
present and are shown to stay at their reset values.

================== ============================================================
Neighbour          Assumed
================== ============================================================
message engine     a start is raised only when no message runs and is held
                   unchanged or dropped after one cycle; an end follows the
                   start's done, is held with the same commit or dropped after
                   one cycle; a receive word comes only while its message runs
                   and before its end, never beyond the word count and never
                   while the previous word's write waits for its grant; a
                   receive end commits only after every word
host unit          a ``LOCK`` request stays raised with the same value until
                   its done
================== ============================================================

========================= ======================================== =============
Property                  Rule                                     Result
========================= ======================================== =============
rt_rx_other_buffer        a ping-pong receive starts at the buffer proved, k = 8
                          that is not current
rt_rx_write_place         each receive word is written to the lane proved, k = 8
                          of word ``k`` of that buffer while the
                          current buffer is the one of the start
rt_rx_whole               the receive buffer becomes current only  proved, k = 8
                          when no word has been written to it
                          since the last commit
rt_tx_sends_current       a ping-pong transmit starts at the       proved, k = 8
                          current buffer after any swap
rt_tx_buffer_stable       the transmit buffer does not change from proved, k = 8
                          the start to ``end_done``
rt_lock_after_rows        a ``LOCK`` done that changes the lock    proved, k = 8
                          bit comes after the full state row of a
                          commit decided before or with the write
                          or while the write waits to be applied,
                          and after a state row that carries the
                          flip of its own unlock
rt_row_mirror             every state row written carries the      proved, k = 8
                          descriptor's flops of that cycle
========================= ======================================== =============

Eighteen strengthening lemmas (``rt_lemma_*``) tie the harness's handshake
flags and the observer to the unit's state register, the data mover, the read
owner pipeline, the lock register and the dirty and waiting bits. They name
internal registers and state codes of ``ep_rt_buf`` and must follow it. The
cover task reaches a flip at a commit, a flip at an unlock, a transmit swap
and a ``LOCK`` write raised while a commit is decided, each within 13 clocks.

``rt_buf_bench`` drives the same harness in ``tb_formal`` with random traffic
that keeps these assumptions, and the twins in ``rt_buf_sva`` check the
observer's results as concurrent assertions. The test also requires messages,
both kinds of flip, swaps and ``LOCK`` writes behind a decided commit to be
reached.

``make formal-rt_buf`` runs the proof and cover tasks, in about 25 seconds of
processor time, and ``make formal`` includes it.

The rule on ``LOCK`` is proved for ping-pong descriptors only. A single-mode
receive commit changes no flop, so a ``LOCK`` done can come before its state
row (message count and tag) is written. The proof does not cover
circular-mode pointers, the data words themselves or more than two
subaddresses.

Remote terminal message engine
------------------------------

The rules that keep the remote terminal off the wrong bus and give every
command one end depend on races between the two buses, the command look-up
and the reply timer, which random traffic meets rarely. They are proved on
the command unit, the message engine and both encoders together, with the
harness ``rt_msg_formal`` and the observer ``rt_msg_observer``. The units
keep the product's widths and timer lengths. The harness is small because
the decoders, the buffer manager, the host unit and the RAM are left out and
their ports are free inputs under the rules below. The reset reaches the
encoders' pin flops directly, without the reset synchronizer.

================ ==============================================================
Neighbour        Assumed
================ ==============================================================
decoders         every word and sync tag is at most 1,280 clocks old when it
                 is delivered; a confirmed sync is followed by its word within
                 1,280 clocks, with no other sync between; ``hold`` stays high
                 at most 1,280 clocks after its rise or after a sync; a bus
                 delivers a command for this RT only after the command unit
                 has taken the previous one from that bus
RAM arbiter      a request of the command unit is granted within two waiting
                 cycles, and its read data follows two cycles after the grant
host unit        ``RESP_DELAY`` is 320 to 768 and ``RTRT_TIMEOUT`` 256 to
                 8191; the address is not 31; every other field may change in
                 any cycle
buffer manager   a done answers only a start or end that is waiting for it;
                 transmit data and ``end_ready`` are free
================ ==============================================================

The last decoder rule stands for the spacing of words on one bus. Words
arrive at least 1,280 clocks apart, and ``rt_lemma_lookup`` proves that a
look-up ends within 28 clocks of its command word.

========================= ========================================== ============
Property                  Rule                                       Result
========================= ========================================== ============
rt_one_bus                ``tx_inh`` is never low on both buses      proved, k = 4
rt_not_shut_down          a transmitter is never active on a bus     proved, k = 4
                          that is shut down
rt_supersede_stops        both buses' pins are idle in the two       proved, k = 4
                          cycles after the supersede strobe
rt_record_owed            an end record belongs to the validated     proved, k = 4
                          command without an end (its command word,
                          tag and bus), and to none that was dropped
rt_ended_before_next      a command has ended, by its record or by   proved, k = 4
                          the drop of a broadcast receive for its
                          sender, by the next validation
rt_end_bound              an open command ends within 45,343 clocks  proved, k = 4
                          of its last event (below)
========================= ========================================== ============

The end records are observed where the engine pushes them into its queue
towards the log writer. A broadcast receive followed by a transmit command
for this RT on its bus is dropped with no record, as the interface
specification states, and the observer counts that drop as its end.

End bound
~~~~~~~~~

The events of a message are its validation, a word, sync or release of
``hold`` on its bus, a start or mid-parity of its transmitter, and a command
for this RT on either bus. The bound is the longest wait from one event to
the next while the message is open, taken over the phases. A timed wait is
its timer's offset less one clock at most, because the timer fires in the
cycle before its target and a tag is never later than the delivery of its
word.

===================== ================================================= ==========
Wait                  Reason                                            Clocks
===================== ================================================= ==========
next data word sync   the watch timer from the last word's ``S``        1,425
                      (``S + 1280 + 82 + 64``)
word after its sync   decoder rule                                      1,280
RT-RT status          ``Q`` and the decoder's confirmation, from ``S``  9,424
                      of the second command (``1152 + 8191 + 82``)
reply start           ``P + RESP_DELAY - 96``, from ``S`` of the last   1,822
                      word (``1055 + 768``)
reply held by line    reply start and a ``hold`` of 1,280               3,102
reply on a shut-down  held reply start and the 33 words withheld        45,342
bus                   (``33 * 1280``)
transmitted word      from one mid-parity to the next                   1,312
superseded message    look-up of the superseding command                29
===================== ================================================= ==========

The largest wait, a message on a shut-down bus with the longest
``RESP_DELAY`` and a held reply of 32 data words, gives the bound of
45,343 clocks with the cycle of the end itself. The other phases are bounded
well below it.

Lemmas and twins
~~~~~~~~~~~~~~~~

Twenty-seven strengthening lemmas (``rt_lemma_*``) tie the observer to the
encoders' buffer and sending state, the message phase, the strobes not yet
handed over, the reply flags, the timer count and the look-up state of the
command unit. They name internal registers and state codes of ``ep_rt_cmd``,
``ep_rt_msg`` and ``ep_mnch_enc`` and must follow them. The cover task
reaches an end record, a superseding command while a status word waits in
an encoder and the drop of a broadcast receive, each within 12 clocks. A
transmission takes longer than the cover depth and is reached by the twins.

``rt_msg_bench`` drives the same harness in ``tb_formal`` with two decoder
models that send commands for this RT, for another RT and for all, mode
codes (shutdown, override, reset and others), data words, RT-RT second
commands and status words, parity errors, missing words and noise that forms
no sync, on both buses at once. The twins in ``rt_msg_sva`` check the
properties above as concurrent assertions, the supersede rule with a
repetition and the end rules with ``until``. The test requires end records,
replies, transmissions stopped by a superseding command, dropped broadcast
receives and ends on a shut-down bus to be reached.

``make formal-rt_msg`` runs the proof and cover tasks, and ``make formal``
includes it. In its last run the proof took 10 seconds of processor time and
the cover task 16.

The proof does not cover the decoders, whose rules above are assumed, the
queue from the engine to the log writer, the content of the end records
beyond their command, tag and bus, or the rule that no transmission starts
on a line another sender occupies. It also does not show that the engine
makes progress when events keep coming. The bound only limits the gap
between two events.

Lockstep comparator
-------------------

The rules of ``ep_lockstep`` that random programs reach least often sit in
five units, which are proved in three groups at small sizes: the input
replay with the comparator, the data path with the store buffer, and the
checkpoint controller. Each group has a harness of its own, and each
property has a concurrent twin in ``dv/formal/sim``.

================== =========================================== ==================================
Harness            Units                                       Size
================== =========================================== ==================================
``ls_compare``     ``ep_lockstep_replay``,                     ``Stagger`` 1, 2 and 4
                   ``ep_lockstep_compare``
``ls_data``        ``ep_lockstep_data``, ``ep_lockstep_store`` ``Stagger`` 2, 32 entries
``ls_ckpt``        ``ep_lockstep_ckpt``                        ``Stagger`` 2, ``StateWords`` 2,
                                                               ``H`` 3, ``L`` 3, ``RESET_HOLD``
                                                               1 or 2, ``n`` up to 3
================== =========================================== ==================================

The store buffer has no depth parameter, so its proofs keep the 32 entries
and follow one store or one load chosen freely by the proof. The drain
observer models the buffer by the rules of the interface specification (an
entry count, the youngest entry's word and device flag, and whether a load
was granted since it was written) and follows one granted store to its
place in the drain. The forwarding observer keeps, for one word chosen by
the proof, the youngest buffered byte of every lane, and follows one normal
load to that word through the system port to its response. The device
observer keeps the clock in which a device load was first presented and the
comparator's verdict on that clock.

In the checkpoint harness the two checkpoint slots are replaced by
``ls_slots_formal``, whose restore data and correction flags are free in
every clock and whose valid flag follows commits as in the RTL. The proof
front end does not take the ``$onehot`` of the SECDED decoder, and the free
model also opens every restore outcome, a corrected and an uncorrectable
word included.

Assumptions
~~~~~~~~~~~

================== ==============================================================
Neighbour          Assumed
================== ==============================================================
checkpoint         (``ls_data``) a drain starts with the data path quiet and no
controller         flush, and ``drain_i`` stays high to the clock of
                   ``drain_done_o`` or one clock more; a flush comes only with
                   the data path quiet, grants stopped and no drain; responses
                   are dropped only with grants stopped
system data port   (``ls_data``) a response only for a granted request, at the
                   earliest in the clock after its grant
host unit          the device regions stay the same; (``ls_ckpt``) the settings
                   stay the same, ``RESET_HOLD`` is 1 or 2, ``HALT_TIMEOUT`` 16
                   or more, a start comes only with the ports quiet and
                   ``ENABLE`` is high in the clock after it
core A             (``ls_ckpt``) halted only after a halt request seen out of
                   reset in the clock before, and until its release; halted
                   within 3 clocks of the request; a device load is granted
                   only with grants enabled and the halt request low
system ports       (``ls_ckpt``) quiet within 3 clocks of the last grant, and
                   quiet while grants stay stopped
store buffer       (``ls_ckpt``) done and drain errors only in a drain; an empty
                   drain ends in the clock after its start, and ``n`` stores
                   within ``n + 5`` clocks of it
================== ==============================================================

Core A's requests, the system's grants and data, the comparator reports,
the alerts, the parity flag and the checkpoint triggers are free in every
clock.

Properties and results
~~~~~~~~~~~~~~~~~~~~~~

With ``Stagger`` 2 and ``StateWords`` 2 the checkpoint budget is
``n + 23`` clocks from the first halted clock to the halt release, and the
rollback budget ``RESET_HOLD + n + 45`` clocks to the ``RB_RELEASE`` or
``FATAL`` phase. A rollback is timed from the clock in which core B drove
the difference (the report less 2 clocks) or from the alert. A rollback
started by a fault kept during another rollback is timed from its own start,
because the budget does not include the rollback in progress.

=========================== ============================================ ===============
Property                    Rule                                         Result
=========================== ============================================ ===============
ls_replay_reset             core B's inputs are all 0 for ``Stagger``    proved, k = 6
                            clocks after reset                           (k = 8 at 4)
ls_replay_delay             core B's input vector is core A's of         proved, k = 6
                            ``Stagger`` clocks earlier                   (k = 8 at 4)
ls_compare_report           a report without the self-test flag comes    proved, k = 6
                            exactly when core B's outputs differ from    (k = 8 at 4)
                            core A's of ``Stagger`` clocks earlier while
                            enabled, 2 clocks after core B drove them
ls_compare_first_bit        the report gives the lowest differing bit    proved, k = 6
                            and its group                                (k = 8 at 4)
ls_compare_checked          ``checked`` only for an enabled clock with   proved, k = 6
                            no difference                                (k = 8 at 4)
ls_write_in_drain           no system write outside a drain              proved, k = 4
ls_drain_count              a drain writes as many entries as the rules  proved, k = 4
                            leave in the buffer, all before its done
ls_drain_watched_write      the watched store is written in the drain's  proved, k = 4
                            write of its entry in program order, with
                            its word and its bytes that no later merge
                            overwrote; an entry it opened carries
                            exactly the bytes merged into it
ls_drain_watched_once       the watched store's entry is written before  proved, k = 4
                            the drain's done
ls_forward_youngest         the watched load's response, in the clock    bounded, 8
                            after the system's, holds in every byte the
                            youngest store to the word granted before it
                            that enables the byte, else the system's
                            byte, and the system's word with ``err``
ls_device_checked           a device load is granted only after          proved, k = 4
                            ``Stagger + 2`` clocks of the same request,
                            with an equal verdict and no report in the
                            grant clock
ls_device_empty             a device load is granted only with no store  proved, k = 4
                            buffered
ls_device_not_halted        no device load grant while the halt request  proved, k = 4
                            is high
ls_device_issue             a device read on the system port comes from  proved, k = 4
                            a granted device load
ls_ckpt_halt_held           the halt request stays high from a           proved, k = 20
                            checkpoint start to its commit, and is low
                            in the commit clock
ls_ckpt_drain_checked       a drain starts only at least ``Stagger + 4`` proved, k = 20
                            clocks after the last state word's address,
                            with no report or alert since the checkpoint
                            start (other than in the ``Stagger + 2``
                            clocks after core A's reset) and no parity
                            error in the clock before
ls_rollback_event           one ``ROLLBACK`` event in every clock that   proved, k = 20
                            enters ``RB_QUIESCE``, and none otherwise
ls_ckpt_bound               a checkpoint commits, rolls back or stops    proved, k = 20
                            within its budget of the first halted clock
ls_rollback_bound           a rollback reaches ``RB_RELEASE`` or         proved, k = 20
                            ``FATAL`` within its budget
=========================== ============================================ ===============

"Proved" means that k-induction closed at the stated depth. The forwarding
rule is bounded: no counterexample exists within 8 clocks of reset, which
covers up to three stores ahead of the watched load. Its k-induction did not
close within the time of a CI run with the strengthening tried (the
youngest byte over all 32 entries, the look-up queue and the load's place in
the response queue), so the full buffer is reached only by the twin.

An earlier wording of the specification asked for the equal verdict on
the very clock in which a device load was first presented. A bounded check
of that rule found a grant on the verdict of a later copy of the same,
unchanged request (the first clock's verdict missing without a report, as in
the clock of a report-mode self-test injection). No unchecked request
reaches the device that way, so the specification now states the rule that
``ls_device_checked`` proves.

The harnesses carry strengthening lemmas (``ls_lemma_*``): one on the age
of the watched clock in ``ls_compare``; twelve in ``ls_data`` tying the
controller model and the observers to the buffer count, the drain index and
outstanding count, the data path's slice, response queue and device load
hold; and eight in ``ls_ckpt`` bounding the phase counters, tying the
observer's mute to the controller's and the elapsed clocks of a checkpoint
or rollback to its phase. They name internal registers and state codes of
the units and must follow them. The cover tasks reach a merge into the
watched entry, a watched entry written after merges, a load with forwarded
and system bytes, a device load grant, a commit after a drain, an abandoned
checkpoint, the fatal state and a rollback release timed from a drain.

Lockstep twins
~~~~~~~~~~~~~~

Without ``FORMAL`` the harnesses instantiate ``ls_compare_sva``,
``ls_data_sva`` and ``ls_ckpt_sva``. The replay and comparator rules are
written with ``$past`` and a local variable carried over the comparator's
2 clocks, the drain count with a local variable counted down to the done,
the forwarded response with a local variable carried to the next clock,
and the halt request with ``until``; the other twins read the observers'
results. The twin of a property carries its name in mixed case with ``_A``
appended, and ``ls_ckpt_halt_held`` has a second twin, ``LsCkptRelease_A``,
for the release in the commit clock.

``ls_tb_formal`` drives the three harnesses with random traffic that keeps
the assumptions above (the data harness through run, halt, drain and
rollback phases on eight normal and two device words), resets them now and
then and runs 300,000 clocks. Its test fails on any assertion and when a
counted case was not reached: reports, equal verdicts, mismatch-mode
self-tests, drains, merges into the watched entry, watched entries written
after merges, loads with forwarded and system bytes, device load grants,
commits, commits after a drain, abandoned checkpoints and fatal entries.

Running the lockstep proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal-ls`` runs every lockstep proof and the twin run, and fails
when one fails or stays undecided. ``LS_FORMAL_TARGETS`` lists them, apart
from the other blocks' targets, so that a CI step can run the lockstep's
share alone. Work folders and logs go to ``build/ls-formal``.

============================== ===================================== ============= ===============
Target                         Runs                                  Last result   Processor time
============================== ===================================== ============= ===============
``formal-ls_compare``          three proofs and the cover task       passed        74 s
``formal-ls_drain``            proof and the data harness's cover    passed        149 s
                               task
``formal-ls_forward``          bounded check                         passed        36 s
``formal-ls_device``           proof                                 passed        6 s
``formal-ls_ckpt``             proof and cover task                  passed        23 s
``formal-sva-lockstep``        the twins in ``ls_tb_formal``         passed        12 s
============================== ===================================== ============= ===============

The drain proof is the longest, and on a loaded machine it can take three
minutes of wall time.

Not covered by the lockstep proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The proofs are of units, and the top level's reset gating, the fetch path
and the host unit have none. The data path's proof does not cover the drain
error report or the store parity, and the checkpoint proof does not check
the slot contents or the SECDED code. The checkpoint budgets are proved for
the small sizes above and for a drain that the store buffer finishes within
``n + 5`` clocks, which the store buffer's own proofs do not show. That a
checkpoint is ever started is not proved.
