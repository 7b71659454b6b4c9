Interface specification
=======================

Epernay-BC is a MIL-STD-1553B bus controller for one redundant bus pair. It
runs a time-triggered schedule of up to 256 message descriptors held in a
16 KiB message RAM, retries failed messages under one of eight policies with
automatic A/B bus switching, keeps per-terminal bus health, and time-tags
every received word with the chip time. This manual specifies everything that
is seen at the ports, registers and message RAM. Where the word "must" is
applied to software, behaviour outside the rule is not specified.

All times are in clocks of ``clk_i`` (64 MHz, 15.625 ns). One bit is 64
clocks, one half-bit 32 clocks and one word 1280 clocks.

Ports
-----

============================ ===== ====================================================
Port                         Dir   Description
============================ ===== ====================================================
``clk_i``                    in    clock, 64 MHz
``rst_ni``                   in    asynchronous reset, active low
``tx_p_o[1:0]``              out   transmit positive, index 0 is bus A, registered
``tx_n_o[1:0]``              out   transmit negative, registered
``tx_inh_o[1:0]``            out   transmit inhibit, registered, 1 when idle
``rx_p_i[1:0]``              in    receive positive, asynchronous
``rx_n_i[1:0]``              in    receive negative, asynchronous
``s_axi_aw*``, ``s_axi_w*``  in    AXI4-Lite write address and data channels
``s_axi_b*``                 out   AXI4-Lite write response channel
``s_axi_ar*``                in    AXI4-Lite read address channel
``s_axi_r*``                 out   AXI4-Lite read data channel
``chip_time_i[63:0]``        in    chip time, a count of ``clk_i`` cycles
``sync_i``                   in    minor-frame sync strobe, one clock wide
============================ ===== ====================================================

The AXI4-Lite slave has a 15-bit byte address (``awaddr``, ``araddr``),
32-bit data, ``wstrb[3:0]``, ``awprot`` and ``arprot`` (ignored), and two-bit
responses (OKAY is 0, SLVERR is 2). The chip time and ``sync_i`` are
synchronous to ``clk_i``. There is no interrupt. The host polls the status
registers, counters and event log.

Time points
-----------

A time point is the value of ``chip_time_i`` in the first clock cycle in which
a pin shows the new level. For an output this is the cycle after the clock
edge that changed the output flop. For an input it is the cycle in which the
new level is first present at the pin. Every time tag, response time and
start time in this manual is defined this way, so a testbench can measure
each of them by sampling the pins and ``chip_time_i`` on the same clock.

============ ===============================================================
Point        Definition
============ ===============================================================
Tick ``T0``  the cycle after the one in which ``sync_i`` is sampled high and
             taken as a frame tick; the frame time is 0 there
Start        the first cycle in which ``tx_inh_o`` of the bus is low, with the
             first half of a command sync on the pins
``P``        start of the last word the block transmits in a window's
             request, plus 1248 (the mid-parity crossing)
``S``        the mid-sync crossing of a received word
``P2``       in RT-RT, ``S`` of the last word received from the transmitting
             RT, plus 1152
``D``        ``P + TIMEOUT`` (or ``P2 + TIMEOUT``), the timeout instant
Response     ``S`` of a status word minus ``P`` (or ``P2``)
time
End          the first idle cycle after a transmitted word; ``S + 1184`` for a
             received word, also for one that an idle line cuts short
============ ===============================================================

Bus signalling
--------------

A bus drives "high" as ``tx_p = 1, tx_n = 0`` and "low" as ``tx_p = 0,
tx_n = 1``. An idle bus has ``tx_p = tx_n = 0`` and ``tx_inh = 1``, and
``tx_inh`` is 0 exactly while a word is on the pins. The receive pins use the
same levels. A command or status sync is high for 96 clocks then low for 96.
A data sync is low for 96 then high for 96. A data bit 1 is high for 32 then
low for 32, a bit 0 low then high. Bits go most significant first, followed
by an odd parity bit. Words of one transmission follow each other with no
gap. Half-bits are exactly 32 clocks.

The block never transmits on both buses at once. It never starts a
transmission while a response is arriving, that is, when the first edge of a
response reached the pins at least the decoder's input latency (6 clocks)
before the start, on an idle line or no later than 178 clocks after the onset
of the activity it follows. A response that begins later on a line that has
stayed active holds the start from its sync confirmation. A response is
arriving until the decoder ends it, at the latest at the length limit that
"Receiver" gives. The block never cuts its own transmission, except by the
fail-safe.

Receiver
~~~~~~~~

Each bus has a decoder that listens at all times, except while its own
transmitter is active and for 64 clocks after, which hides the echo of the
block's own words. The decoder tolerates zero-crossing jitter of ±120 ns, also
from a sender whose bit rate is up to 0.1 % off nominal, and rejects glitches
shorter than 4 clocks. It confirms a sync when both halves
have lasted at least 76 clocks. Each received word is tagged with ``S``,
exact to one clock. Both receive lines low for fewer than 16 clocks between
two bus levels, as a slow transceiver shows at a zero crossing, do not make
the line idle, and the crossing is then taken at the middle of that stretch,
whose two ends must stay within the jitter limit of the nominal crossing.

Bits are decided on a half-bit grid that starts at the sync and is kept in
the middle of the spread of the zero crossings. The level of a half-bit is the majority of the
bus levels sampled from 8 to 23 clocks after its start on that grid, and a
bit has a Manchester error when its two halves do not have opposite levels.

