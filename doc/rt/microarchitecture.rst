Remote terminal microarchitecture
=================================

This manual describes how the units of ``ep_rt`` are joined. What is seen at
the ports, registers and message RAM is specified in the remote terminal
interface specification. Types, widths and enums are defined once in
``ep_rt_pkg`` and ``ep_common_pkg``, and the register map in
``ep_rt_reg_pkg``.

Units
-----

=============== ===================== =====================================================
Unit            Files                 Job
=============== ===================== =====================================================
encoder         ``ep_mnch_enc``       common with the bus controller, one a bus
decoder         ``ep_mnch_dec``       common with the bus controller, one a bus
command unit    ``ep_rt_cmd``         commands for this RT, supersede strobe, legality
message engine  ``ep_rt_msg``         one message at a time, replies, mode codes, status
buffer manager  ``ep_rt_buf``         descriptors, buffer addresses, commit, lock, swap
host unit       ``ep_rt_host``        AXI4-Lite slave, registers, counters, interrupt,
                                      RAM arbiter, log writer, post-reset pass, SRAM
=============== ===================== =====================================================

The top level ``ep_rt`` holds the reset synchronizer, the strap
synchronizers, the two encoders and decoders and the four units. There is
one clock and one internal reset ``rst_n``. The transmitter output flops are
reset by ``rst_ni`` directly, as in the bus controller.

Contracts between units
-----------------------

Decoder words
~~~~~~~~~~~~~

Both decoders' ``word_valid``/``word_o`` go to the command unit and to the
message engine. The message engine also takes ``sync_valid``, ``sync_tag``,
``hold`` and ``receiving`` of both decoders, and drives each decoder's
``blank`` from its encoder's ``active``.

Command unit to message engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``supersede_o`` (one bit per bus) pulses in the cycle a decoder delivers a
  command for this RT, combinationally from the decoder word, the latched
  address, ``BCAST_ENABLE`` and ``ENABLE``. The message engine aborts the
  other bus's encoder from it with no further register stage, so the pins
  are idle two clocks later.
* ``cmd_valid_o``/``cmd_o`` (``rt_cmd_t``) give the validated command a few
  cycles later, after the table read, with its legality and the descriptor's
  ``log_success`` and ``irq``. ``cmd_valid_o`` is a one-cycle pulse and
  always follows a ``supersede_o`` of the same bus.
* ``second_valid_o``/``second_o`` (``rt_second_t``) give, in the cycle the
  decoder delivers it, a valid transmit command for another RT that follows
  a receive command for this RT contiguously on the same bus.
* ``sender_of_broadcast`` in ``rt_cmd_t`` marks a transmit command for this
  RT that follows a broadcast receive contiguously on the same bus.

Message engine to buffer manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``start_valid``/``start`` (``rt_buf_start_t``), a one-cycle request, for
  every legal subaddress command that stores or sends data, at validation. The buffer manager reads
  the descriptor, applies a transmit swap, and answers ``start_done`` with
  the data address of word 0 (``start_addr``).
* ``rx_valid``/``rx_data``: one good receive data word, in order. The
  buffer manager writes it to the RAM within 64 clocks.
* ``tx_valid``/``tx_data``/``tx_ready``: transmit data words, read ahead,
  the first available before the reply starts.
* ``end_valid`` with ``end_commit``, a one-cycle request after
  ``start_done``: the message ends, committing or not. ``end_done`` follows
  when the state and its mirror are written.

Buffer manager and host unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``lock_valid``/``lock_value``/``lock_done``: a ``LOCK`` write.
  ``lock_valid`` rises with the write and stays high, with ``lock_value``
  stable and its bits 0 and 31 clear, until ``lock_done`` is high for one
  cycle. The host unit answers the write in that cycle.

Message engine and host unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``rt_cfg_t`` from the host unit's registers, ``rt_state_t`` to them.
* ``end_valid``/``end`` (``rt_end_t``)/``end_ready`` into the log writer
  and counters, a valid held until ready. The log writer queues four ends.
  ``end.log`` asks for an entry (``log_success`` already applied) and
  ``end.irq`` raises the ``LOG`` cause when that entry is written.
* ``failsafe``, ``reset_rt`` pulses for the interrupt causes.

