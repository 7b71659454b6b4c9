Microarchitecture
=================

This manual describes how the units of Epernay-BC are joined inside ``ep_bc``.
What is seen at the ports, registers and message RAM is specified in the
interface specification (``interface.rst``). Types, widths and enums are
defined once, in ``ep_common_pkg`` where the remote terminal shares them and
in ``ep_pkg`` otherwise, and the register map in ``ep_reg_pkg``. The
encoder, the decoder, the wrappers and the AXI slave and RAM arbiter are
common units in ``rtl/common``.

Clock, reset and time
---------------------

The block has one clock. ``ep_rst_sync`` samples ``rst_ni`` through two flops
and drives the internal reset ``rst_n``, so the core enters and leaves reset
two clocks after ``rst_ni`` changes. Every control flop has an asynchronous
active-low reset on ``rst_n``. Because ``rst_n`` changes only after a clock
edge, the pins of the message RAM never change inside the macro's setup and
hold window when ``rst_ni`` falls. The transmitter output flops alone are
reset by ``rst_ni`` directly, so both transmitters are inhibited at once.
The synchronizer flops have no reset of their own, so after power-up
``rst_n`` is unknown until the clock has sampled ``rst_ni`` low twice.
``rst_ni`` must therefore be held low for at least two clock edges.

Pin times
~~~~~~~~~

A time point is the value of ``chip_time_i`` in the first cycle in which a pin
shows the new level. For an output this is the cycle after the clock edge that
loaded the output flop. For an input it is the cycle in which the new level is
first present at ``rx_p_i``/``rx_n_i``. The frame time (``frame_t.now``) is 0
in the cycle after the tick edge and counts up by one per clock.

Frame time base
~~~~~~~~~~~~~~~

``ep_sched`` drives ``frame_t`` to the encoders and the host.

========= ===================================================================
Field     Meaning
========= ===================================================================
tick      ``sync_i`` is high in this cycle and is taken as a frame tick, so
          the next edge is ``T0``
running   frames are running (``ENABLE`` set and ``START_TIME`` reached)
frame     frame sequence number, incremented at every tick edge
now       frame time, 0 in the cycle after the tick edge
========= ===================================================================

The timer keeps one flag per epoch that marks where a run of frames began.
The list walker takes the minor frame of the list it enters from the timer
for the current and the next frame. For an older frame it counts on from
the frame before, or starts at 0 where a run began.

A ``target_t`` names the frame number and offset of a scheduled start, or
``asap``. An encoder holding a first word whose target is not ``asap`` may
start only when the next values of ``frame`` and ``now`` (``tick`` taken into
account) equal the target frame with ``now`` at least the target offset. The
pins then show the sync in the cycle in which ``now`` equals the offset, so a
start at offset 0 is in the first cycle of the frame.

Message RAM ports
-----------------

Every block requester has one ``ram_req_t``/``ram_rsp_t`` pair into the
arbiter in ``ep_host``.

* ``req`` is held, with ``write``, ``addr``, ``wdata`` and ``lanes``
  unchanged, until ``gnt`` is high in the same cycle. A new request may follow
  in the next cycle.
* ``lanes`` enables the four 16-bit lanes of a write (lane 0 is bits 15:0).
* A read returns ``rdata`` with ``rvalid`` exactly ``RamReadLatency`` cycles
  after its grant cycle. Accesses of one requester complete in grant order.
* Priority inside the block class is sequencer, health table, scheduler, then
  the host's own end and log writer. The host's AXI accesses alternate with
  the block class when both wait, so either waits at most two cycles.

Events
------

Each unit that logs has one ``event_t`` port with ``valid``/``ready``. A
unit holds ``valid`` and the event until ``ready``. The host time-tags an
event with ``chip_time_i`` in its acceptance cycle, unless the unit supplies a
tag field in ``detail``.

Scheduler to retry engine
-------------------------

* ``offer_valid``/``offer_ready``: one ``offer_t``. The retry engine is ready
  only when no message is in flight, its last end report has been taken, and
  the health table is not busy. The offer kind is ``OFFER_RUN`` for a message
  to run, ``OFFER_SKIP`` for an entry that ends at once as skipped, or
  ``OFFER_FAIL`` for one that ends at once with ``fail_outcome``. Skips and
  immediate failures go through the retry engine so that every end has one
  path to the host.