A received word is invalid if it has a Manchester error, a parity error or the
wrong bit count. The bit count is right when the line is quiet for a quarter
bit (16 clocks) after the parity bit, or when it stays at one bus level from
within that quarter bit until at least ``End + 71``, as in the first half of a
contiguous sync, whether or not a sync follows. Activity that forms no sync
and changes level or ends before ``End + 60`` gives a bit-count error, and a
level that ends between the two can give either. Words are contiguous when
each sync begins where the previous word's parity ends. A response ends when
the line goes idle after a parity bit. No legal response is longer than a
status word and 32 data words, so the decoder ends a response whose line is
still active 42,271 clocks after ``S`` of the sync that began it, and ignores
the line until it goes idle. A word begun after the last word delivered, also
one whose sync is still being decided, is then delivered with a bit-count
error and no End. A level held after the last word delivered counts as such a
sync up to that word's ``End + 131``.

Starts and holds
~~~~~~~~~~~~~~~~

A transmission starts when all of the following hold:

* its target is reached (scheduled messages) or it is armed "as soon as
  allowed" (retries, aperiodic messages, unscheduled operation);
* at least ``GAP`` clocks have passed since the last gap reference point;
* no start hold applies.

The gap reference points are the end of every transmitted or received word
on either bus, the ``D`` of every window in which no response was confirmed
by ``D``, and every fail-safe trip. A start may be at the earliest in the
cycle ``reference + GAP``. A response that is heard therefore sets the gap
from its own end, not from its window's ``D``. When the last word of a
faulty response is too long (bits after its parity), a retry keeps ``GAP``
after the line goes idle, and any other start keeps ``GAP`` after that
word's End (``S + 1184``).

A line-activity onset on either bus that is not the block's own echo holds
a start until 19 clocks after the line goes idle, for at most one sync
decision time (193 clocks) while the line stays active. When the line is
still active at the end of that time, the hold lasts until the bus level then
on the line ends, 7 to 14 clocks after the crossing that ends it reaches the
pins (a crossing through a low-low stretch adds its lag of up to 7 clocks),
or 19 clocks after the line goes idle. When that level is the first half of
a sync, the hold lasts until the sync is confirmed or its second half fails.
A level longer than 123 clocks is no sync half, and it ends the hold 131
clocks after its first edge. The longest hold by activity that confirms no
sync therefore ends about 391 clocks after its onset.

Once a valid sync is confirmed, the start is held until that response ends,
19 clocks after the line goes idle or, for a response that is too long,
42,271 clocks after its first ``S``, and never before ``End + 2`` of its
last word, the cycle in which that End reaches the gap timers. The second
bound is the later one when the line goes idle inside the last word. After an RT-RT
attempt, a status from its transmitting RT that no window accepted also holds
the start through the receiving RT's window that follows it, as "Outcome of
one attempt" states. A start whose gap release falls in a hold is therefore
later than ``reference + GAP``.

Message descriptors
-------------------

A descriptor is 16 bytes at RAM byte ``16 * index`` (``index`` 0 to 255). Its first 8-byte row is the configuration,
written by the host. Its second row is the result, written by the block.

Configuration row
~~~~~~~~~~~~~~~~~

======= ================= ====================================================
Bits    Field             Meaning
======= ================= ====================================================
15:0    ``command1``      the command word; the receive command in RT-RT
31:16   ``command2``      the transmit command in RT-RT, otherwise ignored
42:32   ``buffer0``       data buffer 0, RAM row (byte address / 8)
53:43   ``buffer1``       data buffer 1, used with ping-pong
56:54   ``policy``        retry policy index
57      ``preferred_bus`` 0 bus A, 1 bus B
58      ``forced_bus``    every attempt on the preferred bus
59      ``rt_rt``         RT-RT transfer
60      ``ping_pong``     alternate between the two buffers
61      ``tag_words``     store each received word's tag beside it
62      ``log_success``   log a successful end
63      ``swap_toggle``   host's toggle for a transmit buffer swap
======= ================= ====================================================

Bits 31:0 are the 32-bit word at the descriptor's byte offset 0 and bits
63:32 the word at offset 4.

Transfer types
~~~~~~~~~~~~~~

The transfer type follows from the command words (RT address in bits 15:11,
T/R in bit 10, subaddress in bits 9:5, word count or mode code in bits 4:0).
A word count of 0 means 32. Subaddress 0 or 31 is a mode code. RT address 31
is broadcast.

================= ====================================================== ====== ===========================
Type              Condition                                              Sent   Received per window
================= ====================================================== ====== ===========================
BC-RT             ``rt_rt`` 0, T/R 0, not a mode code                    1 + n  status
RT-BC             ``rt_rt`` 0, T/R 1, not a mode code                    1      status + n
RT-RT             ``rt_rt`` 1                                            2      status + n, then status
Mode, no data     mode code 0 to 15                                      1      status
Mode, BC data     mode code 16 to 31, T/R 0                              2      status
Mode, RT data     mode code 16 to 31, T/R 1                              1      status + 1
================= ====================================================== ====== ===========================

``n`` is the data word count. In RT-RT the block sends ``command1`` (receive)
then ``command2`` (transmit) contiguously. A broadcast BC-RT, mode code or
mode code with BC data waits out one silent window instead of a status. A
broadcast RT-RT (``command1`` to RT 31) receives the transmitting RT's status
and data and then waits out a silent window.