Message engine and encoders
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The message engine offers words to both encoders on ``enc_valid`` (one bit
a bus) with a shared ``enc_word`` and ``enc_first``, and drives each
encoder's ``hold``, ``abort`` and ``stop``. It reads back ``ready``,
``started``, ``mid_parity``, ``active``, ``end`` and ``failsafe_trip`` of
each.

Message RAM ports
~~~~~~~~~~~~~~~~~

Every block requester has one ``ram_req_t``/``ram_rsp_t`` pair into the
arbiter in ``ep_rt_host``: the command unit (table and configuration-row
reads), the buffer
manager (descriptor, data and state rows) and the host unit's log writer and
post-reset pass. The arbiter serves one access a cycle and alternates the
block class with the host when both wait.

Command unit
------------

``ep_rt_cmd`` looks at the word of each decoder in the cycle it is
delivered. A word with a command sync, no error flag and the latched address
(or 31 while ``BCAST_ENABLE`` is set) is a command for this RT while
``ENABLE`` is set. That test is the supersede strobe, which leaves the unit
without a register. The same cycle also decides the RT-RT second command and
the sender-of-broadcast mark from one flag a bus, which records that the
previous word on that bus was a receive command for this RT to a subaddress
(own or broadcast, and broadcast alone for the mark).

Each bus has one slot for a command waiting for its look-up. A command on a
bus can only follow the previous one by a word, so one slot is enough. When
both slots are full the older is served first, and bus A first when both
came in the same cycle. The look-up reads the table row
``IllegalRowBase + index[11:6]`` and, for a subaddress command, the
descriptor's configuration row, whose ``log_success`` and ``irq`` travel with
the command. Both reads are requested in consecutive cycles, so without
contention ``cmd_valid_o`` follows the decoder word by about seven clocks.
The forbidden forms are decoded beside the reads and combined with the table
bit in the last cycle.

A command that has raised the strobe is always handed over, even when
``ENABLE`` is cleared before its look-up ends, so the engine sees exactly one
``cmd_valid`` for each strobe.

Message engine
--------------

``ep_rt_msg`` runs one message at a time and is split into six modules.

===================== ============================================================
Module                Contents
===================== ============================================================
``ep_rt_msg``         message registers, supersede and ends, encoder exchange, end
                      records
``ep_rt_msg_phase``   phase sequence, receive and RT-RT word checks, timer requests
``ep_rt_msg_xfer``    start, receive word and end exchange with the buffer manager
``ep_rt_msg_timer``   one-shot timer with a target in chip time
``ep_rt_msg_status``  ME, BCR, shutdowns, terminal flag inhibit, last command and
                      status, mode-code registers, ``sync_o`` and ``reset_rt_o``
``ep_rt_msg_end``     two-place queue of ``rt_end_t`` towards the log writer
===================== ============================================================

A validated command takes a snapshot of the status bits, ``DBC_ACCEPT``,
``RESP_DELAY`` and ``RTRT_TIMEOUT``, and of the data word of a transmit mode
code (``VECTOR``, ``BIT_WORD`` or the last command). The command then enters
one of the following phases.

=============== =====================================================================
Phase           Meaning
=============== =====================================================================
``IDLE``        no message
``RECEIVE``     data words expected; each good word goes to the buffer manager or,
                for a mode code, to the mode data register
``RTRT_WAIT``   second command seen, waiting for the transmitting RT's sync
``RTRT_WORD``   that sync counted, waiting for its status word
``REPLY_WAIT``  all words in, waiting for the reply time and a quiet line
``TRANSMIT``    status and data words on the pins
``SUPERSEDED``  ended by a superseding command, end record held until that
                command is handed over
=============== =====================================================================

Receive checks
~~~~~~~~~~~~~~

In ``RECEIVE`` a data word with an error flag or a command sync ends the
message as ``DATA_ERROR``, and a word without the contiguous flag as
``WORD_COUNT``. The decoder's ``receiving`` stays high over contiguous words,
so its fall before the last word is a missing word. A word whose sync never
comes on a line that stays active is caught by the timer, armed at each word
for the next sync's confirmation plus 64 clocks and cancelled by that sync.

Reply timer
~~~~~~~~~~~

