Remote terminal interface specification
=======================================

``ep_rt`` is a MIL-STD-1553B remote terminal for one redundant bus pair. It
answers commands sent to its strapped RT address, and to the broadcast
address when broadcast is enabled, on either bus. It stores and sends data
words through per-subaddress buffers in single, ping-pong or circular mode,
refuses commands marked in an illegal-command table, executes the mode codes
of the standard and logs messages with a time tag. This manual specifies
everything that is seen at the ports, registers and message RAM. Where the
word "must" is applied to software, behaviour outside the rule is not
specified.

All times are in clocks of ``clk_i`` (64 MHz, 15.625 ns). One bit is 64
clocks, one half-bit 32 clocks and one word 1280 clocks. Bus signalling,
the receiver's rules (jitter, glitches, sync confirmation, bit decision,
word validity and contiguity) and the echo blanking are those of the bus
controller, as its interface specification states them in the sections
"Bus signalling" and "Receiver".

Ports
-----

============================ ===== ====================================================
Port                         Dir   Description
============================ ===== ====================================================
``clk_i``                    in    clock, 64 MHz
``rst_ni``                   in    asynchronous reset, active low
``tx_p_o[1:0]``              out   transmit positive, index 0 is bus A, registered
``tx_n_o[1:0]``              out   transmit negative, registered
``tx_inh_o[1:0]``            out   transmit inhibit, registered, 1 in reset
``rx_p_i[1:0]``              in    receive positive, asynchronous
``rx_n_i[1:0]``              in    receive negative, asynchronous
``rt_addr_i[4:0]``           in    RT address straps, asynchronous, static in use
``rt_addr_par_i``            in    strap parity, odd over the six strap bits
``s_axi_*``                  \-    AXI4-Lite slave, as on the bus controller
``chip_time_i[63:0]``        in    chip time, a count of ``clk_i`` cycles
``irq_o``                    out   interrupt, registered level
``sync_o``                   out   one-clock pulse for each synchronize mode code
============================ ===== ====================================================

The AXI4-Lite slave has the same signals, widths and response codes as the
bus controller's. When a write and a read are presented in one cycle, the
write is served first. Registers are at byte addresses 0x0000 to 0x0FFF and
the message RAM at 0x4000 to 0x7FFF. An access to any other address gets
SLVERR.

Time points
-----------

A time point is the value of ``chip_time_i`` in the first clock cycle in which
a pin shows the new level, as in the bus controller.

============ ===============================================================
Point        Definition
============ ===============================================================
``S``        the mid-sync crossing of a received word
End          ``S + 1184`` for a received word, the first idle cycle after a
             transmitted word