A descriptor error ends the message at once as ``DESC_ERROR``, with no bus
activity, when:

* ``rt_rt`` is 1 and ``command1`` is not a receive command, ``command2`` is
  not a transmit command, either is a mode code, the word counts differ,
  ``command2`` is addressed to RT 31, or both address the same RT;
* an RT-BC or a mode code with RT data is addressed to RT 31;
* the transfer moves data and a buffer in use lies outside the data area
  (rows 0x2A0 to 0x7FF): ``buffer < 0x2A0`` or ``buffer + rows > 0x800``,
  where ``rows`` is ``ceil(n / 4)``, or ``ceil(n / 2)`` whenever ``tag_words`` is set.
  With ``ping_pong`` both buffers are checked.

Data buffers
~~~~~~~~~~~~

Data word ``k`` of a message is at byte ``8 * buffer + 2 * k`` (16-bit little
endian). With ``tag_words`` it is at ``8 * buffer + 4 * k``, and the low 16
bits of its tag (``S``) are at ``8 * buffer + 4 * k + 2``. Transmitted data
(BC-RT, mode with BC data) is read from the buffer. Received data (RT-BC,
RT-RT, mode with RT data) is written to it. ``tag_words`` applies to received
data only.

Without ``ping_pong`` the block always uses ``buffer0``. With ``ping_pong`` it
keeps two state bits for each descriptor in flops: the current buffer and
swap-applied. For a receive transfer the block fills the buffer that is not
current, and the current buffer flips at every successful end, so the host
reads the current buffer, which holds the last complete data. For a transmit
transfer the block sends the current buffer. The host fills the other buffer
and then inverts ``swap_toggle``. At the next acceptance of the descriptor in
which ``swap_toggle`` differs from swap-applied, the current buffer flips and
swap-applied takes the toggle's value, which tells the host that the new
buffer is in use. The block reads ``swap_toggle`` from its own copy, which
every host write of the configuration row (direct or by commit) updates, so
it always acts on the host's latest toggle, never on a value captured
earlier. Skipped messages, immediate failures and descriptor errors leave the
ping-pong state unchanged. The state is updated when the end is reported,
before the next message is accepted. Reset clears both state bits and the copy of
every descriptor, so
the host must rewrite the configuration rows of ping-pong descriptors after a
reset.

Result row
~~~~~~~~~~

======= ==================== =================================================
Bits    Field                Meaning
======= ==================== =================================================
15:0    ``status1``          last status from the RT of ``command1``
31:16   ``status2``          last status from the RT of ``command2`` (RT-RT)
43:32   ``response_time``    response time of the first word received in
                             the last attempt's first window, valid or
                             not, 0 if none
47:44   ``outcome``          outcome code of the message
51:48   ``attempts``         attempts that started, 0 to 8
52      ``bus``              bus of the last attempt, or the preferred bus
53      ``current_buffer``   ping-pong current buffer after this end
54      ``swap_applied``     ping-pong swap-applied after this end
62:55   ``end_count``        incremented at every end, wraps
63      reserved             0
======= ==================== =================================================

The block writes the whole result row at every end of the message. A status
field holds 0 when no valid status came from that RT in the last attempt. A
scheduled entry with a descriptor error ends when the retry engine accepts
it, which can be before its frame begins.

Outcomes
--------

==== ================= ==========================================================
Code Name              Meaning
==== ================= ==========================================================
0    ``OK``            completed
1    ``NO_RESPONSE``   no status with ``S <= D``
2    ``FORMAT``        invalid or unexpected response
3    ``MSG_ERROR``     valid status with message error set
4    ``BUSY``          valid status with busy set
5    ``TX_FAULT``      transmitter fail-safe trip
6    ``DESC_ERROR``    invalid descriptor, no bus activity
7    ``SKIPPED``       withdrawn or flushed before it started
8    ``NEVER_FITS``    aperiodic message longer than a minor frame
9    ``FIT_TIMEOUT``   aperiodic head that did not fit for one major frame
==== ================= ==========================================================

A message ends completed (``OK``), skipped (``SKIPPED``) or failed (every
other code).

Outcome of one attempt
~~~~~~~~~~~~~~~~~~~~~~

The checks of a response window are applied in this order, and the first
that applies decides the attempt, except as rule 3 states:

1. No status word with ``S <= D`` on the attempt's bus: ``NO_RESPONSE``.
2. The first word is invalid, has a data sync, or carries an RT address other
   than the addressed RT: ``FORMAT``.
3. The status has message error set: ``MSG_ERROR``. Else, busy set:
   ``BUSY``. The reply is then a status-only reply and the attempt ends at
   the end of the status word. A data word that follows such a status makes
   the attempt ``FORMAT``.
4. The response time is below ``RESP_MIN`` or above ``RESP_MAX``: ``FORMAT``.
5. A data word is invalid, has a command sync, is not contiguous, or the
   number of data words differs from the expected count: ``FORMAT``.

Mode codes 2 (transmit status word) and 18 (transmit last command) read back
the RT's retained status, so for them rule 3 does not apply: message error
and busy are reported in the result and the attempt completes, and the data
word of code 18 is accepted after such a status. Status bits other than
message error and busy never fail an attempt and are reported in the result.