* ``ep_sched`` raises ``offer_valid`` for a scheduled run of the current
  frame from ``AcceptLead`` (64) clocks before its start. Until then the
  entry waits in the lookahead slot, so the engine stays free for an
  aperiodic head that fits ahead of it. An entry of the next frame (of frame
  0 before the first tick) is offered at once when its offset is below 64,
  because the tick may come early, and otherwise after the tick. An
  out-of-order entry is offered at once.
* The slot keeps an offered entry (``slot_held_q``) until it starts or ends.
  When an aperiodic head fits while an early entry waits, ``ep_sched``
  withdraws the entry with requeue, so it ends nowhere, and offers it again
  from the slot once the head has been taken. Its ``OUT_OF_ORDER`` record is
  written at the first acceptance only: the slot marks the held entry as
  logged (``slot_ordered_q``) and each offer carries a copy of that mark, so
  a drop that empties the slot while the offer waits does not log it again.
  An end record without bus activity
  fits only with ``EndRoom`` (64) clocks of room, which covers its pass and
  the entry's new acceptance.
* ``busy`` is high from acceptance until the end report has been taken.
* ``started`` pulses once per message, in the cycle its first sync is on the
  pins.
* ``withdraw`` is a one-cycle pulse asking to withdraw the accepted message.
  ``withdraw_requeue`` qualifies it: the message returns to the scheduler
  with no end report (an aperiodic message that no longer fits). Otherwise it
  ends as skipped. After a withdraw exactly one of three things follows:
  ``started`` (in the same or a later cycle, the start won), ``withdrawn``,
  or ``busy`` falling with neither (the message had already ended at once,
  as a skip, an immediate failure or a descriptor error). A withdraw that
  meets ``started`` in the same cycle is ignored.

Aperiodic queue
---------------

``ep_sched_aper`` keeps the descriptor indices of the aperiodic queue in a
ring of 32 flop rows with one head pointer. From the head, the ring holds an
accepted or failed head that a flush spared (``kept_q``), then the flushed entries that
still owe their skip end (``owed_q`` of them), then the queued entries. The
head is always the oldest row, so entries leave in push order whichever
group they belong to, and a head in the owed group is offered as
``OFFER_SKIP``. A head that is flushed after it was offered to run is
withdrawn once accepted, and ends as skipped unless its start wins the
withdraw handshake.

=============== ===================================================================
Register        Meaning
=============== ===================================================================
``head_ptr_q``  ring row of the head
``queued_q``    queued entries, read by ``APER_STATUS``, 0 to 16
``owed_q``      flushed entries whose skip end has not been accepted, 0 to 32
``kept_q``      the head is an accepted or failed entry in front of the owed group
``failed_q``    the head has ended as ``NEVER_FITS`` or ``FIT_TIMEOUT``
=============== ===================================================================

A flush moves the whole queued group into the owed group in one cycle by
changing the two counts, and no row is copied. Only the head in
``HEAD_FLIGHT``, or a head that has failed, stays queued, with ``kept_q`` set
when owed entries follow it. A head fails when it is ready while frames run
and never fits or has timed out. ``failed_q`` then holds the decision and
its outcome until the head's pop, so neither a flush nor frames that stop
change how it ends.
A push writes the row at head plus ``owed_q + queued_q`` and is refused when
``queued_q`` is 16 or the two counts sum to 32. Each pop of the head
decrements ``owed_q`` when the head is owed and ``queued_q`` otherwise. Whether
an entry is flushed follows from its row's place in the ring and not from its
descriptor index, so a flushed entry and a later push of the same index end
separately, as ``SKIPPED`` and by their own run.

Retry engine to sequencer
-------------------------

* ``arm_valid``/``arm_ready``: one ``attempt_t``. The sequencer is ready only
  when idle.
* The sequencer hands the first command word to the chosen encoder at once,
  with ``word_first``, the target and the attempt's timing.
