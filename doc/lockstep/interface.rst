Lockstep comparator interface specification
===========================================

``ep_lockstep`` runs two identical processor cores as one. Core A, the leading
core, talks to the system. Core B, the checker, runs the same program
``Stagger`` clocks behind it. The block compares everything the cores drive,
and when they differ it rolls both back to the last checkpoint, a verified
copy of the architectural state taken at an instruction boundary, and lets
them run again. Stores are held in the block until the next checkpoint
commits, so memory always matches the checkpoint that a rollback returns to.
This manual specifies everything seen at the ports and registers. Where
"must" is applied to a core, the system or software, behaviour outside the
rule is not specified.

All times are in clocks of ``clk_i`` (100 MHz). A clock ``t`` is the cycle
between two rising edges. A signal "in clock ``t``" is its value sampled at
the rising edge that ends clock ``t``.

Parameters
----------

============== ======= ======= ===============================================
Parameter      Default Range   Meaning
============== ======= ======= ===============================================
``Stagger``    2       1 to 4  clocks by which core B follows core A
``StateWords`` 40      1 to 48 words of architectural state on the state port
============== ======= ======= ===============================================

Fixed figures: at most 2 outstanding requests on each core port
(``MaxOutstanding``), at most 2 stores after a halt request
(``StoresAfterHalt``), at most 8 drain writes outstanding on the system
data port (``DrainOutstanding``), a store buffer of 32 entries, 4 device
regions, an event log of 16 entries and a comparator latency of 2 clocks.

Ports
-----

Index 0 of every per-core port is core A and index 1 is core B.

================================= === =================================================
Port                              Dir Description
================================= === =================================================
``clk_i``                         in  clock, 100 MHz
``rst_ni``                        in  asynchronous reset, active low
``core_rst_no[1:0]``              out core reset, active low, registered
``core_halt_req_o[1:0]``          out halt request
``core_halted_i[1:0]``            in  core is halted at an instruction boundary
``core_alert_i[1:0]``             in  core's own error detection, may be tied low
``core_irq_o[1:0]``               out interrupt to the core
``core_state_addr_o[1:0][5:0]``   out state port word address
``core_state_we_o[1:0]``          out state port write
``core_state_wdata_o[1:0][31:0]`` out state port write data
``core_state_rdata_i[1:0][31:0]`` in  state port read data, one clock after the address
``core_instr_req_i[1:0]``         in  fetch request
``core_instr_addr_i[1:0][31:0]``  in  fetch byte address
``core_instr_gnt_o[1:0]``         out fetch grant
``core_instr_rvalid_o[1:0]``      out fetch response
``core_instr_rdata_o[1:0][31:0]`` out fetched word
``core_instr_err_o[1:0]``         out fetch error, with ``rvalid``
``core_data_req_i[1:0]``          in  data request
``core_data_we_i[1:0]``           in  store
``core_data_be_i[1:0][3:0]``      in  byte enables
``core_data_addr_i[1:0][31:0]``   in  byte address, word aligned bits ignored
``core_data_wdata_i[1:0][31:0]``  in  store data
``core_data_gnt_o[1:0]``          out data grant
``core_data_rvalid_o[1:0]``       out data response
``core_data_rdata_o[1:0][31:0]``  out load data
``core_data_err_o[1:0]``          out data error, with ``rvalid``
``sys_instr_req_o``               out system fetch request, registered
``sys_instr_addr_o[31:0]``        out registered
``sys_instr_gnt_i``               in  system fetch grant
``sys_instr_rvalid_i``            in  system fetch response
``sys_instr_rdata_i[31:0]``       in
``sys_instr_err_i``               in
``sys_data_req_o``                out system data request, registered
``sys_data_we_o``                 out registered
``sys_data_be_o[3:0]``            out registered
``sys_data_addr_o[31:0]``         out registered, bits 1:0 are 0
``sys_data_wdata_o[31:0]``        out registered
``sys_data_gnt_i``                in
``sys_data_rvalid_i``             in
``sys_data_rdata_i[31:0]``        in
``sys_data_err_i``                in
``irq_i``                         in  interrupt, level, synchronous to ``clk_i``
``s_axi_*``                       \-  AXI4-Lite slave, as on the bus controller
``time_i[63:0]``                  in  time, tags log entries
``irq_o``                         out interrupt, registered level
``fatal_o``                       out fatal state, registered level
================================= === =================================================