``P``        ``S + 1152`` of the last word this RT receives for the message:
             the command word of a transmit command or a mode code without
             a data word from the bus controller, otherwise the last data
             word (for RT-RT, the transmitting RT's last data word)
``R``        start of the status word on the pins plus 96 (its mid-sync)
Response     ``R - P``
time
``P2``       ``S + 1152`` of the second command of an RT-RT transfer
``Q``        ``P2 + RTRT_TIMEOUT``, the RT-RT decision point
============ ===============================================================

The response time equals ``RESP_DELAY`` within one clock for every reply
that no line activity held (see "Replies").

Commands for this RT
--------------------

A command for this RT is a word from either bus's decoder with a command
sync, no error flag, and the RT address field equal to the latched address,
or equal to 31 while ``BCAST_ENABLE`` is set, received while ``ENABLE`` is
set. A word with a command sync and an error flag changes nothing. Commands
for other RTs are ignored, except as the second command of an RT-RT transfer
and while this RT receives data (below).

The decoder, shared with the bus controller, gives a word a bit-count error
unless the line is quiet for a quarter bit (16 clocks) after its parity bit,
or the line stays at one bus level from within that quarter bit until at least
``End + 71``, as it does in the first half of a contiguous sync. A word
followed by such a level is delivered without an error, whether or not a sync
follows, and the level is taken as the rest of the response. Activity that
forms no sync and changes level or ends before ``End + 60`` cannot be told
from a further bit, so a command word followed by it is ignored. A level that
ends between the two can give either outcome, depending on where the zero
crossings around the word's end place it on the decoder's grid.

The decoder delivers a word in cycle ``End + 19`` when the line goes idle
after it, and in cycle ``End + 83`` when the next word follows it contiguously
or a level held as above follows it. With the zero crossings around the word's
end at the jitter limit of ±120 ns and the sender 0.1 % off its rate, the
second lies between ``End + 78`` and ``End + 89``. A word cut short by an idle
line is delivered 19 cycles after the line goes idle, with a bit-count error,
and ends a receive as ``DATA_ERROR``.

The command word holds the RT address in bits 15:11, T/R in bit 10 (1 is
transmit), the subaddress in bits 9:5 and the word count or mode code in
bits 4:0. Subaddress 0 or 31 marks a mode code. A word count of 0 means 32.

Every command for this RT supersedes the message in progress, if any, in the
cycle the decoder delivers it (see "Superseding commands"). It is then
checked for legality (see "Legality") and served.

Messages
--------

================== ================================ ============================
Message            Words after the command          Reply
================== ================================ ============================
Receive            ``n`` data words                 status
Transmit           none                             status and ``n`` data words
Mode, no data      none                             status
Mode, data to RT   one data word                    status
Mode, data from RT none                             status and one data word
RT-RT receive      second command, then the         status
                   transmitting RT's status and
                   ``n`` data words
================== ================================ ============================

Data words must follow the command, and each other, contiguously. A broadcast
message gets no reply. ``n`` is the word count of the command (1 to 32).

RT-RT receive
~~~~~~~~~~~~~

A receive command for this RT (own address or broadcast) to a subaddress
followed contiguously on the same bus by a valid transmit command whose RT
address is neither this RT's nor 31 and whose subaddress is not 0 or 31
makes this RT the receiver of an RT-RT transfer. The RT then waits for the transmitting
RT's status word. That status counts only if its ``S`` is at or before
``Q``. It must be valid, carry the command sync, carry the address of the
second command, and have message error and busy clear. ``n`` data words,
taken from this RT's own command, must follow it contiguously. ``P`` is then
the last data word's ``S + 1152``.

Broadcast RT-RT with this RT as sender
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A broadcast receive command to a subaddress followed contiguously on the
same bus by a transmit command for this RT makes this RT the sender of a
broadcast RT-RT transfer. The broadcast receive is dropped with no change of BCR or message
error, no log entry and no counter, and the transmit command is served as
usual.

A receive command for this RT's own address followed contiguously by a
command for this RT is an ordinary superseding command on the same bus: the
receive ends as ``WORD_COUNT`` and the second command is served.

Legality
--------

A command is illegal when the standard forbids its form or when its bit in
the illegal-command table is set. The forbidden forms are:

* a mode code 0 to 15 with T/R clear,
* a mode code 16, 18 or 19 with T/R clear, and a mode code 17, 20 or 21 with
  T/R set,
* a broadcast transmit command to a subaddress,
* a broadcast of mode code 0, 2, 16, 18 or 19.

Broadcast is allowed for receive subaddress commands and for mode codes 1, 3
to 8, 17, 20 and 21. Reserved mode codes 9 to 15 with T/R set and 22 to 31
in either direction are legal unless the table marks them. The host is
expected to mark them illegal. A legal reserved mode code 22 to 31 carries one data word, from
the bus controller when T/R is clear and from the RT (0) when T/R is set, and
has no other effect.

The illegal-command table is 4,096 bits at RAM bytes 0x0400 to 0x05FF. The
bit for a command has the index ``{broadcast, T/R, subaddress, word count or
mode code}`` (12 bits, broadcast in bit 11), at byte ``0x400 + index / 8``,
bit ``index % 8``. A set bit marks the command illegal. The table is read
for every command, so a host write applies from the next command whose word
ends after the write response.

An illegal command clears BCR (and message error) like any other command,
then sets message error. A transmit form gets a status-only reply. A receive
form has its data words received and checked but not stored, and then gets a
status-only reply. An illegal broadcast gets no reply. The outcome is
``ILLEGAL`` whatever else ends the message, except a fail-safe trip
(``FAILSAFE``) and the clearing of ``ENABLE`` (``DISABLED``).

Replies
-------

The reply's status word starts on the pins at ``P + RESP_DELAY - 96``, so
``R - P`` equals ``RESP_DELAY``. Data words follow it contiguously.
``RESP_DELAY`` can be set from 320 to 768 clocks (5 to 12 µs). The lower
limit leaves time to see an extra data word: a word that follows the last
expected one contiguously starts at ``P + 32``, and its sync is confirmed
about ``P + 210``, before the earliest reply start of ``P + 224``.

The RT does not start a transmission on a bus whose line is active with
another sender, within the decoder's decision hold. A line-activity onset on
the message's bus between ``P`` and the reply start holds the reply until the
decoder decides. A confirmed sync ends the message as ``WORD_COUNT`` with no
reply, and the word is handled like any other word (a command for this RT is
served). So does a word that the decoder hands over cut at its length limit
before its sync is confirmed. Activity that fails to form a sync releases the hold 19 clocks after
the line goes idle. If the line is still active one sync decision time (193
clocks) after the onset, the hold is released when the bus level then on the
line ends without beginning a sync, with the bounds that the bus controller's
interface specification gives under "Starts and holds". An onset that
reaches the pins less than the decoder's input latency (6 clocks) before the
reply start does not hold the reply. Activity that the decoder takes as a
response holds the reply until that response ends, at the latest at the
length limit that the bus controller's interface specification gives under
"Receiver". The reply starts as soon as the hold is released, and the
message ends as ``LATE_REPLY`` if ``R - P`` exceeds ``RESP_DELAY + 1``.

A broadcast is complete once the line has gone idle after its last word. A
sync confirmed after that belongs to the next message and does not end the
broadcast, which ends at its usual time, so a bus controller can start the
next message after the minimum gap of the standard whatever ``RESP_DELAY``
is. A message on a shut-down bus likewise ignores syncs after its reply
would have started, other than a command for this RT on that bus (see
"Shutdown and fail-safe").

Activity after the line has gone idle neither delays a broadcast's end nor
changes its outcome, so a broadcast is never ``LATE_REPLY``. On a shut-down
bus, an onset between ``P`` and the start of the withheld reply holds that
start as it would hold a reply, and a confirmed sync ends the message as
``WORD_COUNT``. Otherwise the message ends one reply length after the held
start, and its outcome stays ``SHUTDOWN``.

The reply is sent on the bus the command came on. Both transmitters never
drive at once.

Status word
-----------

===== ===================================================================
Bits  Field
===== ===================================================================
15:11 the latched RT address
10    message error (ME)
9     instrumentation, 0
8     service request, from ``STATUS_BITS``
7:5   reserved, 0
4     broadcast command received (BCR)
3     busy, from ``STATUS_BITS``
2     subsystem flag, from ``STATUS_BITS``
1     dynamic bus control acceptance (DBCA)
0     terminal flag, from ``STATUS_BITS`` unless inhibited by mode code 6
===== ===================================================================

Every command for this RT other than mode codes 2 (transmit status word)
and 18 (transmit last command) clears ME and BCR when it is validated. A
broadcast command then sets BCR, except the dropped receive of a broadcast
RT-RT in which this RT sends. The outcomes ``ILLEGAL``, ``DATA_ERROR``,
``WORD_COUNT``, ``NO_STATUS`` and ``BAD_STATUS`` set ME. DBCA is set only in
the reply to mode code 0 while ``DBC_ACCEPT`` is set. Mode codes 2 and 18
reply with the status word as it was before the command.

``LAST_COMMAND`` holds the last command for this RT, other than mode codes
2 and 18. ``LAST_STATUS`` holds the last status word transmitted.

Busy
~~~~

While the busy bit is set, a legal subaddress command gets a status-only
reply (receive commands after their data words), its data is neither stored
nor sent, and its outcome is ``BUSY``. A broadcast receive is checked and
not stored, and its outcome is ``BUSY``. Mode codes run normally.

Mode codes
----------

==== ===== ====== ========= ===========================================================
Code T/R   Data   Broadcast Action
==== ===== ====== ========= ===========================================================
0    1     none   no        dynamic bus control: DBCA in the reply if ``DBC_ACCEPT``
1    1     none   yes       synchronize: ``sync_o`` pulse, ``SYNC_TAG`` set
2    1     none   no        transmit status word: reply with the previous status word
3    1     none   yes       initiate self-test: logged
4    1     none   yes       transmitter shutdown: shut down the other bus
5    1     none   yes       override transmitter shutdown: restore the other bus
6    1     none   yes       inhibit terminal flag: TF reads 0 in the status word
7    1     none   yes       override inhibit terminal flag
8    1     none   yes       reset remote terminal (below)
16   1     sent   no        transmit vector word: data word from ``VECTOR``
17   0     rcvd   yes       synchronize with data word: ``sync_o`` pulse,
                            ``SYNC_DATA`` and ``SYNC_TAG`` set
18   1     sent   no        transmit last command: data word is ``LAST_COMMAND``
                            as before this command
19   1     sent   no        transmit BIT word: data word from ``BIT_WORD``
20   0     rcvd   yes       selected transmitter shutdown: data word kept in
                            ``SELECTED_WORD``, no other effect
21   0     rcvd   yes       override selected transmitter shutdown: as 20
==== ===== ====== ========= ===========================================================

A mode code takes effect at its valid end (see "Message end"), so its own
reply is not changed by it. ``SYNC_TAG`` is the ``S`` of the command word.
Reset remote terminal clears ME, BCR, both shutdowns and the terminal flag
inhibit after its reply, sets the ``RESET_RT`` interrupt cause, and ends
nothing else. A broadcast mode code takes effect in the same way without a
reply.

Shutdown and fail-safe
~~~~~~~~~~~~~~~~~~~~~~

A command received on a bus whose transmitter is shut down is processed as
usual (data stored, mode codes executed) but no word is transmitted, and it
ends as ``SHUTDOWN`` when its reply would have ended. A command for this RT
on the shut-down bus before then ends the message as ``WORD_COUNT``. A
broadcast command, which has no reply, ends as on a bus that is not shut
down. Reset and reset remote terminal clear both shutdowns.

The encoder's fail-safe stops a transmission that lasts 43,520 clocks, which
no legal reply reaches (33 words are 42,240 clocks). A trip idles the pins,
inhibits that transmitter until the next command for this RT on that bus,
ends the message as ``FAILSAFE`` and sets the ``FAILSAFE`` interrupt cause.

Errors
------

Each message ends with exactly one outcome. Where several apply, the
earliest in the message wins, and the table's order decides within a cycle.

==== ================ ========================================================= ==========
Code Outcome          Condition                                                 Reply
==== ================ ========================================================= ==========
1    ``ILLEGAL``      illegal command                                           see
                                                                                Legality
4    ``SUPERSEDED``   a command for this RT on the other bus before the end     none
                                                                                further
2    ``DATA_ERROR``   a data word with an error flag, or with a command sync    none
                      that is not a command for this RT or a valid RT-RT
                      second command
3    ``WORD_COUNT``   a data word missing (not contiguous, or the line idle),   none
                      an extra word or a confirmed sync before the reply,
                      or a command for this RT in place of a data word
5    ``NO_STATUS``    RT-RT: no transmitting RT status with ``S <= Q``          none
6    ``BAD_STATUS``   RT-RT: that status invalid, of data sync, wrongly         none
                      addressed, or with ME or busy set
9    ``FAILSAFE``     fail-safe trip during the reply                           stopped
11   ``DISABLED``     ``ENABLE`` cleared before the end                         stopped
8    ``SHUTDOWN``     valid, on a shut-down bus                                 none
7    ``BUSY``         valid subaddress command with busy set                    status
10   ``LATE_REPLY``   valid, reply held by activity that formed no sync         late
0    ``OK``           valid                                                     normal
==== ================ ========================================================= ==========

A message that ends with any outcome but ``OK``, ``LATE_REPLY`` and
``SHUTDOWN`` commits nothing (see "Subaddress buffers").

Message end
-----------

A message with a reply ends in the first idle cycle after its last word. A
broadcast message ends in the cycle before the one in which its reply would
have started, and a message on a shut-down bus when its reply would have
ended. An error ends the message when it is found. At a valid end the
buffers commit, mode codes take effect, ``sync_o`` pulses for the
synchronize codes, and the counters and log see the end. The host sees the
state row, counters and log entry of a message within 256 clocks of its end.

Superseding commands
--------------------

A command for this RT on the other bus ends the message in progress at once
as ``SUPERSEDED``, whatever its phase (receiving data, waiting for the
transmitting RT, waiting to reply, or transmitting), and the new command is
served from its own ``P``. A transmission in progress stops: the pins of its
bus are idle (``tx_p = tx_n = 0``, ``tx_inh = 1``) at the latest two clocks
after the cycle in which the decoder delivers the superseding command word.
A command for this RT that arrives on the message's own bus ends the message
as ``WORD_COUNT`` instead. A superseded or ended message commits nothing.

When both decoders deliver a command for this RT in the same cycle, bus A's
command is taken first and is superseded at once by bus B's.

Subaddress buffers
------------------

Each subaddress 1 to 30 has a receive and a transmit descriptor of 16 bytes.
The descriptor index is ``{T/R, subaddress}`` and the descriptor sits at RAM
byte ``16 * index``. Its first 8-byte row is the configuration, written by
the host. Its second row is the state, written by the block. Broadcast
receive data uses the subaddress's receive descriptor. Descriptors of
subaddresses 0 and 31 are not used. A descriptor is read when its command is
validated. A host write applies to every command whose word ends after the
write response. A write answered in the 128 clocks after the End of a
command word may or may not apply to that command, and a write answered
later applies from the next command.

Configuration row
~~~~~~~~~~~~~~~~~

======= ==================== =================================================
Bits    Field                Meaning
======= ==================== =================================================
1:0     ``mode``             0 single, 1 ping-pong, 2 circular, 3 reserved
                             (acts as single)
2       ``irq``              set the ``LOG`` interrupt cause when an entry
                             of this descriptor is written
3       ``log_success``      log ``OK`` and ``BUSY`` ends too
4       ``swap_toggle``      ping-pong transmit: the host's swap request
15:5    reserved             0
28:16   ``buffer0``          word address of buffer 0, or of the ring
31:29   reserved             0
44:32   ``buffer1``          word address of buffer 1 (ping-pong)
47:45   reserved             0
51:48   ``ring_log2``        circular: the ring holds ``2 ^ ring_log2`` words
                             (0 to 12)
63:52   reserved             0
======= ==================== =================================================

Bits 31:0 are the 32-bit word at the descriptor's byte offset 0 and bits 63:32
the word at offset 4. A word address ``a`` is RAM byte ``2 * a``, a 16-bit
little-endian word. Data word ``k`` of a message is at word ``buffer + k``,
wrapping at the end of the RAM.

State row
~~~~~~~~~

======= ==================== =================================================
Bits    Field                Meaning
======= ==================== =================================================
12:0    ``ring_pointer``     circular: word offset of the next message in the
                             ring
13      ``current``          ping-pong: current buffer
14      ``fresh``            ping-pong receive: the other buffer holds a
                             complete message not yet made current
15      ``swap_applied``     ping-pong transmit: the last swap toggle applied
23:16   ``wrap_count``       circular: ring wraps, modulo 256
31:24   ``message_count``    valid ends that committed, modulo 256
63:32   ``tag``              bits 31:0 of ``S`` of the command of the last
                             message that committed
======= ==================== =================================================

The current buffer, fresh flag, swap-applied toggle and ring pointer are kept
in flops, and the state row mirrors them. The block writes the whole row after
every change. The host's writes to state rows are refused with SLVERR.

Single mode
~~~~~~~~~~~

Data is written to or read from ``buffer0`` in place. A receive message that
ends in error leaves the words it received in the buffer, so single mode does
not protect the host from torn data.

Ping-pong receive
~~~~~~~~~~~~~~~~~

A receive message writes the buffer that is not current. Its first data word
written clears ``fresh``. A valid end sets ``fresh``, and then, when the
subaddress is not locked, makes the written buffer current and clears
``fresh``. The host locks receive subaddresses through ``LOCK``. While a
subaddress is locked its current buffer does not change. At an unlock, when
``fresh`` is set, the other buffer becomes current and ``fresh`` is cleared,
whatever the descriptor's ``mode``. A message that failed after writing part
of the other buffer has cleared ``fresh``, so its words never become
current.

An unlock that meets a receive message to the subaddress in progress does
not flip at once, because the message writes the other buffer. The flip is
decided at the message end instead. A valid end makes the written buffer
current, and an end in error makes the other buffer current only when
``fresh`` is still set, which is the case when the message wrote no data
word. A message is in progress from 128 clocks after the end of its command
word to its end. An unlock in the first 128 clocks may also flip at once.

A write to ``LOCK`` is answered only when every commit already decided for a
ping-pong receive subaddress whose lock it changes, and every flip of its own
unlocks, has
reached the flops and the state row. A host that reads ``current`` from the
state row after the response therefore reads the buffer that stays current
while the lock holds.
An unlock and a valid end of the same subaddress in the same cycle act as
the end followed by the unlock. A lock and a valid end in the same cycle act
as the end followed by the lock.

Ping-pong transmit
~~~~~~~~~~~~~~~~~~

The block sends the current buffer. The host fills the other buffer and then
inverts ``swap_toggle``. When a legal transmit command to the subaddress is
validated with busy clear and ``swap_toggle`` differs from ``swap_applied``,
the current buffer flips and ``swap_applied`` takes the toggle before the
first word is read. The swap stands even if the message then fails. The
buffer never changes inside a message.

Circular mode
~~~~~~~~~~~~~

The ring is ``2 ^ ring_log2`` words at ``buffer0`` with its low ``ring_log2``
bits taken as 0. Data word ``k`` of a message is at ring offset
``(ring_pointer + k) mod size``, where the pointer is taken modulo the
ring size, so a rewrite that shrinks the ring keeps the pointer's low bits.
A valid receive message is appended and a
valid transmit message sends the next words. At a valid end the pointer
advances by the word count, and ``wrap_count`` adds the number of times it
passed the end of the ring. An error or a superseding command leaves the
pointer where it was. The ring has no reader index. The host uses the log's
data addresses and the wrap count to find what was overwritten.

Commit
~~~~~~

A message commits at a valid end (``OK``, ``LATE_REPLY``, or ``SHUTDOWN`` of
a receive) that moved data: the ping-pong flip or ``fresh``, the ring
pointer, ``message_count`` and ``tag``. Illegal, busy and mode-code messages
do not commit.

Message RAM
-----------

================= ========================================================
Byte range        Contents
================= ========================================================
0x0000 to 0x03FF  64 descriptors of 16 bytes
0x0400 to 0x05FF  illegal-command table
0x0600 to 0x3FFF  data buffers and the event log, placed by the host
================= ========================================================

Host reads and writes reach any byte at ``0x4000 + byte``. Writes use the byte
strobes, so a write of one half of a row never disturbs the other. Writes to
state rows get SLVERR. Reset keeps the RAM contents, and the post-reset pass
rewrites every state row to 0.

Event log
---------

The event log is a ring of 16-byte entries at byte ``LOG_BASE`` of the
message RAM with ``2 ^ LOG_SIZE`` entries. It behaves as the bus
controller's: it holds at most ``2 ^ LOG_SIZE - 1`` entries and is full when
the write index plus one equals the read index, a new entry that finds it
full is dropped and counted in ``LOG_OVERFLOW``, the block writes row 0, then
row 1, and only then advances ``LOG_WR_INDEX``, and the host consumes entries
by writing ``LOG_RD_INDEX``. A write of ``LOG_BASE`` or ``LOG_SIZE`` sets both
indices to 0.

======= ====== ================ ===============================================
Row     Bits   Field            Meaning
======= ====== ================ ===============================================
0       47:0   ``tag``          bits 47:0 of ``S`` of the command word
0       63:48  ``status``       status word transmitted, 0 if none
1       15:0   ``command``      the command word
1       31:16  ``second``       RT-RT receive: the second command; mode code
                                with data: the data word; otherwise 0
1       44:32  ``data_addr``    word address of data word 0, 0 when no data
                                was stored or sent
1       50:45  ``words``        data words stored or sent (0 to 32)
1       54:51  ``outcome``      outcome code
1       55     ``bus``          bus of the command
1       56     ``broadcast``    broadcast command
1       63:57  reserved         0
======= ====== ================ ===============================================

Every message ends with one entry unless it is an ``OK`` or ``BUSY``
subaddress message whose descriptor has ``log_success`` clear. Mode codes
are always logged. ``data_addr`` and ``words`` describe the buffer words
written or read, including the words a failed receive left behind. A
transmitted word counts once its parity bit is on the pins. A mode code has
no buffer words.

For a legal transmit mode code with data, ``second`` is the data word taken
when the command was validated, whether or not it reached the pins, so it is
logged also when the reply is cut by a superseding command, never started or
withheld on a shut-down bus. It is 0 for an illegal one. For a receive mode
code with data, ``second`` is the data word received without error, and 0
when none was.

Counters and interrupts
-----------------------

Four saturating 32-bit counters count message ends, whether logged or not.

=================== =====================================================
Counter             Outcomes
=================== =====================================================
``CNT_VALID``       ``OK``, ``BUSY``, ``SHUTDOWN``, ``LATE_REPLY``
``CNT_ERROR``       ``DATA_ERROR``, ``WORD_COUNT``, ``NO_STATUS``,
                    ``BAD_STATUS``
``CNT_ILLEGAL``     ``ILLEGAL``
``CNT_SUPERSEDED``  ``SUPERSEDED``
=================== =====================================================

``FAILSAFE`` and ``DISABLED`` ends count in none. Writing 1 to
``COMMAND`` bit 0 clears all four and ``LOG_OVERFLOW``, and an end counted or
an entry dropped in the same cycle counts after the clear.

``IRQ_STATUS`` holds four sticky causes: ``LOG`` (an entry written from a
descriptor with ``irq`` set), ``OVERFLOW`` (an entry dropped), ``FAILSAFE``
(a fail-safe trip) and ``RESET_RT`` (reset remote terminal executed).
Writing 1 clears a cause, and a cause raised in the same cycle stays set.
``irq_o`` rises in the third cycle after the cycle in which a cause with its
bit set in ``IRQ_MASK`` is set. ``RESET_RT``, for example, is set in the
first idle cycle ``E`` after the reply to mode code 8, and ``irq_o`` rises
in ``E + 3``. A cause that writes of 1 to ``IRQ_STATUS`` leave set counts as
set in the last cycle in which such a write leaves it set.

Registers
---------

============ ===================== ====== =========== ==========================================
Address      Name                  Access Reset       Contents
============ ===================== ====== =========== ==========================================
0x000        ``ID``                RO     0x45505254  block identifier
0x004        ``VERSION``           RO     0x00000100  15:8 major (1), 7:0 minor (0)
0x008        ``CTRL``              RW     0           0 ``ENABLE``, 1 ``BCAST_ENABLE``,
                                                      2 ``DBC_ACCEPT``
0x00C        ``STATUS``            RO     \-          0 post-reset pass running, 1 enabled,
                                                      2 message in progress, 3 bus A shut down,
                                                      4 bus B shut down, 5 terminal flag
                                                      inhibited
0x010        ``STRAPS``            RO     \-          4:0 live straps, 5 live parity bit,
                                                      6 live parity good, 12:8 latched
                                                      address, 16 latched address valid
0x014        ``STATUS_BITS``       RW     0           0 terminal flag, 1 subsystem flag,
                                                      2 busy, 3 service request
0x018        ``RESP_DELAY``        RW     384         9:0 response time, 320 to 768
0x01C        ``RTRT_TIMEOUT``      RW     3648        12:0 RT-RT wait, 256 to 8191
0x020        ``VECTOR``            RW     0           15:0 vector word
0x024        ``BIT_WORD``          RW     0           15:0 BIT word
0x028        ``SYNC_DATA``         RO     0           15:0 data word of the last mode code 17
0x02C        ``SYNC_TAG_LO``       RO     0           31:0 of ``SYNC_TAG``; a read also latches
                                                      63:32 for ``SYNC_TAG_HI``
0x030        ``SYNC_TAG_HI``       RO     0           63:32 of ``SYNC_TAG`` as latched
0x034        ``LAST_COMMAND``      RO     0           15:0 last command, 16 valid
0x038        ``LAST_STATUS``       RO     0           15:0 last status word transmitted
0x03C        ``SELECTED_WORD``     RO     0           15:0 data word of the last mode code
                                                      20 or 21
0x040        ``LOCK``              RW     0           bit ``n`` locks receive subaddress ``n``
                                                      (1 to 30; bits 0 and 31 read 0)
0x044        ``LOG_BASE``          RW     0x3C00      13:4 byte address of the log ring
0x048        ``LOG_SIZE``          RW     4           3:0 log2 of the entries, 4 to 9
0x04C        ``LOG_WR_INDEX``      RO     0           9:0 next entry the block writes
0x050        ``LOG_RD_INDEX``      RW     0           9:0 next entry the host reads
0x054        ``LOG_OVERFLOW``      RO     0           15:0 dropped entries, saturating
0x058        ``IRQ_STATUS``        W1C    0           0 ``LOG``, 1 ``OVERFLOW``, 2 ``FAILSAFE``,
                                                      3 ``RESET_RT``
0x05C        ``IRQ_MASK``          RW     0           3:0 enable of each cause
0x060        ``CNT_VALID``         RO     0           saturating count
0x064        ``CNT_ERROR``         RO     0           saturating count
0x068        ``CNT_ILLEGAL``       RO     0           saturating count
0x06C        ``CNT_SUPERSEDED``    RO     0           saturating count
0x070        ``COMMAND``           WO     \-          0 clear the counters
============ ===================== ====== =========== ==========================================

Register accesses are 32 bits wide; byte strobes other than all four ones
get SLVERR on a register write. Reserved bits read 0. A write outside a
register's range (``RESP_DELAY``, ``RTRT_TIMEOUT``, ``LOG_SIZE``, an index
beyond the ring) gets SLVERR and changes nothing. The range is checked on
the whole 32-bit value, so a set reserved bit puts such a write out of range.
Other writes ignore reserved bits. Writes to read-only registers, and reads
and writes of offsets the table does not list, get SLVERR. A read of
``COMMAND`` returns 0.