The timer is armed with a base taken from a decoder tag and an offset, and
loads ``base + offset - time - 1`` into a down counter, so it fires in the
cycle whose chip time is ``base + offset``. A target already passed fires at
once. Only the low 17 bits of the times are used.

For a reply the base is the tag of the last word the RT received and the
offset ``1152 + RESP_DELAY - 97``. The status word is offered to the encoder
as soon as the phase is entered, and the encoder's ``hold`` is released in
the cycle the timer fires. The encoder starts in that cycle and the pins show
the sync one cycle later, at ``P + RESP_DELAY - 96``.

Line hold
~~~~~~~~~

``hold`` stays high while the message's decoder holds, so activity after
``P`` delays the start until the decoder decides. A confirmed sync in
``REPLY_WAIT`` ends the message as ``WORD_COUNT`` and stops the encoder,
which drops the waiting status word. When the hold falls the encoder starts
at once. A started pulse three cycles or more after the timer fired means
``R - P`` exceeds ``RESP_DELAY + 1`` and the outcome becomes
``LATE_REPLY``. A broadcast ends when the timer has fired and the line is
quiet. A message on a shut-down bus re-arms the timer at that point for the
length of the reply it withholds and ends when it fires.

RT-RT decision
~~~~~~~~~~~~~~

The second command arms the timer with its own tag as base and
``1152 + RTRT_TIMEOUT + DecConfirmDelay`` as offset. A sync with ``S`` at
``Q`` is confirmed exactly ``DecConfirmDelay`` after ``Q``, so a sync
confirmed while the timer runs is compared by its tag: ``S - P2`` at most
``RTRT_TIMEOUT`` counts, a later one ends the message as ``NO_STATUS``. The
timer firing with no sync in that cycle ends it as ``NO_STATUS`` too. The
decision is therefore made from the tag and is exact to the clock. The engine
keeps ``Q`` in the timer's 17 bits from the second command on and reads only
the sign of ``Q - S``, one carry chain behind the sync. That equals the
comparison of ``S - P2`` while ``S`` lies within 2^16 clocks after the second
command, which the timer ensures. The
status word that follows is checked for errors, command sync, the second
command's address, ME and busy, and the data words are then received as in
``RECEIVE``.

Superseding commands
~~~~~~~~~~~~~~~~~~~~

The supersede strobe drives ``stop`` of both encoders without a register, so
a transmission ends at the next clock edge and the pins are idle in the
following cycle. The strobe also freezes the message in progress with
``SUPERSEDED`` (another bus) or ``WORD_COUNT`` (its own bus), unless the
message ends normally in the same cycle, in which case that end stands. The
frozen end is emitted when the superseding command is handed over, which
lets a broadcast receive be dropped without trace when that command carries
the sender-of-broadcast mark. A counter of strobes not yet handed over tells
whether another command is already waiting. A command handed over while
another waits is frozen at once, which serves two commands in the same
cycle in the order the specification gives. Clearing ``ENABLE`` stops both
encoders in the same way and ends the message in progress as ``DISABLED``.

Ends
~~~~

A message ends in one cycle, in which the end record is pushed to the queue,
the status module sees the error or the mode code's effect, and the buffer
manager's exchange is closed. The queue holds the two ends that can follow
each other within a few cycles (a frozen message and a command frozen at
once). The buffer manager gets a one-cycle start when a legal subaddress
command with busy clear is validated, after the previous message's
``end_done``, and a one-cycle end with ``end_commit`` when the message ends.
Receive words wait in a one-word register until the start is answered. The
end waits for ``start_done`` and for that register to empty, so a word taken
in the cycle a message fails is still stored and counted. A start not yet
sent when its message ends is withdrawn.

The engine's assertions check one message at a time, one end for each
strobe, the buffer manager and host handshakes, that the two transmitters
are never active together, that no transmission starts on a shut-down bus or
while its decoder held, and that a stop idles the encoder at the next edge.

Buffer manager
--------------

``ep_rt_buf`` serves one message at a time. Its control sequence reads the
descriptor, resolves the buffer and answers ``start_done``, hands the data
words to the data mover, and applies the end to the state flops. The flops
and the state-row writer sit in ``ep_rt_buf_state``, the data mover in
``ep_rt_buf_data``.