Request ports
~~~~~~~~~~~~~

The core ports and the system ports use one request style. A request is
presented with ``req`` high and is taken in the clock in which ``gnt`` is
high. Responses come in request order, with ``rvalid`` high for one clock,
at the earliest in the clock after the grant. A store also gets a response.
``err`` marks an error response and is only meaningful with ``rvalid``. On
the data ports ``addr`` is a byte address and the block and the system use
bits 31:2 only, with ``be`` selecting the bytes. The block is the
subordinate of the core ports and the manager of the system ports.

The system must grant and answer with ``gnt`` and ``rvalid`` as stated and
answer every request within ``L`` clocks of its grant, a bound the
integrator states. The system ports must be reset together with the block,
because a response to a request from before ``rst_ni`` would otherwise be
taken as the answer to a later request. The block has at most 2 requests
outstanding on the instruction port, and at most 2 of core A's loads on the
data port. A checkpoint drain has at most 8 writes outstanding on the data
port. The system request outputs come from flops.

Replay rule
~~~~~~~~~~~

Every output to core B is the same output to core A delayed by exactly
``Stagger`` clocks: ``core_*_o[1]`` in clock ``t + Stagger`` equals
``core_*_o[0]`` in clock ``t``. This holds for grants, responses,
interrupts, halt requests, state port traffic and core resets, in every
phase of the block. The one exception is ``rst_ni``: while it is low both
cores are held in reset at once, with every other input low, and the rule
holds again from the clock in which ``rst_ni`` rises, with core B's inputs
those of a core in reset for the first ``Stagger`` clocks. Every output of
core A is compared with the same output of core B ``Stagger`` clocks later.

The core contract
-----------------

A core must meet these rules to be used with the block:

- A request stays unchanged until its grant. Responses come in request
  order. At most 2 requests are outstanding on each port.
- Identical cores given identical inputs clock by clock drive identical
  outputs clock by clock. Every flop that reaches an output is reset.
- While ``core_halt_req_o`` is high, the core completes what has been
  granted, may issue at most 2 more stores, and raises ``core_halted_i``
  within ``H`` clocks, a bound that the core states. A request still
  waiting for its grant while the halt request is high must be withdrawn,
  and its instruction is executed again after the core resumes. This is the
  one case in which a request may be withdrawn.
- While halted, the core issues no request, and its state port reads and
  writes ``StateWords`` words of architectural state, program counter
  included. A read returns the word in the clock after the address. A write
  takes effect in the clock it is presented. Releasing the halt request
  resumes at that state.
- A core that leaves reset with its halt request high halts before its
  first fetch.
- ``core_alert_i`` is the core's own error detection and may be tied low.

Compared outputs
~~~~~~~~~~~~~~~~

The comparator sees 137 bits of each core, in four groups. Bit indices are
those of the self-test and of ``LAST_MISMATCH``.

========= ========== ===========================================
Group     Bits       Outputs, lowest bit first
========= ========== ===========================================
0 fetch   0 to 32    ``instr_addr[31:0]``, ``instr_req``
1 data    33 to 102  ``data_addr[31:0]``, ``data_wdata[31:0]``,
                     ``data_be[3:0]``, ``data_we``, ``data_req``
2 state   103 to 134 ``state_rdata[31:0]``
3 control 135, 136   ``halted``, ``alert``
========= ========== ===========================================

Every bit is compared in every clock in which the comparison is enabled,
whatever the valid bits show. The comparison is enabled in every phase
except ``RB_QUIESCE`` and ``STOPPING``, with the delay that the rollback
section gives. In the disabled and fatal phases both cores are held in
reset and compare equal, so the comparator and its self-test can be
checked before ``ENABLE`` is set. A difference is reported 2 clocks after
core B drives it. The first differing bit is the lowest differing index.

Normal operation
----------------