In a silent window (broadcast) any word with ``S <= D`` is a ``FORMAT``
error.

A window in which no response was heard is decided at ``D + 82`` for every
``TIMEOUT`` from 0 to 4095, because a status with ``S = D`` is confirmed
only then (the decoder's input latency plus its sync confirmation). After a
no-response, ``ATTEMPT_FAILED`` is therefore tagged ``D + 87`` and the end
summary ``D + 88`` for every ``TIMEOUT``, when no other event is pending.

In RT-RT the transmitting RT's window comes first and decides the attempt
with the rules above. When it passes, the receiving RT's window starts at
``P2``. A no-response or format error in the first window is charged to the
transmitting RT. If the first window fails but some word was received in it,
the attempt stays open through the second window, measured from the last
word received, so that the receiving RT's status never meets the retry.
A response that no first window took, whose first word is a valid status from
the transmitting RT of the last attempt to start on its bus, while at most
one attempt has started after that one (it came after ``D``, or after the
attempt ended), is likewise followed by the receiving RT's window from its
own ``P2``. No transmission starts until that window's ``D``, which is then a
gap reference point, or until a response heard in it has ended, and that
response is discarded and logged as described below. This applies to a
broadcast RT-RT as well, whose second window is a silent one.
A status from the receiving RT that arrives while the first window awaits the
transmitting RT's status (its RT address is ``command1``'s) is logged as
``UNEXPECTED`` and the attempt counts as no response from the transmitting
RT.

Words received on the other bus while an attempt is open are discarded, and
the first is logged as ``WRONG_BUS`` once per attempt. Such a word counts as
received while the attempt is open when its sync is confirmed while the
attempt is open. A response whose first sync is confirmed with ``S > D``, or
that arrives when no attempt is open, is discarded and logged as
``LATE_RESPONSE`` once per response. It holds the next start until it ends.

Fail-safe
~~~~~~~~~

A transmitter that has been active for ``FAILSAFE`` clocks inhibits itself,
logs ``FAILSAFE_TRIP`` and stays inhibited until the next attempt is armed.
The trip is a gap reference point. The attempt ends as ``TX_FAULT``, which
counts as no response for retries and health.

Retry and bus choice
--------------------

A message runs up to ``1 + retries`` attempts under its policy (see the
``POLICY`` registers). An attempt that fails with a cause whose trigger bit
is set is retried while attempts remain. Otherwise the message ends with the
outcome of its last attempt. ``NO_RESPONSE`` and ``TX_FAULT`` use the
no-response trigger.

The first attempt is on ``preferred_bus``, unless the health table has that
bus demoted for the addressed RT and the other bus is not demoted for it, or
unless ``forced_bus`` is set. In RT-RT the first attempt leaves the
preferred bus only when that bus is demoted for either RT and the other bus
is demoted for neither. With ``forced_bus`` every attempt is on the
preferred bus. Otherwise, with ``alternate_first`` every retry goes on the
bus opposite the previous attempt, and without it the first retry stays on
the same bus and later retries alternate.

A retry is armed as soon as the failed attempt's outcome is known and starts
at its gap release, unless a start hold applies. After a no-response the
release is ``GAP`` after the later of ``D`` and the end of the last word on
either bus. After a faulty response it is ``GAP`` after the End of the
response's last word, also when an idle line cuts that word short, and
``GAP`` after the line goes idle when that word is too long. Each retried
failure is logged as ``ATTEMPT_FAILED``.

Bus health
----------

The health table holds one entry for each RT (0 to 30) and bus, at RAM byte
``0x1000 + 32 * rt + 16 * bus`` (host address ``0x5000 + 32 * rt + 16 *
bus``). The entries of RT 31 are unused and read as 0.

======= ====== ================== ==============================================
Row     Bits   Field              Meaning
======= ====== ================== ==============================================
0       15:0   ``failures``       faults, saturating at 0xFFFF
0       23:16  ``consecutive``    consecutive faults, saturating at 255
0       31:24  ``good_streak``    consecutive good transfers, saturating at 255
0       32     ``demoted``        the bus is demoted for this RT
0       63:33  reserved           0
1       63:0   ``last_good``      chip time of the last good transfer's update
======= ====== ================== ==============================================

Each attempt gives at most one health event for each RT it addresses:

* ``NO_RESPONSE``, ``TX_FAULT`` and ``FORMAT`` are faults for the RT whose
  response was missing or bad.
* ``MSG_ERROR`` and ``BUSY`` are neither faults nor good transfers.
* A completed attempt is a good transfer for its RT, and in RT-RT for both.
* Broadcasts and descriptor errors give no event.

A fault adds one to ``failures`` and ``consecutive`` and clears
``good_streak``. The bus is demoted when ``consecutive`` is at least
``DEMOTE_N`` (``DEMOTE_N`` of 0 never demotes). A good transfer clears
``consecutive``, adds one to ``good_streak`` and sets ``last_good``. A
demoted bus is restored when ``good_streak`` reaches ``RESTORE_M``, which
also clears ``good_streak`` (``RESTORE_M`` of 0 restores at the first good
transfer). Each change of ``demoted`` is logged as ``DEMOTED`` or
``RESTORED``. Thresholds are compared at every update, so lowering
``DEMOTE_N`` below a live count demotes at the next fault. Every event of an
attempt is applied before the next message is accepted.