==================== ===========================================================
Module               Contents
==================== ===========================================================
``ep_rt_buf``        control sequence, ``LOCK`` handshake, RAM port of the unit
``ep_rt_buf_state``  current, fresh, swap-applied and ring-pointer flops of the
                     64 descriptors, the 30 lock bits, dirty bits and the
                     lane-0 state-row writer
``ep_rt_buf_data``   data word addresses, receive writes, transmit read-ahead
==================== ===========================================================

A start reads the configuration row and then the state row of descriptor
``{transmit, subaddress}``. The state row gives ``message_count`` and
``wrap_count``, which live only in the RAM. One cycle after the second row
arrives, the sequence applies a pending transmit swap to the flops, picks the
buffer (the current one for transmit, the other one for receive) and pulses
``start_done`` with the address of word 0, a few cycles after the start is
taken when the RAM is free. A start that arrives while the last
end is still being applied waits for it. ``start_valid`` and ``end_valid``
are taken either as one-cycle pulses or held until their done pulse.

Data word ``k`` is at ``fixed | ((offset + k) & mask)``. Single and
ping-pong modes use a full mask with ``offset`` set to the buffer, so the
address wraps at the end of the RAM. Circular mode uses the ring mask, the
ring base as ``fixed`` and the ring pointer as ``offset``. A receive word is
written as one 16-bit lane of its row (lane ``address % 4``). A transmit word
is read as soon as the previous one is taken, so word 0 is valid a few cycles
after ``start_done`` and every later word within a few cycles of its
predecessor. The data mover holds one write or one read at a time.

An end waits until the last receive write has been granted and then updates
the flops in one cycle. A ping-pong receive end sets ``fresh`` when it
commits while the subaddress is locked, and flips the buffers when it
commits unlocked or when it fails unlocked with ``fresh`` still set (an
unlock that met the message). A circular end that commits advances the
pointer. A committing end then writes the whole state row, with
``message_count`` and ``wrap_count`` from the row read at the start and the
tag of the command, and ``end_done`` follows its grant. An end that changes
the flops without committing writes lane 0 of the row in the same way, and an
end that changes nothing answers ``end_done`` at once.

Every flop change sets the descriptor's dirty bit. The row writer takes the
lowest dirty descriptor and writes lane 0 of its state row (pointer, current,
fresh, swap-applied) from the flops as they are at the grant, so a row is
never written stale. The fresh clear of the first receive word, a transmit
swap and every unlock flip reach the RAM this way.

A ``LOCK`` request is taken into a register and applied in the first cycle
in which no end waits to reach the flops. It sets the 30 lock bits and flips
every subaddress that it unlocks with ``fresh`` set, except the subaddress of
an open message, whose flip is left to its end. A message is open from the
acceptance of its start, which may wait behind the end of the message before
it, to its end. ``lock_done`` is given once no
subaddress whose lock changed has a dirty state row.

The unit's RAM requests go out in fixed priority: the data mover, the
control sequence, then the row writer. Read data is returned to the data
mover or the control sequence by a record of the owner of each read in
flight.

The unit checks these rules in simulation.

======================== ============================================================
Assertion                Rule
======================== ============================================================
``CurrentNotWritten_A``  a ping-pong receive word never goes to the current buffer
``CurrentWhole_A``       a receive buffer becomes current only at an end that commits
                         or that wrote no word
``TxBufferStable_A``     the transmit buffer never changes while a message is open
``LockedStays_A``        a locked subaddress keeps its current buffer at an end
``OpenNotFlipped_A``     a lock write never flips the open descriptor
``StartWhenFree_A``      a start is taken only when no other start waits
``EndWhenOpen_A``        an end comes only after ``start_done``
``RxOneWrite_A``         a receive word never finds the previous write pending
``TxStable_A``           a transmit word stays valid and unchanged until taken
``ReadReturns_A``        every read return belongs to a read in flight
======================== ============================================================

Host unit
---------

``ep_rt_host`` joins the AXI4-Lite slave, the registers, the RAM window, the
arbiter with the SRAM wrapper, the post-reset pass and the log writer. The
slave and the arbiter are the bus controller's, shared from
``rtl/common/host``.

====================== ===========================================================
Module                 Contents
====================== ===========================================================
``ep_host_axi``        AXI4-Lite slave, one operation at a time, a write ahead of a
                       read, SLVERR outside the register and RAM windows