After ``rst_ni`` both cores are held in reset with their halt requests low
and the system ports are idle. When the host sets ``ENABLE``, core A leaves
reset in the third clock after the clock in which the ``CONTROL`` write is
taken, and core B ``Stagger`` clocks later, both from their own reset
vector.

Fetches
~~~~~~~

Core A's fetch is granted when the block's register slice can take it. The
slice presents it on the system instruction port in the next clock, and can
take a new request in every clock in which the system grants. The system's
response is passed to core A in the same clock. A fetch adds one clock to
the system's latency and the port takes one request per clock. A fetch from
a device region is never issued: it is answered with ``err`` high and
``rdata`` 0, in order with the other fetches, at the earliest in the clock
after its grant. A fetch never sees a buffered store. Code written by the
cores can be fetched after the checkpoint that drains it.

Device regions
~~~~~~~~~~~~~~

Four regions mark addresses with side effects. An address ``a`` is in
region ``i`` when ``DEV_MASK[i]`` is not 0 and ``(a & DEV_MASK[i]) ==
(DEV_BASE[i] & DEV_MASK[i])``, with bits 1:0 of ``a`` taken as 0. An
address in any region is a device address. Software must not change a region while ``ENABLE`` is set.

Loads
~~~~~

Core A's normal load is granted when the slice can take it and goes to the
system data port in the next clock. The response is passed to core A one
clock after the system's, with every byte that a buffered store holds for
that word taken from the youngest such store in place of the system's byte.
A load sees every store granted before it and none granted after it. A load
adds two clocks to the system's latency and the port takes one request per
clock. An error response is passed on with ``rdata`` as the system gave it.

A device load is never issued before the comparator has checked it. With the
store buffer empty, the block holds the load ungranted until the comparator
has reported core B's copy of the request equal, for a clock at or after the
one in which core A first presented it, and core A's request has stayed
unchanged in every clock since it was first presented. It is then granted, issued, and a checkpoint is asked for. The
earliest grant is ``Stagger + 2`` clocks after core A first presents the
load. The whole request (``we``, ``be``, word address and ``wdata``) is
compared, and a comparator report ends the hold, so a load still presented
after it starts a new hold. A device load makes no forwarding look-up. With stores buffered, the block leaves the load ungranted and asks for
a checkpoint. Core A withdraws the load at the halt request, the checkpoint
drains the buffer, and the core presents the load again after it resumes. A
device load is therefore never issued ahead of an earlier store. While the
halt request is high a device load is never granted.

Stores
~~~~~~

A store, to memory or to a device, is granted in the clock it is presented
while the store buffer has fewer than 32 entries, and is answered by the
block with ``rvalid`` high and ``err`` low, in order behind any earlier
request of the port, at the earliest in the clock after its grant. A normal
store to the word of the youngest entry merges its enabled bytes into that
entry when that entry holds no device store and no load has been granted
since the entry was written. Every other store takes a new entry. A device
store always takes an entry of its own and asks for a checkpoint. Nothing
that core A stores reaches the system before a checkpoint commits. When the
buffer is full a store waits ungranted, and the core withdraws it at the
halt request.

The buffer asks for a checkpoint when it holds 27 or more entries. The
mark leaves room for the stores that the block and the core can still issue
before the halt takes effect, so a store finds the buffer full only after
the halt request is high.

Checkpoints
-----------

A checkpoint is asked for by the interval timer, by the store buffer at its
mark, by a device store or device load, and by the host (``COMMAND``). The
interval timer asks ``CKPT_INTERVAL`` clocks after the ``CKPT_COMMIT``
clock, the ``RB_RELEASE`` clock or the first run clock after ``ENABLE`` is
set. Checkpoint requests are taken only in the run phase. A request that
arrives during a checkpoint or rollback is kept, except that a rollback
clears the requests of the buffer and of device accesses, which a resumed
core raises again. A device store granted during ``CKPT_HALT`` is drained by
that checkpoint and asks for none after it.

The sequence is:

1. ``CKPT_HALT``: the halt request of core A rises (core B's follows through
   the replay). Requests are served as in the run phase, except device
   loads. The phase ends when core A shows ``core_halted_i[0]``.