The host reads an entry through ``HEALTH_SELECT`` and the four
``HEALTH_SNAP`` registers. The write response of ``HEALTH_SELECT`` is held
until all four words are latched from one state of the entry. A write to
``HEALTH_RESTORE`` clears ``failures``, ``consecutive``, ``good_streak`` and
``demoted`` of one entry (logging ``RESTORED`` if it was demoted), with its
write response held until the entry is written. Snapshots, restores and
updates are applied one at a time in arrival order.

After reset the block clears the whole health table in at most 256 cycles.
``STATUS.CLEAR_BUSY`` is 1 meanwhile.

Frame scheduler
---------------

Frames
~~~~~~

Setting ``CTRL.ENABLE`` arms the scheduler. Minor frame 0 begins at the
first tick whose ``sync_i`` cycle has ``chip_time_i >= START_TIME``, so
instances given one start time begin their frames together. Every later
``sync_i`` pulse is a tick that begins the next minor frame. Minor frames 0
to ``MINOR_COUNT - 1`` form the major frame, which repeats.

Minor frame ``i`` uses entry ``i`` of the minor-frame table at RAM byte
``0x1400 + 4 * i``: bits 13:2 give the RAM byte address of its schedule list
(bits 1:0 ignored) and bits 24:16 its entry count (0 to 256). A list entry is a 32-bit
word: bits 23:0 are the offset from ``T0`` in clocks and bits 31:24 the
descriptor index. Entries must be in non-decreasing offset order.

A scheduled message starts at ``T0 + offset`` exactly when nothing delays it
(a message in progress, the gap, a hold, or a retry). A tick that comes
earlier than ``MINOR_PERIOD`` can also meet an aperiodic message, or the end
record of an aperiodic head or of a flushed entry, that has taken the place of
a waiting entry (see below). When that message is 6 clocks or less from its
start, it runs and delays the entry like a message in progress. Otherwise it
is withdrawn, and the entry starts up to 9 clocks late. An end record delays
the entry by up to 9 clocks in the same way. A start more than one clock
after ``T0 + offset`` is late and is logged as ``LATE_START`` with the
lateness. An entry whose offset is below the previous entry's is logged as
``OUT_OF_ORDER`` and started as soon as allowed, and its start is not checked
for lateness.

The retry engine accepts an entry of the current frame no earlier than 64
clocks before its start, so an aperiodic head that fits ahead of it can run
first. Because the tick that begins the next frame can come at any time, an
entry of that frame (of frame 0 before the first tick) whose offset is below
64 is accepted as soon as the engine is free, and one with a larger offset
only after the tick. Until such an early entry starts, an aperiodic head
that fits before it takes its place: the entry is withdrawn with no end and
is accepted again once the engine is free. An out-of-order entry is accepted
as soon as the engine is free. An entry that has not been accepted does not
hold the retry engine and is not counted by ``STATUS.MESSAGE``. The
message's first bus and its ping-pong transmit swap are decided two clocks
after acceptance, from the demoted bitmap and ``swap_toggle`` in that cycle,
so a swap toggle or ``HEALTH_RESTORE`` written later applies from the next
instance.

At a tick, every entry of the previous frame that has not started (including
one accepted and waiting) is withdrawn and ends once as ``SKIPPED``. When any
entry was withdrawn, or a message, scheduled or aperiodic and begun in that
frame or earlier, is still in progress, the tick also logs ``FRAME_OVERRUN``
with the index of the frame that overran. For this a message is in progress
up to the cycle 25 clocks after its last response's line goes idle, or up to ``D + 87`` when nothing
answered, so a ``sync_i`` pulse in that cycle still logs the overrun. A
message in progress is never cut. Entries of the new frame whose
offsets pass meanwhile start late.

Clearing ``CTRL.ENABLE`` lets the message in progress finish with its
retries, withdraws the rest of the current frame as ``SKIPPED`` and stops
the frames. The current frame is the one the last tick began, also when
that tick started the frames again while a message of the stopped frames
was still in progress. An entry of the next frame already captured ahead is
dropped without an end, because its frame never begins, unless it was
accepted early with a descriptor error, which ends it as ``DESC_ERROR`` at
once. The frame registers change effect at the next tick. Descriptor,
policy and timing changes apply from the next capture.

Capture and worst-case duration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler holds the next scheduled entry captured ahead of time, crossing
into the next frame's list when the current one is exhausted. Capture reads
the configuration row and, in the same cycle, the policy and the timing
registers (``GAP``, ``TIMEOUT``, ``RESP_WINDOW``, ``FAILSAFE``). The message
runs from this snapshot, and its worst-case duration is computed from it:

* one attempt lasts ``1280 * sent + sum over its windows of (TIMEOUT + 1280 *
  received)``, with ``sent`` and ``received`` from the transfer type table
  (``received`` is 0 for a silent window);
* the message lasts ``(retries + 1) * attempt + retries * GAP``.

Aperiodic messages
~~~~~~~~~~~~~~~~~~

A write of a descriptor index to ``APER_PUSH`` appends it to a queue of 16
entries, which is served in order while ``CTRL.APER_ENABLE`` is 1. A push to
a full queue is refused with SLVERR (see the flush below for the one other
case). The queued entry is captured when it
reaches the head.