* ``abort`` pulses to drop an armed attempt that has not started.
  ``aborted`` answers it when the attempt was dropped. If the start won,
  ``started`` comes instead and the attempt runs to its end.
* ``started`` pulses in the start cycle of every attempt.
* ``done_valid`` pulses once per attempt that started, or that ended without
  starting because of a fail-safe inhibit, with an ``attempt_result_t``.
  The retry engine always takes it.
* ``deadline`` pulses in the cycle of every timeout instant ``D`` of a
  window that heard no response, and restarts both gap timers.
* ``hold`` from the sequencer joins the decoders' holds on the encoders'
  start. It covers the receiving RT's window after an RT-RT attempt whose
  transmitting RT answered outside any open window. When that window's ``D``
  has already passed by the time the transmitting RT's response is seen to
  end, ``deadline`` does not pulse, because the gap timers would count from
  the current cycle. ``hold`` then stays high until ``GAP`` after that ``D``
  (the gap of the armed attempt), or until the next start.

The sequencer decides that no response came at ``D + DecConfirmDelay``, when
any sync with ``S <= D`` has been confirmed by the decoder.

In ``attempt_result_t``, ``fault_second`` charges a fault to the RT of
``command2`` (the RT-RT transmitter) instead of the RT of ``command1``.
``first_good`` and ``second_good`` say that the window of that RT passed,
even when a later window failed. The retry engine gives good health events
only for a completed attempt, so it reads the outcome and ``fault_second``.

Encoder
-------

* ``word_valid``/``word_ready`` carry one ``tx_word_t``. The encoder holds one
  word besides the one it is sending. A word that arrives before the current
  word's parity ends is sent contiguously. When no word is waiting at that
  point the transmission ends.
* A word with ``word_first`` waits until its target is reached, the gap has
  expired, ``hold`` is low, and no fail-safe inhibit applies. ``abort`` drops
  it if it has not started.
* ``started`` pulses in the start cycle, ``mid_parity`` in the pin cycle of
  every word's mid-parity crossing (word start plus ``MidParityClks``),
  ``active`` is high while the pins are not idle, and ``end`` pulses in the
  first idle cycle after the last parity bit.
* The gap timer restarts on ``gap_restart`` (an activity end, ``D`` or a
  fail-safe trip, each in its own pin cycle) and on ``gap_restart_rx`` (a
  received word's end, reported ``DecEndDelay`` cycles after its pin time,
  which the timer accounts for). A start is allowed at the earliest in the
  cycle ``GAP`` clocks after the reference cycle. ``gap_left`` counts the
  clocks still to wait and is 0 once a start is allowed.
* ``failsafe_trip`` pulses when the transmitter has been active for
  ``FAILSAFE`` clocks. The encoder then idles its pins and discards words until
  the next ``word_first``.
* ``stop`` idles the pins from the next clock edge and ends the transmission
  without an ``end`` pulse. Like a trip, it drops the waiting word and
  discards words until the next ``word_first``. The bus controller ties it
  to 0. The remote terminal uses it for superseding commands and for clearing
  ``ENABLE``.

Decoder
-------

The decoder ``ep_mnch_dec`` places its input filter and its half-bit grid in
modules of their own.

======================== ======================================================
Module                   Contents
======================== ======================================================
``ep_mnch_dec``          blanking, sync hunt and confirmation, decision hold,
                         bit decision, word assembly and outputs
``ep_mnch_dec_filter``   input synchronizers, glitch filter, crossing lag
``ep_mnch_dec_grid``     half-bit grid, held crossing, half-bit majority
======================== ======================================================

* The decoder synchronizes ``rx_p_i`` and ``rx_n_i`` through ``ep_sync_2ff``.
* ``sync_valid`` pulses when a valid sync is confirmed, with its type and its
  tag, the pin time of the mid-sync crossing.
* ``word_valid`` pulses once per received word, valid or not, with its data,
  error flags, sync type, tag and a flag that says it followed the previous
  word with no gap.
* ``hold`` is high from a line-activity onset that is not the block's own
  echo until the line goes idle, for at most one sync decision time while the
  line stays active. Past that time it stays high until the level then on
  the line has ended or the sync it began is decided. It is also high from a
  confirmed sync until the response ends, and while a confirmed word's
  ``end`` pulse is still due.