2. ``CKPT_READ``: the ``StateWords`` words are read from core A's state port,
   one address a clock from word 0, into the free checkpoint slot, each
   with a SECDED code. Core B's reads follow ``Stagger`` clocks later and
   pass the comparator.
3. ``CKPT_COMPARE``: the block waits until the comparator has checked core
   B's last read word, ``Stagger + 3`` clocks.
4. ``CKPT_PARITY``: the parity of every buffered entry is checked in one
   clock.
5. ``CKPT_DRAIN``: the buffer is written to the system data port in program
   order, one write a clock while the system grants and fewer than 8 writes
   are outstanding, and the block waits
   for every response. With an empty buffer the phase lasts at most two
   clocks.
6. ``CKPT_COMMIT``: the new slot becomes the committed one, ``COMMIT_SEQ``
   increments, and the halt request is released.

A mismatch, an alert or a halt timeout from the start of step 1 to the end
of step 4, or a parity error in step 4, abandons the checkpoint: nothing is
drained, the committed slot is kept, and the block rolls back. From step 5
on the checkpoint commits: a mismatch or alert then is kept and rolls back
to the new checkpoint after the commit.

A drained store answered with ``err`` is lost. It is counted, logged with
its address and raised as an interrupt cause, and the checkpoint still
commits, in a later clock than the ``DRAIN_ERROR`` entry. The commit, the
new ``COMMIT_SEQ`` and the halt release take effect in the ``CKPT_COMMIT``
clock.

A checkpoint takes at most ``StateWords + Stagger + n + L + 16`` clocks from
the first clock with ``core_halted_i[0]`` high to the first clock with
``core_halt_req_o[0]`` low, where ``n`` stores are drained into a system
port that grants in every clock and has an ``L`` of 8 or less.

Rollback
--------

A rollback is caused by a mismatch reported by the comparator, an alert from
either core, a halt timeout, a parity error at a checkpoint, and a self-test
in mismatch mode. The sequence is:

1. ``RB_QUIESCE``: core A gets no new grant. Outstanding system transactions
   finish and their responses are not passed to core A. A drain in progress
   finishes and commits first. The store buffer is then emptied.
2. ``RB_RESET``: both cores are held in reset for ``RESET_HOLD`` clocks with
   their halt requests high, then released (core B ``Stagger`` clocks
   later).
3. ``RB_HALT``: the block waits for ``core_halted_i[0]``.
4. ``RB_RESTORE``: the committed slot, corrected by SECDED, is written through
   core A's state port, one word a clock from word 0 (core B's writes
   follow).
5. ``RB_RELEASE``: the halt request is released and the cores resume.

Before the first checkpoint there is no committed slot. Step 4 is then
skipped and the cores restart from their reset vector, which is consistent
because memory is unchanged since ``ENABLE``.

One fault causes one rollback. From the start of step 1 until the clock
``Stagger + 2`` clocks after core A enters reset, that clock excluded,
comparator reports, alerts and halt timeouts are ignored, because the
reports still in the comparator then come from the run before the reset. A
report or alert after that is kept, and the first one kept gives the cause
of the next rollback. The comparison is disabled from the start of step 1
and enabled again from the first clock of core A's reset. The halt requests
stay high through step 1. The enable follows core A's outputs through the
comparator's delay, so it opens on core B's timeline, when core B is also in
reset.

A rollback takes at most ``RESET_HOLD + StateWords + Stagger + n + H + 2L +
32`` clocks from the clock in which core B drives the differing value to the
first clock with ``core_halt_req_o[0]`` low, where ``n`` is the drain in
progress, if any, and ``L`` is 8 or less.

A halt timeout in step 3 starts the rollback again from step 1 and counts as
a new rollback.

Rollback limit and the fatal state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block counts rollbacks since the last commit or ``ENABLE``. A rollback
whose count exceeds ``MAX_ROLLBACKS + 1`` enters the fatal state instead of
step 2, with cause ``ROLLBACK_LIMIT``. With ``MAX_ROLLBACKS`` at 0, the
first rollback after a commit runs and the second enters the fatal state.
An uncorrectable word in the committed slot found in step 4 is not written,
and the block enters the fatal state with cause ``SLOT_ERROR`` two clocks
after reading it. In the fatal state both cores are
held in reset with their halt requests low, the buffer is empty,
``fatal_o`` is high, ``ENABLE`` reads 0 and the cause is logged.
``fatal_o`` stays high until ``rst_ni`` or the next accepted ``ENABLE``.