While frames run, the head starts only when it fits: ``E + duration + GAP <=
L``, where ``E`` is the frame time at the check plus the larger of the
remaining gap and 8 clocks, and ``L`` is the offset of the next scheduled
start in the frame, or ``MINOR_PERIOD`` when the frame has none left. The
sum is computed in 26 bits without wrap-around. An armed aperiodic message
whose start is delayed by a hold is checked again in every cycle before it
starts, and is withdrawn back to the head of the queue, with no end, if it
no longer fits. One that has not started at a tick is withdrawn the same way,
because the tick ends the frame that it was fitted to. While frames run, a head whose ``duration + GAP`` exceeds
``MINOR_PERIOD`` ends at once as ``NEVER_FITS``. A head that has not fitted
for ``MINOR_COUNT`` ticks ends as ``FIT_TIMEOUT``, so the entries behind it
can run. The ticks are counted from the head's capture, or from its last
acceptance when a hold or a tick has returned it to the queue, and only those at which
frames already run and ``APER_ENABLE`` is set count, so the tick that
begins frame 0 does not. A head that ends as ``NEVER_FITS`` or
``FIT_TIMEOUT`` has ended even while its end record waits for the retry
engine. A later flush or a change of ``CTRL`` does not change its outcome,
and it keeps its queue place and its count in ``APER_STATUS`` until the
record is written. A head ends this way only once it has been captured and
its duration computed, so a flush that comes earlier ends it as ``SKIPPED``.

While frames do not run (``CTRL.ENABLE`` is 0), queued messages run as soon as
they can. While ``ENABLE`` is 1 and frame 0 has not begun, the queue waits.
``COMMAND.FLUSH`` ends as ``SKIPPED`` every queued entry that has not been
accepted and has not already ended. ``APER_STATUS`` counts the entries that are queued and not
flushed, including a head that is accepted and has not started. A flush
frees the places of the entries it ends at once, so in the next cycle
``APER_STATUS`` is 0, or 1 when the flush spared an accepted or failed head, and
the host can push ``16 - APER_STATUS`` entries without a refusal, even while
a message is in progress, when no end of an earlier flush is still owed.

Every flushed entry ends exactly once, as ``SKIPPED``. The flushed entries
still pass the retry engine one at a time, so their ends come in queue order
after the end of the head that the flush spared, and before the end
of any entry pushed after the flush. A flushed entry that waits for its end
uses one of 32 places that the queued entries and the flushed entries share.
A push is refused with SLVERR when 16 entries are queued, or when the queued
entries and the flushed entries that wait for their ends fill the 32 places.
The second case arises only when a flush comes before the ends of an earlier
flush have passed the retry engine.

Event log
---------

The event log is a ring of 16-byte entries at byte ``LOG_BASE`` of the
message RAM with ``2 ^ LOG_SIZE`` entries. The ring holds at most
``2 ^ LOG_SIZE - 1`` entries: it is full when the write index plus one equals
the read index. A new entry that finds the ring full is dropped and
``LOG_OVERFLOW`` counts it.

======= ====== ============= ===================================================
Row     Bits   Field         Meaning
======= ====== ============= ===================================================
0       63:0   ``tag``       chip time at which the event was recorded
1       7:0    ``code``      event code
1       15:8   ``index``     descriptor index, 0 for health events
1       16     ``bus``       bus of the event; the descriptor's preferred bus
                             for ``LATE_START`` and ``OUT_OF_ORDER``
1       19:17  ``attempt``   attempt number, 0 for the first
1       31:20  reserved      0
1       63:32  ``detail``    per event code
======= ====== ============= ===================================================

The block writes row 0, then row 1, and only then advances ``LOG_WR_INDEX``,
so every entry the host sees is complete. The host consumes entries by
writing ``LOG_RD_INDEX``. An event is recorded within 256 clocks of its
cause unless earlier events are still being written. Every end passes
through the retry engine, which holds one message at a time. The end of an
entry withdrawn at a tick waits until the retry engine is free. The
immediate end of an aperiodic head (``NEVER_FITS``, ``FIT_TIMEOUT``) or of a
flushed entry also waits, while frames run, until ``E + 64 <= L`` holds with
the terms of "Aperiodic messages". Under a late schedule that can be after
several messages, and a ``NEVER_FITS`` head keeps its queue place until
then.

====== ===================== ====================================================
Code   Event                 Detail
====== ===================== ====================================================
0x01   ``END_COMPLETED``     end summary, logged only with ``log_success``
0x02   ``END_FAILED``        end summary
0x03   ``END_SKIPPED``       end summary
0x04   ``ATTEMPT_FAILED``    bits 3:0 the outcome of the retried attempt
0x10   ``LATE_START``        lateness in clocks, start minus ``T0 + offset``
0x11   ``FRAME_OVERRUN``     bits 5:0 the index of the frame that overran
0x12   ``OUT_OF_ORDER``      the entry's offset
0x20   ``WRONG_BUS``         bits 15:0 the first word, bit 16 its sync type
0x21   ``LATE_RESPONSE``     bits 15:0 the first word, bit 16 its sync type
0x22   ``UNEXPECTED``        bits 15:0 the unexpected status word
0x23   ``FAILSAFE_TRIP``     0
0x30   ``DEMOTED``           bits 4:0 the RT, bit 8 the bus
0x31   ``RESTORED``          bits 4:0 the RT, bit 8 the bus
====== ===================== ====================================================