Register changes apply from the next command. ``RESP_DELAY`` and
``RTRT_TIMEOUT`` are taken when a command for this RT is validated, which in
an RT-RT receive is its receive command.

Enable and address straps
-------------------------

The straps pass a two-flop synchronizer at all times, and ``STRAPS`` shows
them. A ``CTRL`` write that sets ``ENABLE`` while it is clear latches the
straps. The write gets SLVERR and changes nothing when the six strap bits
have even parity, when the address is 31, or while the post-reset pass runs.
While ``ENABLE`` is clear the RT ignores both buses and never transmits.
Clearing ``ENABLE`` ends the message in progress as ``DISABLED``, and the
pins are idle from the third clock after the handshake of the clearing
write. A message that ends in the clock after the handshake ends as usual.

Reset
-----

``rst_ni`` is asserted asynchronously and released through the reset
synchronizer. It must be held low for at least two clock edges. Reset
inhibits both transmitters, holds the AXI ready signals low, puts every
register to its reset value, and clears the counters, the log indices, the
locks, the shutdowns and the ping-pong and ring state. The RAM keeps its
contents. When reset ends, the post-reset pass writes every state row to 0,
which takes at most 256 clocks. During the pass, register and RAM accesses
are served, and only a write that sets ``ENABLE`` is refused. An AXI
transfer in progress when reset is asserted is lost. The block has one clock
domain, and ``rst_ni`` resets all of it.