Device accesses and rollbacks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A device store reaches the device exactly once, in program order, and only
after it has been checked. A device load is repeated if a rollback starts
between its issue and the commit of the checkpoint that it asked for. This
is the one case of a repeated device access, and the rollback's log entry
has its ``device_repeat`` bit set.

Halt timeout
~~~~~~~~~~~~

When core A has not shown ``core_halted_i[0]`` in the ``HALT_TIMEOUT``
clocks from the first clock of ``CKPT_HALT`` or ``RB_HALT``, the core is
taken as faulty and the rollback starts in the next clock with cause
``HALT_TIMEOUT``.

Enable and disable
------------------

Clearing ``ENABLE`` runs step 1 of a rollback (phase ``STOPPING``), then
holds both cores in reset through the replay with their halt requests low
and empties the buffer, and the block is disabled. From the third clock
after the clock in which the clearing write is taken, core A gets no grant
and its buffered stores are dropped. A clear during a drain lets the
checkpoint commit first. A clear wins over a fault in the same
clock and drops a kept fault. A clear in the fatal state changes nothing.

Setting ``ENABLE`` is accepted only in the disabled or fatal phase with
both system ports quiet (no request presented and no response outstanding).
It then marks both slots empty, sets ``COMMIT_SEQ`` to 0, clears the
rollback count and ``fatal_o``, and releases the cores from reset. A write
that sets ``ENABLE`` at any other time is refused: it gets SLVERR and
changes nothing. A write of 1 while ``ENABLE`` is already set changes
nothing and gets OKAY.

Self-test
---------

The self-test inverts one chosen bit of core B's compared outputs for one
clock, at the comparator's input. Writing ``SELFTEST`` with ``go`` set
injects the inversion in the first clock in which the comparison is enabled
(at most the next 256 clocks; otherwise the self-test ends as failed). The
comparator must report a mismatch whose differing bits are exactly the
injected bit. In report mode (``real`` clear) that report is logged as a
self-test that passed, counted, and causes no rollback. In mismatch mode
(``real`` set) it is handled as a real mismatch with cause ``SELFTEST``,
which runs the whole rollback. While the block is disabled, a self-test in
mismatch mode is logged as passed, runs no rollback and counts in no
counter. A self-test whose report does not come 2 clocks after the
injection, or differs in other bits, is logged as failed,
and other differing bits are handled as a real mismatch, reported with
their own lowest bit. A real difference in the injected bit itself cancels
the inversion and is also a real mismatch, and ``SELFTEST_STATUS`` then
reads done, not passed, with nothing seen. A bit index of 137 or more
inverts nothing, so that self-test fails. ``SELFTEST_STATUS`` gives the
group and lowest bit of what was seen, the injected bit included, and 0
when nothing was seen. The self-test is busy from the second clock after the
clock in which the AXI write is taken to the clock in which it ends, and a
write of ``SELFTEST`` with ``go`` set that is applied while it is busy is
ignored. With the comparison enabled throughout, the self-test ends, and its
``SELFTEST`` entry has the time of, the fifth clock after the clock in which
the AXI write is taken.

Registers
---------

The AXI4-Lite slave has the bus controller's signals, widths and response
codes. When a write and a read are presented in one cycle, the write is
served first. A write is applied in the clock after the clock in which it
is taken. Registers are at byte addresses 0x000 to 0x2FF. An offset that holds
no register in the table below, any address from 0x300 up, a write to the
log or slot windows, and a refused ``ENABLE`` write get SLVERR. Writes to
read-only registers are ignored with OKAY, and a read of ``COMMAND``
returns 0 with OKAY. Registers are written whole: ``wstrb`` and address
bits 1:0 are ignored. The slave
accepts nothing while ``rst_ni`` is low or in the clock after it rises.