* ``receiving`` is high from a confirmed sync until the response ends. A
  counter loaded at the confirmation that begins a response ends it 42,271
  clocks after its tag, and a mute state then ignores the line until it goes
  idle. The word in progress is delivered with a bit-count error.
* ``end`` pulses ``DecEndDelay`` cycles after the pin time of each received
  word's end (mid-sync plus 1184), except for a word cut by that limit.
* ``blank`` (the own encoder's ``active``) makes the decoder ignore its input
  while the encoder transmits and for ``DecBlankClks`` after.

``make synth-unit`` synthesizes the decoder as a top of its own, and ``make
equiv-unit`` proves such a netlist equal to the decoder's RTL, both starting
from reset. A netlist of the current decoder has been proved equal to the
current RTL. The decoders from before the split into three modules and
before the change of the tag arithmetic lack the present hold rules, and
they differ from it at ``hold_o``.

Half-bit grid and bit decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ep_mnch_dec_grid`` keeps the grid, the held crossing and the majority. It
sees the filtered line and the word sequence of ``ep_mnch_dec`` and returns
the slot and the level of each half-bit.

================== ===========================================================
Port               Meaning
================== ===========================================================
``line_i``         filtered line level
``lag_i``          clocks from the crossing on the line to its report
``follow_i``       a crossing that steers the grid, in the data bits and the
                   tail of a word
``pinned_i``       mid-sync crossing of a contiguous word
``found_i``        mid-sync crossing of a sync found between words
``first_half_i``   length of the first sync half, for a found sync
``data_i``         the word is in its data bits
``data_next_i``    the word is in its data bits in the next cycle
``blanked_i``      the own transmission blanks the input
``slot_o``         current slot
``clk_o``          whole clocks of the phase within the slot
``window_end_o``   the majority window of the slot closes in this cycle
``half_level_o``   majority level of the window, read with ``window_end_o``
``resolve_o``      a held crossing is settled in this cycle
``resolve_half_o`` first half-bit level of the held crossing's bit
================== ===========================================================

Bits are decided on a grid of half-bit slots, numbered from the start of the
sync, whose phase is kept in sixteenths of a clock. A sync found on an idle or
noisy line starts the grid at its mid-sync crossing. When the first sync half
lasted 80 to 112 clocks, the grid point is moved by half the error of that
half, which places it midway between the sync's two crossings.

Every later zero crossing is taken for the nearest grid point, and its
distance from that point (its error) steers the grid. The grid is kept in
the middle of the spread of the errors it has taken, which for jitter with a
fixed bound puts it on the nominal grid as soon as crossings at both ends of
the bound have been seen. A found sync starts the spread at half the
difference between its two crossings. A crossing whose error lies inside the
spread leaves the grid alone. One outside it moves that edge of the spread
out to the error and the grid by half that step, so the grid moves at most 8
clocks for one crossing. The spread shrinks by one phase step (1/16 clock) at
every crossing, so a frequency offset of the sender and a long run of
crossings displaced one way are followed. A sender 0.1 % off the nominal bit
rate moves its crossings by about 1.3 clocks a word.

The correction is applied one clock after the crossing, which keeps the
comparison off the phase adder. A slow crossing counts at the middle of its
idle stretch. The mid-sync crossing of a contiguous word counts as one more
crossing, with its error limited to half a slot, so the grid carries on from
the previous word.

Crossings can be 16 clocks from their grid point when a run of crossings
displaced one way by the full jitter is followed by one displaced the other
way, and such a crossing lies at the middle of its slot. Two rules place it.
A crossing less than one clock after the middle of a bit's second half is
taken for the late mid-bit crossing of that bit when no crossing has yet been
taken for that point. The same crossing can be the early boundary after a bit
that has no mid-bit crossing, and the next crossing tells the two apart. After
a late mid-bit crossing it comes within 33 clocks (a bit boundary) or 49
clocks and more later (the next mid-bit crossing), while after an early
boundary the next mid-bit crossing comes 34 to 48 clocks later. A next
crossing 34 to 48 clocks later therefore gives the word a Manchester error.
At exactly the jitter limit both readings can be sampled 48 clocks apart, and
the word is then flagged, so a valid word can be lost there but an invalid one
is not passed. When the crossing after an error bit is also early by the full
limit, it follows 32 or 33 clocks later and the bit is still read as valid,
as is a parity bit without its mid-bit crossing before a contiguous word. The
parity check still applies to both.

A crossing within half a clock of the middle of a bit's first half may be
the bit's late first crossing or its early mid-bit crossing, and both
readings fit the crossings before it. It is therefore held, without moving
the grid, until the next crossing or for one half-bit (32 clocks). A late
first crossing is followed by the bit's mid-bit crossing within a half-bit,
so a crossing in that time settles the first reading, and none settles the
second. A crossing exactly a half-bit later fits both, and the held
crossing's own place, before or after the middle, then decides. The held
crossing moves the grid as its reading gives, and the first half of the bit
takes the level after it (first crossing) or the level before it (mid-bit
crossing), whatever the majority of that half-bit was. The grid can then step
back over the start of the following slot, whose window has not opened yet,
and the slot it returns to is not decided again.

Each half-bit level is the majority of the bus levels sampled from clock 8 to
clock 23 of its slot. A crossing therefore changes a half-bit only when it
lies more than 16 clocks from its grid point, and a filtered pulse shorter
than 8 clocks inside the window cannot change it. The window closes once per
slot. A correction in the window stretches or shortens it, so a late crossing
also lengthens the window on the side of the new level. A half-bit with no
majority has no level. A bit is valid when its two halves have opposite
levels, and its value is the level of the first half.

The grid sets no output time. Tags are taken from the mid-sync crossing
itself, and the confirmation, word end and hold count from the tag, so
``DecInputLatency``, ``DecConfirmDelay`` and ``DecEndDelay`` do not depend on
the bit decision.

The tag is the pin time of the level at the filter output less the lag of
the mid-sync crossing, which is under 16 clocks. Beside the pin time, the
decoder registers its upper 60 bits less one. In the cycle of the sync
decision only the low 4 bits are subtracted, and their borrow chooses one of
the two registered upper parts, so no 64-bit carry chain follows the filter
and the sync hunt. The tag at the outputs is the same value in the same cycle
as a full subtraction would give.

The held crossing covers the case in which every crossing before it, onset
included, is displaced by the full jitter one way and it alone is displaced
the other way. When the crossing after it is displaced as far as it is, the
two readings again differ by less than a clock and the held crossing's place
decides, which can be wrong. A word can therefore still be misread where the
onset, the mid-sync crossing and the crossings after them all sit at the
jitter limit with changing signs, the case that the
``random_sign_transitions`` test of ``make jitter`` drives.

Ends, ping-pong and health
--------------------------

* ``end_valid``/``end_ready`` carry one ``end_report_t`` per message from the
  retry engine to the host. The host writes the result row, updates the
  ping-pong flops when ``buffer_valid`` is set, updates the counters and logs
  the end.
* ``pp_index``/``pp_state`` is a combinational look-up of the ping-pong
  flops, which also hold a copy of each descriptor's swap toggle. The host
  updates that copy on every host write of a configuration row, direct or by
  commit, so the retry engine reads the host's latest toggle at acceptance.
* ``health_valid``/``health_ready`` carry one ``health_event_t``. The health
  table keeps ``busy`` high until every taken event has updated its entry and
  the demoted bitmap.
* ``health_req`` asks for a snapshot or, with ``health_restore``, a restore
  of one entry. The host holds it until ``health_ack``.

Chip time arithmetic
--------------------

No 64-bit sum or comparison of the chip time follows a decision in the same
cycle. The decoder forms its tags as described above. The scheduler compares
``chip_time_i`` with ``START_TIME - 1``, formed a cycle earlier from the
register, so its start flag holds ``chip_time_i >= START_TIME`` with only a
comparator behind the input. The sequencer measures response times, timeouts
and word deadlines on the low 16 bits of tags and chip time
(``WindowW``). Those intervals are set by 12-bit registers plus at most a
word time, far below the 2^15 clocks at which a difference would change sign.