``ep_host_arb``        RAM arbiter and ``ep_sram_2048x64``, two-cycle reads
``ep_host_first``      lowest-index request picker used by the arbiter
``ep_rt_host_regs``    register file, strap latch, ``ENABLE`` refusal, range checks,
                       ``LOCK`` handshake, counters, interrupt causes and ``irq_o``
``ep_rt_host_ramport`` host RAM window, one row access an operation, state-row
                       writes refused
``ep_rt_host_init``    post-reset pass
``ep_rt_host_log``     end queue, counter pulses, log ring indices and row writes
====================== ===========================================================

An operation from the slave goes to the registers or to the RAM window.
Register reads and writes finish in the cycle they are presented, except a
``LOCK`` write, which drives ``lock_valid`` with ``lock_value`` and finishes
in the cycle ``lock_done`` returns. The host copy of ``LOCK`` is written in
that cycle. A refused write changes nothing and is answered with SLVERR at
once.

The arbiter serves the block requesters lowest index first: the post-reset
pass, the command unit, the buffer manager and the log writer. The host
window takes turns with that class when both wait, so a host access waits at
most two cycles for its grant. A grant is combinational from the request,
and every block requester holds its request and payload until granted.

The post-reset pass starts with the internal reset and writes state row
``2 * index + 1`` to 0 for the 64 descriptors, one row a grant. ``ENABLE`` is
refused while it runs, so no command reaches the RAM before it ends. With
the host taking every other cycle, the pass ends within 128 clocks.

The log writer takes every end that the message engine offers while its
queue of four has room. The outcome steps one of the four counters in the
cycle of the hand-over. An end with ``log`` set is queued with its two rows
already packed. The writer checks the ring, writes row 0, then row 1, and
advances the write index with the grant of row 1. A ring that is full when
the head is checked drops the entry, steps ``LOG_OVERFLOW`` and raises the
``OVERFLOW`` cause. The ``LOG`` cause is raised with the grant of row 1 when
the end carried ``irq``. A ``LOG_BASE`` or ``LOG_SIZE`` write restarts the
ring. An entry under way is written again from row 0 into the new ring, so
restarts a few clocks apart never hold the writer back.

``irq_o`` is a flop loaded with the OR of ``IRQ_STATUS`` masked by
``IRQ_MASK``, so it follows a new cause two cycles after the event.

Top level
---------

``ep_rt`` holds the reset synchronizer, six strap synchronizers
(``rt_addr_i`` and ``rt_addr_par_i``, parity in bit 5 of ``straps``), an
encoder and a decoder for each bus, and the four units. Every unit and the
synchronizers run on the internal reset. The encoders' output flops take
``rst_ni`` directly, so the transmitters are inhibited while the reset
synchronizer fills.

The encoders start a word as soon as the engine offers it. Their target is
``asap``, the frame input is 0, the gap is ``RtGapClks`` and the fail-safe
time is ``RtFailsafeClks``. The engine places each reply by the time it
offers the first word and holds the start through ``hold``, stops a
transmission through ``stop`` and withdraws a pending word through
``abort``.

The top level checks the following invariants in simulation.

=========================== ==============================================================
Assertion                   Rule
=========================== ==============================================================
``OneTransmitter_A``        the two transmitters are never enabled in the same cycle
``NotShutDown_A``           a bus never transmits while it is shut down
``LineQuietAtStart_A``      a transmission never starts while its decoder was receiving a
                            word in the cycle before
``NotWhileDisabled_A``      both transmitters are inhibited two cycles after ``ENABLE``
                            reads 0
``EndNeedsCommand_A``       every end taken by the host unit belongs to an open command
``OpenBounded_A``           at most two commands are open, the ending one and its successor
``EndsInTime_A``            a command is open for less than 2^17 clocks
``OverlapShort_A``          two commands are open together for less than 256 clocks
=========================== ==============================================================

A command is open from its ``cmd_valid`` until an end is taken. A command
with ``sender_of_broadcast`` set takes the place of the broadcast receive
that it drops, which ends with no end of its own. The ping-pong rules that
keep the host from reading a torn buffer are asserted inside ``ep_rt_buf``.