============ ===================== ====== =========== =============================================
Offset       Name                  Access Reset       Fields
============ ===================== ====== =========== =============================================
0x000        ``ID``                RO     0x45504C53
0x004        ``VERSION``           RO     0x00000100  15:8 major (1), 7:0 minor (0)
0x008        ``CONTROL``           RW     0           0 ``ENABLE``
0x00C        ``COMMAND``           WO     \-          0 checkpoint request, 1 clear counters and
                                                      ``LOG_OVERFLOW``
0x010        ``STATUS``            RO     0x00000040  3:0 phase, 4 fatal, 5 slot committed,
                                                      6 system ports quiet, 7 self-test busy,
                                                      13:8 buffered entries, 19:16 fatal cause
0x014        ``CKPT_INTERVAL``     RW     4096        23:0 clocks, 0 off, 1 to 255 stored as 256
0x018        ``MAX_ROLLBACKS``     RW     3           7:0
0x01C        ``RESET_HOLD``        RW     4           7:0 clocks, 0 stored as 1
0x020        ``HALT_TIMEOUT``      RW     1024        15:0 clocks, values below 16 stored as 16
0x024        ``SELFTEST``          RW     0           7:0 bit index, 8 ``real``, 31 ``go`` (reads 1
                                                      while the self-test runs)
0x028        ``SELFTEST_STATUS``   RO     0           0 done, 1 passed, 2 reported, 9:8 group seen,
                                                      23:16 first bit seen
0x02C        ``IRQ_STATUS``        W1C    0           sticky causes, table below
0x030        ``IRQ_MASK``          RW     0           same bits
0x034        ``LAST_MISMATCH``     RO     0           7:0 first bit, 9:8 group, 31 valid
0x038        ``COMMIT_SEQ``        RO     0           sequence number of the committed slot,
                                                      0 none
0x03C        ``LOG_WR_INDEX``      RO     0           4:0 entries written, modulo 32
0x040        ``LOG_RD_INDEX``      RW     0           4:0 entries consumed, modulo 32
0x044        ``LOG_OVERFLOW``      RO     0           15:0 dropped entries, saturating
0x080 + 8i   ``DEV_BASE[i]``       RW     0           region base, i from 0 to 3
0x084 + 8i   ``DEV_MASK[i]``       RW     0           region mask, 0 disables the region
0x0C0 + 4k   counter ``k``         RO     0           32-bit saturating, table below
0x100 + 16e  log entry ``e``       RO     \-          16 entries of 4 words, table below
0x200 + 4w   slot word ``w``       RO     \-          word ``w`` of the committed slot, corrected,
                                                      0 for ``w >= StateWords`` or without a slot
============ ===================== ====== =========== =============================================

Register values out of range are stored as the table states and read back
as stored. ``CKPT_INTERVAL``, ``MAX_ROLLBACKS``, ``RESET_HOLD`` and
``HALT_TIMEOUT`` take effect at their next use. A checkpoint request
(``COMMAND`` bit 0) stays pending until a checkpoint starts, through a
disable too. The counter clear and a counted event in the same clock leave
the counter at 0. The fatal cause in ``STATUS`` keeps its value until the
next accepted ``ENABLE`` or ``rst_ni``. ``LAST_MISMATCH`` is loaded by every
rollback with cause ``MISMATCH`` or ``SELFTEST`` and cleared only by
``rst_ni``. ``SELFTEST_STATUS`` is cleared when a self-test starts and
loaded when it ends.

Phases
~~~~~~

``STATUS`` bits 3:0 give the phase.

===== ===================== ==================================================
Value Phase                 Block
===== ===================== ==================================================
0     ``DISABLED``          cores in reset, ``ENABLE`` clear
1     ``RUN``               cores running
2     ``CKPT_HALT``         checkpoint step 1
3     ``CKPT_READ``         checkpoint step 2
4     ``CKPT_COMPARE``      checkpoint step 3
5     ``CKPT_PARITY``       checkpoint step 4
6     ``CKPT_DRAIN``        checkpoint step 5
7     ``CKPT_COMMIT``       checkpoint step 6, one clock
8     ``RB_QUIESCE``        rollback step 1
9     ``RB_RESET``          rollback step 2
10    ``RB_HALT``           rollback step 3
11    ``RB_RESTORE``        rollback step 4
12    ``RB_RELEASE``        rollback step 5, one clock
13    ``STOPPING``          ``ENABLE`` cleared, step 1 of a rollback
14    ``FATAL``             fatal state
===== ===================== ==================================================