An end summary holds the outcome in bits 3:0, the attempts in bits 7:4 and
``status1`` in bits 31:16, and its ``attempt`` field is the number of the
last attempt (0 when none started). The counters ``CNT_COMPLETED``, ``CNT_FAILED``,
``CNT_SKIPPED``, ``CNT_LATE`` and ``CNT_OVERRUN`` count every end, late start
and frame overrun, whether its log entry was written or dropped. They
saturate at 0xFFFFFFFF.

Message RAM
-----------

The message RAM is 2048 rows of 64 bits, seen by the host as 16 KiB at
0x4000 to 0x7FFF. RAM byte ``b`` is at host address ``0x4000 + b``. Row
``r`` holds bytes ``8r`` to ``8r + 7``, little endian.

================= ===================================================
RAM bytes         Contents
================= ===================================================
0x0000 to 0x0FFF  256 descriptors
0x1000 to 0x13FF  health table
0x1400 to 0x14FF  minor-frame table, 64 entries of 4 bytes
0x1500 to 0x3FFF  schedule lists, data buffers and the event log
================= ===================================================

The host may read every byte. It may write every byte except the result rows
(RAM bytes ``16 * index + 8`` to ``16 * index + 15``) and the health table,
which are refused with SLVERR. A host write changes only the bytes enabled
by ``wstrb``. The block writes received data, result rows, health entries and
log entries. Reset keeps the RAM contents, except the health table, which it
clears.

Descriptor commit
~~~~~~~~~~~~~~~~~

The host can replace a configuration row atomically. It writes the two words
to ``COMMIT_LO`` and ``COMMIT_HI`` and then the descriptor index to
``COMMIT_INDEX``. The block writes the whole row in one RAM cycle and holds
the write response of ``COMMIT_INDEX`` until the row is written. Writes to
``COMMIT_LO``, ``COMMIT_HI`` and ``COMMIT_INDEX`` wait while a commit is in
progress. A capture of the descriptor sees either the whole old or the whole
new row. A commit to a captured descriptor applies from its next capture.
Direct RAM writes of a configuration row are also allowed, but a capture may
see one half old and one half new.

Host access
-----------

Addresses 0x0000 to 0x0FFF hold the registers and 0x4000 to 0x7FFF the
message RAM. Any other address, and any register offset not listed below,
answers SLVERR and changes nothing (reads return 0).

The slave takes one write (address and data together) and one read at a time.
Address bits 1:0 are ignored.
When a write and a read are both presented in one cycle, the write is
served first, so a read of the same address returns the new value. A RAM
access waits at most two RAM cycles for the block's own accesses. Register
writes ignore ``wstrb`` and write the whole register. A write to a read-only
register answers SLVERR and changes nothing. A read of a write-only register
returns 0.

Registers
~~~~~~~~~

============ ==================== ====== ============ ================================================
Offset       Name                 Access Reset        Fields
============ ==================== ====== ============ ================================================
0x000        ``ID``               RO     0x45504243   block identifier
0x004        ``VERSION``          RO     0x00000101   15:8 major (1), 7:0 minor (1)
0x008        ``CTRL``             RW     0            0 ``ENABLE``, 1 ``APER_ENABLE``
0x00C        ``STATUS``           RO     0            0 ``CLEAR_BUSY``, 1 ``RUNNING``, 2 ``MESSAGE``, 3 ``COMMIT_BUSY``
0x010        ``COMMAND``          WO     0            0 ``FLUSH``, 1 ``CLEAR_COUNTERS``
0x014        ``START_TIME_LO``    RW     0            ``START_TIME`` bits 31:0
0x018        ``START_TIME_HI``    RW     0            ``START_TIME`` bits 63:32
0x01C        ``MINOR_PERIOD``     RW     64000        23:0 nominal minor frame length in clocks
0x020        ``MINOR_COUNT``      RW     1            6:0 minor frames per major frame, 1 to 64
0x024        ``GAP``              RW     128          11:0 intermessage gap, at least 128
0x028        ``TIMEOUT``          RW     896          11:0 no-response timeout
0x02C        ``RESP_WINDOW``      RW     see fields   11:0 ``RESP_MIN`` (256), 27:16 ``RESP_MAX`` (768)
0x030        ``FAILSAFE``         RW     46080        16:0 transmitter fail-safe, at least 43520
0x034        ``HEALTH_CFG``       RW     see fields   7:0 ``DEMOTE_N`` (3), 15:8 ``RESTORE_M`` (4)
0x038        ``LOG_BASE``         RW     0x3C00       13:4 byte address of the log ring
0x03C        ``LOG_SIZE``         RW     4            3:0 log2 of the ring's entries, 4 to 9
0x040        ``LOG_WR_INDEX``     RO     0            9:0 next entry the block writes
0x044        ``LOG_RD_INDEX``     RW     0            9:0 next entry the host reads
0x048        ``LOG_OVERFLOW``     RO     0            15:0 dropped entries, saturating
0x04C        ``FRAME_STATUS``     RO     0            5:0 current minor frame, 31:8 frame time
0x050        ``CNT_COMPLETED``    RO     0            completed messages
0x054        ``CNT_FAILED``       RO     0            failed messages
0x058        ``CNT_SKIPPED``      RO     0            skipped messages
0x05C        ``CNT_LATE``         RO     0            late starts
0x060        ``CNT_OVERRUN``      RO     0            frame overruns
0x080        ``APER_PUSH``        WO     0            7:0 descriptor index to queue
0x084        ``APER_STATUS``      RO     0            4:0 queued entries
0x090        ``COMMIT_LO``        RW     0            configuration row bits 31:0
0x094        ``COMMIT_HI``        RW     0            configuration row bits 63:32
0x098        ``COMMIT_INDEX``     WO     0            7:0 descriptor to write
0x0A0        ``HEALTH_SELECT``    RW     0            4:0 RT, 8 bus; a write takes a snapshot
0x0A4        ``HEALTH_SNAP0``     RO     0            snapshot row 0 bits 31:0
0x0A8        ``HEALTH_SNAP1``     RO     0            snapshot row 0 bits 63:32
0x0AC        ``HEALTH_SNAP2``     RO     0            snapshot row 1 bits 31:0
0x0B0        ``HEALTH_SNAP3``     RO     0            snapshot row 1 bits 63:32
0x0B4        ``HEALTH_RESTORE``   WO     0            4:0 RT, 8 bus
0x0B8        ``DEMOTED_A``        RO     0            bit ``rt`` set when bus A is demoted for it
0x0BC        ``DEMOTED_B``        RO     0            the same for bus B
0x100+4p     ``POLICY0`` to ``7`` RW     0            2:0 ``retries``, 4 ``alternate_first``,
                                                      8 no response, 9 format error,
                                                      10 message error, 11 busy (triggers)