Requests that meet
------------------

============================================== =================================================
Requests                                       Outcome
============================================== =================================================
host write of a configuration row or table     a command whose word ends after the write
bit, and a command                             response uses the new value; a response in
                                               the 128 clocks after its End may or may not
                                               apply, a later one does not
``LOCK`` write and a commit of that            the commit is applied first, then the lock;
subaddress                                     the write response waits for both
unlock and a valid end in one cycle            the end, then the unlock
unlock and a receive message of that           the flip is decided at the message end
subaddress in progress
``swap_toggle`` write and a transmit command   as a configuration row write
commands for this RT on both buses in one      bus A's command is superseded by bus B's
cycle
superseding command and a message end in one   the end stands; the new command is served
cycle
``COMMAND`` clear and a counted end            the end counts after the clear
``IRQ_STATUS`` write and a new cause           the cause stays set
``LOG_RD_INDEX`` write and an append           the append is checked against the old index
``CTRL`` clear of ``ENABLE`` and a command     the command is ignored
============================================== =================================================

Limits
------

========================== =========================================
Quantity                   Limit
========================== =========================================
``RESP_DELAY``             320 to 768 clocks
``RTRT_TIMEOUT``           256 to 8191 clocks
data words per message     32
ring size                  1 to 4,096 words
event log                  16 to 512 entries
post-reset pass            256 clocks
========================== =========================================