Counters
~~~~~~~~

=== ======================= =====================================================
k   Counter                 Counts
=== ======================= =====================================================
0   ``CHECKPOINTS``         commits
1   ``ROLLBACKS``           rollbacks started, including those that end fatal
2   ``MISMATCH_FETCH``      rollbacks caused by a mismatch in group 0
3   ``MISMATCH_DATA``       the same, group 1
4   ``MISMATCH_STATE``      the same, group 2
5   ``MISMATCH_CONTROL``    the same, group 3
6   ``ALERTS``              rollbacks caused by an alert of either core
7   ``HALT_TIMEOUTS``       rollbacks caused by a halt timeout
8   ``SLOT_CORRECTED``      words corrected while restoring
9   ``SLOT_UNCORRECTABLE``  uncorrectable words found while restoring
10  ``PARITY_ERRORS``       checkpoints abandoned for buffer parity
11  ``DRAIN_ERRORS``        drained stores answered with ``err``
12  ``SELFTESTS``           self-tests that passed
=== ======================= =====================================================

A mismatch during a drain counts when its rollback starts, after the commit.
A self-test in mismatch mode with the block enabled counts in its group, and
``SELFTESTS`` counts only report-mode self-tests that passed.

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` bits are set by the event and cleared by writing 1.
``irq_o`` is high in the clock after ``IRQ_STATUS & IRQ_MASK`` becomes non
zero and low in the clock after it becomes zero.

=== ================ ========================================
Bit Cause            Set by
=== ================ ========================================
0   ``CHECKPOINT``   a commit
1   ``ROLLBACK``     a rollback start
2   ``FATAL``        entry to the fatal state
3   ``DRAIN_ERROR``  a drained store answered with ``err``
4   ``SLOT_FIXED``   a word corrected while restoring
5   ``LOG``          an entry written to the log
6   ``OVERFLOW``     an entry dropped
7   ``SELFTEST``     a self-test ended
=== ================ ========================================

Event log
~~~~~~~~~

The log is a ring of 16 entries in the block. The block writes an entry at
``LOG_WR_INDEX`` modulo 16 and then increments ``LOG_WR_INDEX``. The host
reads entries from ``LOG_RD_INDEX`` and writes ``LOG_RD_INDEX`` to consume
them. The ring is full when ``LOG_WR_INDEX - LOG_RD_INDEX`` modulo 32 is 16.
An event that finds the ring full is dropped and counted in
``LOG_OVERFLOW``. A ``LOG_RD_INDEX`` write is stored as written. One that
makes the difference 16 or more leaves the ring full, so every event is
dropped until software writes ``LOG_RD_INDEX`` again. Software must only
advance ``LOG_RD_INDEX`` over entries written.

====== ==================================================================
Word   Fields
====== ==================================================================
0      ``time_i[31:0]`` in the clock of the event
1      ``time_i[63:32]``
2      3:0 kind, 7:4 cause, 9:8 group, 17:10 first bit, 18
       ``device_repeat``, 19 ``abandoned``, 20 ``no_slot``, 21 ``passed``
3      kind's value: the new ``COMMIT_SEQ`` (checkpoint), the committed
       slot's sequence number (rollback), the byte address (drain error),
       the word index (slot fixed), the injected bit (self-test), 0 (fatal)
====== ==================================================================

====== ================= ======================================================
Kind   Name              Written
====== ================= ======================================================
1      ``CHECKPOINT``    at a commit
2      ``ROLLBACK``      at a rollback start, with its cause; ``abandoned`` when
                         it abandons a checkpoint, ``no_slot`` when there is no
                         committed slot
3      ``FATAL``         at entry to the fatal state, with its cause
4      ``DRAIN_ERROR``   for each drained store answered with ``err``
5      ``SELFTEST``      when a self-test ends, in either mode, ``passed`` set if it
                         passed, cause, group and first bit 0
6      ``SLOT_FIXED``    for each word corrected while restoring
====== ================= ======================================================

Causes: 1 ``MISMATCH``, 2 ``ALERT_A``, 3 ``ALERT_B``, 4 ``HALT_TIMEOUT``, 5
``PARITY``, 6 ``SELFTEST``, 7 ``ROLLBACK_LIMIT``, 8 ``SLOT_ERROR``. Group and
first bit are those of the mismatch for causes 1 and 6, and 0 otherwise.
When both cores alert in one clock, the cause is ``ALERT_A``. When a
mismatch and an alert arrive in one clock, the mismatch is the cause.

Timing reference points
-----------------------

Tests measure the block against these points. ``t`` is the clock in which
core B drives a value that differs from core A's of ``Stagger`` clocks
earlier.

=============================== =============================================
Figure                          Rule
=============================== =============================================
mismatch report                 the ``ROLLBACK`` entry has the time of clock
                                ``t + 3``, and the rollback starts in that
                                clock (``STATUS`` phase ``RB_QUIESCE``)
alert                           an alert in clock ``a`` starts the rollback in
                                clock ``a + 1``, with that time in its entry
added fetch latency             ``sys_instr_req_o`` rises in the clock after
                                the grant, and ``core_instr_rvalid_o[0]`` is
                                high in the clock of ``sys_instr_rvalid_i``
added load latency              ``sys_data_req_o`` rises in the clock after
                                the grant, and ``core_data_rvalid_o[0]`` is
                                high in the clock after ``sys_data_rvalid_i``
store response                  ``core_data_rvalid_o[0]`` in the clock after
                                the grant, when nothing is outstanding before it
checkpoint duration             first clock with ``core_halted_i[0]`` high to
                                first clock with ``core_halt_req_o[0]`` low
                                after it
rollback duration               ``t`` to the first clock with
                                ``core_halt_req_o[0]`` low after the rollback
halt time-out                   the ``ROLLBACK`` entry has the time of the first
                                clock with ``core_halt_req_o[0]`` high plus
                                ``HALT_TIMEOUT``
=============================== =============================================

Where requests meet
-------------------

======================================== ======================================================
Meeting                                  Outcome
======================================== ======================================================
a store and a load to one word           the load sees the store only if the store was granted
                                         first
two stores to one word, normal           merged into one entry unless a load was granted
                                         between them or the older is not the youngest entry
two device stores to one address         two entries, both reach the device in order
a device load with stores buffered       not granted; a checkpoint drains them first
a device load and a halt request         not granted; the core withdraws it
a device load and a mismatch             the mismatch wins: the load is not granted in or
                                         after the clock of the report
a store to a full buffer                 not granted; the halt request of the checkpoint that
                                         the mark asked for makes the core withdraw it
a checkpoint request and a rollback      the rollback runs, the host's request stays pending
a mismatch and a drain                   the drain commits, then the rollback returns to the
                                         new checkpoint
a mismatch and an alert in one clock     one rollback, cause ``MISMATCH``
a second fault during a rollback         ignored until core A's reset; a mismatch or alert
                                         after that is kept and starts a new rollback in the
                                         clock after the halt release
``ENABLE`` cleared in any phase          step 1 of a rollback, a drain in progress commits,
                                         then disabled
``ENABLE`` set with a port busy          SLVERR, no change
a self-test and a real mismatch          handled as a real mismatch
the counter clear and a counted event    the counter reads 0
an ``IRQ_STATUS`` clear and its cause    the cause wins and the bit stays set
``LOG_RD_INDEX`` write and an append     the append uses the old index for its full check
======================================== ======================================================

Reset
-----

``rst_ni`` resets the whole block, which has one clock domain. It must be
held low for at least two clock edges. From the clock in which it falls,
while it is low and until the internal reset ends two clocks after it rises,
both cores are held in reset with their halt requests low, the system
request outputs are low, the core grants are low and the AXI ready outputs
are low. Every register returns to its reset value, both slots are empty,
the log is empty and the block is disabled.