============ ==================== ====== ============ ================================================

Bits not listed read as 0 and are ignored on writes. A value written below a
field's stated minimum stores the minimum (``GAP``, ``FAILSAFE``,
``MINOR_COUNT``, ``LOG_SIZE``), and one above its maximum stores the maximum
(``MINOR_COUNT``, ``LOG_SIZE``), so the register reads back what is in
effect. A write of ``LOG_BASE`` or ``LOG_SIZE`` sets both log indices to 0.
``COMMAND.CLEAR_COUNTERS`` clears the five counters and ``LOG_OVERFLOW``; an
event counted in the same cycle counts after the clear. ``LOG_RD_INDEX`` is
stored modulo the ring size and reads back so. ``FRAME_STATUS`` reads 0 while
frames do not run.
A write that sets ``CTRL.ENABLE`` while ``STATUS.CLEAR_BUSY`` is 1 answers
SLVERR and changes nothing. ``STATUS.RUNNING`` is 1 while frames run and
``STATUS.MESSAGE`` while a message is accepted and has not ended.

Requests that meet
------------------

============================================== ==================================================
Requests                                       Outcome
============================================== ==================================================
AXI read and write presented in one cycle      the write is served first
host and block access one RAM row              served one after the other; each access is whole
                                               and the host write touches only its bytes
commit and capture of one descriptor           the capture sees the whole old or the whole new row
snapshot and health update of one entry        the snapshot sees the entry before or after it
restore and health update of one entry         applied one after the other in arrival order
``LOG_RD_INDEX`` write and an append           the append is checked against the old read index
withdrawal and start of a message in one cycle the message has started and runs to its end
tick and acceptance of the next frame's entry  an entry accepted before its tick starts at
                                               ``T0 + offset``
``ENABLE`` set during the post-reset clear     SLVERR, no change
``APER_PUSH`` and ``FLUSH``                    the flush ends the entries queued before it
``FLUSH`` and a hold that returns the head     a flush before the head is back in the queue
                                               spares it, and the flushed ends follow its end
host write to the row of a captured message    the captured message is not affected
``CTRL`` write and the capture of a head       a head that reaches the head of the queue
                                               less than its capture and duration time (8
                                               clocks, longer while the RAM is busy) before
                                               the write takes effect may be judged under
                                               either setting
============================================== ==================================================

Reset
-----

``rst_ni`` resets the whole block, which has one clock domain. The core
enters reset two clocks after ``rst_ni`` falls, and the transmit pins go
idle (``tx_inh = 1``) at once. The block leaves reset two clocks after
``rst_ni`` rises. ``rst_ni`` must be held low for at least two clock edges.
Reset puts every register to its reset value, clears the ping-pong state,
the aperiodic queue, the log indices and the counters, and starts the health
table clear. It keeps every other RAM content. No AXI channel accepts a
transfer while the block is in reset (every ready is 0), and an AXI transfer
in progress when reset is asserted is lost: its response never comes, and a
write taken in the last cycles before the core enters reset may or may not
have been applied. A commit whose write response has not been given is
written whole or not at all. An access presented in the first cycle after
reset ends is taken (its ready rises in the second cycle) and served like
any other, and only a write that sets ``CTRL.ENABLE`` is refused until the
health clear ends.

Limits
------

========================== ==================================
Quantity                   Limit
========================== ==================================
descriptors                256
data words per message     32
schedule offset            24 bits, 0 to 16,777,215 clocks
``MINOR_PERIOD``           24 bits
minor frames               1 to 64
list entries per frame     256
``GAP``                    128 to 4095
``TIMEOUT``                0 to 4095
``RESP_MIN``, ``RESP_MAX`` 0 to 4095
``FAILSAFE``               43,520 to 131,071
retries                    0 to 7
worst-case duration        20 bits
fit sum                    26 bits
aperiodic queue            16 entries
event log                  16 to 512 entries
========================== ==================================
