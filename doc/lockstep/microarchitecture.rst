Lockstep comparator microarchitecture
=====================================

``ep_lockstep`` has one clock domain. ``rst_ni`` passes the common reset
synchronizer (``ep_rst_sync``) and every unit is reset by its output. The
types and constants are in ``ep_lockstep_pkg``, the register offsets in the
same package, and the host port reuses the common AXI4-Lite slave
(``ep_host_axi``) with its RAM window refused.

While ``rst_ni`` is low, the top forces both cores' inputs, the system
request outputs and the AXI ready outputs to their reset values from
``rst_ni`` itself, because the synchronized reset reaches the units two
clocks after ``rst_ni`` falls. Core B then enters reset in the same clock as
core A rather than ``Stagger`` clocks later, and the replay rule holds again
from the end of reset.

Dataflow
--------

The checkpoint controller, the fetch path, the data path and the top build
core A's input vector (``core_in_t``) in every clock. The input replay
delays that vector by ``Stagger`` flops to form core B's vector. Core A's
and core B's output vectors (``core_out_t``) go to the comparator, which
delays core A's by ``Stagger`` flops and compares. Only core A's requests
reach the fetch and data paths, and only they reach the system.

============== ========================= ============================================
Unit           Module                    Parts of core A's input vector it drives
============== ========================= ============================================
top            ``ep_lockstep``           ``irq`` (``irq_i`` registered once)
checkpoint     ``ep_lockstep_ckpt``      ``rst_n``, ``halt_req``, ``state_addr``,
                                         ``state_we``, ``state_wdata``
fetch path     ``ep_lockstep_fetch``     ``instr_gnt``, ``instr_rvalid``,
                                         ``instr_rdata``, ``instr_err``
data path      ``ep_lockstep_data``      ``data_gnt``, ``data_rvalid``,
                                         ``data_rdata``, ``data_err``
============== ========================= ============================================

Grants are combinational from core A's request and registered state. The
fetch response is combinational from ``sys_instr_rvalid_i``. Every other
field is registered.

Input replay
------------

``ep_lockstep_replay`` (``Stagger``) is a chain of ``Stagger`` registers of
``core_in_t`` reset to all zeros, which is a core in reset with every other
input low.

============ ===== ============= ==============================
Port         Dir   Type          Meaning
============ ===== ============= ==============================
``a_i``      in    ``core_in_t`` core A's vector
``b_o``      out   ``core_in_t`` core B's vector, ``Stagger`` later
============ ===== ============= ==============================

Comparator
----------

``ep_lockstep_compare`` (``Stagger``) delays core A's output vector and the
enable by ``Stagger`` flops, so that both line up with core B's output of the
same clock. Stage 1 registers the difference vector and the delayed enable.
Stage 2 registers the group flags and the lowest differing bit. A difference
that core B drives in clock ``t`` is on ``mismatch_o`` in clock ``t + 2``.
``checked_o`` is high in clock ``t + 2`` when core B's value of clock ``t``
was compared and equal in all 137 bits.

The self-test injector inverts bit ``selftest_bit_i`` of core B's vector at
the comparator's input in the first clock after ``selftest_go_i`` in which
the delayed enable is high, and gives up after 256 clocks. Two clocks later
it inspects the stage 2 result. A difference in exactly the injected bit
is a pass. In report mode it is withheld from ``mismatch_o``. In mismatch
mode it is passed on with ``selftest`` set.

Stage 2 takes the injected bit out of the difference again before it looks
for the first real differing bit, with a tree of two-way choices eight levels
deep. Any other differing bit is a real mismatch, and so is the injected bit
itself when core B's own value differs there and the inversion cancels it.
A real mismatch is reported with ``selftest`` clear and its lowest real bit.
A self-test passes only when the comparator saw exactly the injected bit and
no real difference. A ``selftest_bit_i`` of 137 or more inverts no bit, and
that self-test ends as failed with nothing reported.

The injector waits in the 256 clocks after ``selftest_go_i``. When none of
them has the delayed enable, ``selftest_done_o`` is high in the next clock
with ``selftest_passed_o`` and ``selftest_reported_o`` low. Otherwise
``selftest_done_o`` is high two clocks after the injection, in the clock in
which a mismatch mode report is on ``mismatch_o``. ``selftest_group_o`` and
``selftest_seen_o`` give the lowest bit that the comparator saw in the
injected clock, the injected bit included, and are 0 when it saw none.
``selftest_busy_o`` is high from the clock after an accepted
``selftest_go_i`` through the clock of ``selftest_done_o``, and a
``selftest_go_i`` while it is high is ignored. ``checked_o`` is low in the
clock that reports on an injection.

======================= === ============== =====================================
Port                    Dir Type           Meaning
======================= === ============== =====================================
``a_out_i``             in  ``core_out_t`` core A's outputs
``b_out_i``             in  ``core_out_t`` core B's outputs
``enable_i``            in  logic          comparison enable, core A timeline
``selftest_go_i``       in  logic          one-clock start
``selftest_bit_i``      in  8 bits         bit to invert
``selftest_real_i``     in  logic          mismatch mode
``selftest_busy_o``     out logic
``selftest_done_o``     out logic          one clock, with the result
``selftest_passed_o``   out logic
``selftest_reported_o`` out logic          a difference was seen
``selftest_group_o``    out ``group_e``    group of the difference seen
``selftest_seen_o``     out 8 bits         lowest bit seen
``mismatch_o``          out ``mismatch_t`` report, one clock per differing clock
``checked_o``           out logic          equal verdict, see above
======================= === ============== =====================================

Fetch path
----------

``ep_lockstep_fetch`` has a one-entry register slice toward the system
instruction port and an in-order queue of two outstanding entries, each a
system fetch or a refused device fetch. The slice takes a request when it
is empty or the system grants in the same clock, so the port takes one
request per clock. A response is given to core A only from the head of the
queue: the system's response combinationally, or a refused fetch's error
from a flop.

A fetch is granted when ``grant_enable_i`` is high, fewer than 2 fetches are
outstanding and, unless it is refused, the slice can take it. The grant
therefore follows ``sys_gnt_i`` combinationally. A fetch is outstanding from
its grant to its response, so a response frees its place in the next clock.
A refused fetch is answered when it reaches the head of the queue, at the
earliest in the clock after its grant. While ``drop_i`` is high, responses
leave the queue without ``core_rvalid_o``. ``core_rdata_o`` and
``core_err_o`` are 0 whenever ``core_rvalid_o`` is low, so core B never sees
a value of the system bus outside a response.

=================== ===== ======================= =====================================
Port                Dir   Type                    Meaning
=================== ===== ======================= =====================================
``core_*``          \-                            core A's fetch port
``sys_*``           \-                            system instruction port
``regions_i``       in    ``region_t [4]``        device regions
``grant_enable_i``  in    logic                   new grants allowed
``drop_i``          in    logic                   responses not passed to core A
``quiet_o``         out   logic                   slice empty, nothing outstanding
=================== ===== ======================= =====================================

Data path
---------

``ep_lockstep_data`` decodes the region of core A's request, grants loads
into a one-entry slice toward the system data port, grants stores into the
store buffer, holds device loads for their verdict and keeps an in-order
queue of two outstanding entries (system load, local store response). A
normal load's grant is also a forwarding look-up in the store buffer. The
load's response merges the forwarded bytes over ``sys_data_rdata_i`` and is
registered, so core A sees it in the clock after the system's.

The device load hold records the clock in which a device load is first
presented and compares core A's request with the recorded one in every
clock. The load is granted in the first clock, ``Stagger + 2`` or more clocks
after the first, with ``checked_i`` high, no ``mismatch_i``, the request
unchanged, the halt request low, the store buffer empty and grants enabled.
With stores buffered, ``device_ckpt_req_o`` asks for a checkpoint and the
load stays ungranted.

A request of core A is granted only while ``grant_enable_i`` is high,
``drain_i`` is low and the response queue has a free place or answers its
oldest entry in the same clock. A store is then granted while ``full_i`` is
low, and a load while the slice is empty or the system grants in the same
clock. A store granted with nothing pending is answered in the next clock
without entering the queue. Otherwise the queue answers its oldest entry,
a store at once and a load in the clock of ``sys_rvalid_i``. An error
response of the system is passed with ``sys_rdata_i`` unmerged. Only a normal
load makes a look-up, because a device load is granted with the buffer
empty, and its response pops the forwarding queue.

The region decode takes the word address (bits 1:0 as 0), as the store
buffer and the system do. The hold compares the whole request (``we``,
``be``, word address and ``wdata``) with the recorded one. A report on
``mismatch_i`` ends the hold, so a load that is still presented afterwards
starts a new one in the next clock. ``device_ckpt_req_o`` and
``device_load_o`` are decoded in the clock of the request and the grant.

While ``drop_i`` is high, answered entries leave the queue and pop the
forwarding queue without ``core_rvalid_o``. A response registered in the
clock before ``drop_i`` rises still reaches core A, because its transaction
finished before the rollback started. ``core_rdata_o`` and ``core_err_o``
are 0 whenever ``core_rvalid_o`` is low, and a store's response has
``rdata`` 0. ``quiet_o`` is high when the slice is empty, no system request
is outstanding and no response of core A is pending.

In ``drain_i`` the slice takes the store buffer's drain writes instead of
core A's requests, and system responses go to the store buffer. The system
port sees a write only in ``drain_i``. Up to 8 drain writes can then be in
flight, as the store buffer allows, and the count of system transactions
behind ``quiet_o`` is sized for them.

The core and system ports carry the block's names without the core index
(``core_req_i``, ``core_we_i``, ``core_be_i``, ``core_addr_i``,
``core_wdata_i``, ``core_gnt_o``, ``core_rvalid_o``, ``core_rdata_o``,
``core_err_o``, and ``sys_req_o``, ``sys_we_o``, ``sys_be_o``,
``sys_addr_o``, ``sys_wdata_o``, ``sys_gnt_i``, ``sys_rvalid_i``,
``sys_rdata_i``, ``sys_err_i``).

======================= ===== ===================== =======================================
Port                    Dir   Type                  Meaning
======================= ===== ===================== =======================================
``core_*``              \-                          core A's data port
``sys_*``               \-                          system data port
``regions_i``           in    ``region_t [4]``      device regions
``grant_enable_i``      in    logic                 new grants allowed
``drop_i``              in    logic                 responses not passed to core A
``halt_req_i``          in    logic                 core A's halt request
``checked_i``           in    logic                 comparator verdict
``mismatch_i``          in    ``mismatch_t``        comparator report
``quiet_o``             out   logic                 slice empty, nothing outstanding
``device_ckpt_req_o``   out   logic                 level: a device load waits behind stores
``device_load_o``       out   logic                 one clock: a device load granted
``push_o``              out   logic                 a store granted
``push_entry_o``        out   ``store_entry_t``     its word address, bytes, data, device
                                                    flag (parity left to the buffer)
``full_i``              in    logic                 buffer full, registered
``empty_i``             in    logic                 buffer empty, registered
``lookup_o``            out   logic                 a normal load granted
``lookup_addr_o``       out   ``word_addr_t``       its word address
``forward_pop_o``       out   logic                 the oldest look-up's response merged
``forward_mask_i``      in    4 bits                bytes held for the oldest look-up
``forward_data_i``      in    ``data_t``            those bytes
``drain_i``             in    logic                 drain phase
``drain_req_i``         in    logic                 drain write presented
``drain_entry_i``       in    ``store_entry_t``     the write
``drain_gnt_o``         out   logic                 taken into the slice
``drain_rvalid_o``      out   logic                 drain write answered
``drain_err_o``         out   logic                 with an error
======================= ===== ===================== =======================================

Store buffer
------------

``ep_lockstep_store`` holds 32 entries in flops (``entry_q``), filled from
entry 0 in program order and always emptied whole, so the entry index is
the age. A push merges into the youngest entry when it is open (written
since the last look-up), holds no device store, has the same word address
and the push is not a device store. Otherwise it takes entry ``count_q``.
Parity is even over each entry and is written with it.

A look-up registers the word address in the grant clock. In the next clock
every valid entry is compared and the match vector is registered in a
queue of two. In the clock after that, ``forward_mask_o`` and
``forward_data_o`` give, for the oldest queued look-up, each byte from the
youngest matching entry that enables it. Entries a look-up saw never
change while it is queued, because the youngest is closed by the look-up and
entries leave only in a drain or a flush, when no load is outstanding.

``parity_error_o`` is a register updated in every clock with the OR of the
parity checks of all valid entries. ``highwater_o`` is a register that is
high while ``count_q`` is ``StoreHighWater`` or more. ``device_o`` is high
while any valid entry is a device store.

A merge updates the parity bit by the bits that change rather than
recomputing it, so a flipped bit already in the entry stays detectable.
``full_o``, ``empty_o`` and ``highwater_o`` are registered from the next
count, so each equals its condition on ``count_q`` in the same clock
(``highwater_o`` at 27 entries and more).

The drain presents entries 0 to ``count_q - 1`` in order, keeps the word
addresses of its outstanding writes in a FIFO of ``DrainOutstanding`` (8)
places for the error report, and ends with ``drain_done_o`` in the clock
after the last response, when the buffer is emptied. A write is outstanding
from its ``drain_gnt_i`` to its ``drain_rvalid_i``, including the clock it
waits in the data path's slice. A write may be presented while 8 are
outstanding if one is answered in the same clock. The drain therefore keeps
one write a clock going into a system that answers within 7 clocks of its
grant. With a latency of 8 clocks one clock is left idle after every 8
writes, which adds 3 clocks to a drain of 32 entries. ``drain_error_o`` with
``drain_error_addr_o`` follows each errored response by one clock, so the
last write's error comes with ``drain_done_o``. A ``drain_start_i`` with the
buffer empty gives ``drain_done_o`` in the next clock. ``flush_i`` empties
the buffer and stops a drain at once, and leaves the forwarding queue to
the loads still outstanding.

====================== === ================= =========================================
Port                   Dir Type              Meaning
====================== === ================= =========================================
``push_i``             in  logic             from the data path
``push_entry_i``       in  ``store_entry_t``
``lookup_i``           in  logic
``lookup_addr_i``      in  ``word_addr_t``
``forward_pop_i``      in  logic
``forward_mask_o``     out 4 bits
``forward_data_o``     out ``data_t``
``full_o``             out logic             registered
``empty_o``            out logic             registered
``count_o``            out 6 bits            registered
``highwater_o``        out logic             registered
``device_o``           out logic             a device store is buffered
``parity_error_o``     out logic             registered
``drain_start_i``      in  logic             one clock, from the checkpoint controller
``drain_req_o``        out logic             to the data path
``drain_entry_o``      out ``store_entry_t``
``drain_gnt_i``        in  logic
``drain_rvalid_i``     in  logic
``drain_err_i``        in  logic
``drain_done_o``       out logic             one clock, buffer now empty
``drain_error_o``      out logic             one clock per errored write
``drain_error_addr_o`` out ``addr_t``        its byte address
``flush_i``            in  logic             empty the buffer
====================== === ================= =========================================

Checkpoint controller
---------------------

``ep_lockstep_ckpt`` (``Stagger``, ``StateWords``) runs the phase register
of the interface specification. Its outputs to core A (``rst_n``,
``halt_req``, ``state_*``) are registered. It decodes ``grant_enable_o``
(run and checkpoint phases), ``drop_o`` (rollback and stopping phases),
``drain_o`` (drain phase) and ``compare_enable_o`` (every phase except
``RB_QUIESCE`` and ``STOPPING``) from the phase register. A mismatch on
``mismatch_i`` in clock ``t + 2`` moves the phase in clock ``t + 3`` and
the event is on ``event_o`` in that clock. It emits at most one event a
clock.

The two slots are ``ep_lockstep_slots``: ``StateWords`` words of
``slot_code_t`` (data and a SECDED (39,32) check) for each slot in flops
(``code_q[slot][word]``), the committed index (``committed_q``) and a valid
flag, with one write port (encoder), one read port for the restore and one
for the host window (each a decoder that corrects one bit and flags two).

======================= ===== ===================== ==========================================
Port                    Dir   Type                  Meaning
======================= ===== ===================== ==========================================
``enable_i``            in    logic                 ``CONTROL.ENABLE``
``start_i``             in    logic                 one clock: an accepted ``ENABLE`` set
``interval_i``          in    24 bits               stored ``CKPT_INTERVAL``
``max_rollbacks_i``     in    8 bits
``reset_hold_i``        in    8 bits                stored, 1 or more
``halt_timeout_i``      in    16 bits               stored, 16 or more
``host_ckpt_req_i``     in    logic                 pending host request, level
``host_ckpt_taken_o``   out   logic                 one clock: a checkpoint started
``core_rst_n_o``        out   logic                 core A
``halt_req_o``          out   logic                 core A
``state_addr_o``        out   ``state_addr_t``      core A
``state_we_o``          out   logic                 core A
``state_wdata_o``       out   ``data_t``            core A
``halted_i``            in    logic                 ``core_halted_i[0]``
``state_rdata_i``       in    ``data_t``            ``core_state_rdata_i[0]``
``alert_i``             in    2 bits                ``core_alert_i``
``mismatch_i``          in    ``mismatch_t``
``compare_enable_o``    out   logic
``grant_enable_o``      out   logic
``drop_o``              out   logic
``drain_o``             out   logic
``quiet_i``             in    logic                 both system ports quiet
``device_ckpt_req_i``   in    logic                 data path
``device_load_i``       in    logic                 data path
``highwater_i``         in    logic                 store buffer
``device_store_i``      in    logic                 store buffer
``parity_error_i``      in    logic                 store buffer
``drain_start_o``       out   logic
``drain_done_i``        in    logic
``drain_error_i``       in    logic
``drain_error_addr_i``  in    ``addr_t``
``flush_o``             out   logic
``phase_o``             out   ``phase_e``
``fatal_o``             out   logic                 registered, to the port
``fatal_cause_o``       out   ``cause_e``
``slot_valid_o``        out   logic                 a committed slot exists
``commit_seq_o``        out   32 bits
``window_index_i``      in    ``state_addr_t``      host read window
``window_data_o``       out   ``data_t``            corrected word, registered
``event_valid_o``       out   logic
``event_o``             out   ``event_t``
======================= ===== ===================== ==========================================

Core A's reset, halt request and state port outputs and ``flush_o`` are
flops loaded from the next phase, so core A sees a phase's reset and halt
request in the first clock of that phase. ``flush_o`` is high in
``DISABLED``, ``RB_RESET`` and ``FATAL``.

================ ========== ============ ===================================================
Phase            Core reset Halt request Length in clocks
================ ========== ============ ===================================================
``DISABLED``     asserted   low          until ``start_i``
``RUN``          released   low          until a trigger, a fault or a stop
``CKPT_HALT``    released   high         until ``halted_i``, at most ``HALT_TIMEOUT``
``CKPT_READ``    released   high         ``StateWords``
``CKPT_COMPARE`` released   high         ``Stagger + 3``
``CKPT_PARITY``  released   high         1
``CKPT_DRAIN``   released   high         through the clock of ``drain_done_i``
``CKPT_COMMIT``  released   low          1
``RB_QUIESCE``   released   high         until ``quiet_i``
``RB_RESET``     asserted   high         ``RESET_HOLD``
``RB_HALT``      released   high         until ``halted_i``, at most ``HALT_TIMEOUT``
``RB_RESTORE``   released   high         ``StateWords + 1``
``RB_RELEASE``   released   low          1
``STOPPING``     unchanged  high         until ``quiet_i``
``FATAL``        asserted   low          until ``start_i``
================ ========== ============ ===================================================

A checkpoint starts in the clock after ``RUN`` sees a trigger: the interval
request, ``host_ckpt_req_i``, ``device_load_i``, ``highwater_i``,
``device_store_i`` or ``device_ckpt_req_i``. ``host_ckpt_taken_o`` is high
in the first ``CKPT_HALT`` clock whatever the trigger. In clock ``k`` of
``CKPT_READ`` the state address is word ``k``, and the word is written into
the free slot in the next clock. ``CKPT_COMPARE`` ends with the clock in
which the comparator reports on core B's last word, ``Stagger + 2`` clocks
after core A's last read data. ``drain_start_o`` is high in the first
``CKPT_DRAIN`` clock. An empty buffer still spends two clocks in
``CKPT_DRAIN``, for the store's start and done. When the last drained write
is answered with ``err``, ``drain_done_i`` comes with ``drain_error_i`` and
the commit waits one more clock, so that the ``DRAIN_ERROR`` and
``CHECKPOINT`` events take separate clocks. The committed slot, the new
``commit_seq_o`` and the halt release all take effect in the
``CKPT_COMMIT`` clock.

Reports on ``mismatch_i`` and alerts are acted on in ``RUN`` and in
``CKPT_HALT`` to ``CKPT_PARITY``, and the rollback starts in the next clock.
In ``CKPT_DRAIN``, ``CKPT_COMMIT`` and ``RB_RESET`` to ``RB_RELEASE`` the
first one is kept with its cause, group and bit, and starts a rollback in
the clock after ``CKPT_COMMIT`` or ``RB_RELEASE``. A fault in those two
clocks does the same. Reports and alerts are ignored in the other phases,
and also for ``Stagger + 2`` clocks from the first clock of core A's reset,
because until then they still come from core B's run before the reset. A
halt timeout in ``RB_HALT`` starts a new rollback at once, with the kept
cause if there is one. The halt timeout counts from the first clock of
``CKPT_HALT`` or ``RB_HALT``. When ``halted_i`` is low in all of the first
``HALT_TIMEOUT`` clocks of the phase, the rollback starts in the next clock.

A drain never runs in ``RB_QUIESCE`` or ``STOPPING``, because a fault or an
``ENABLE`` clear in ``CKPT_DRAIN`` waits for the commit. ``ENABLE``
cleared in any other phase, except ``DISABLED`` and ``FATAL``, moves to
``STOPPING`` in the next clock. It takes precedence over a fault in the
same clock and drops a kept fault. ``STOPPING`` keeps core A's reset as it
was, so that a stop in ``RB_RESET`` does not release the core for the
stopping clocks. ``start_i`` is taken only in ``DISABLED`` and ``FATAL``,
and ``enable_i`` must be high from the clock after it.

The rollback count is cleared by ``start_i`` and by each commit, and
counts every rollback start. A rollback that starts with the count already
above ``max_rollbacks_i`` enters ``FATAL`` from ``RB_QUIESCE`` once
``quiet_i`` is high. Without a committed slot, ``RB_HALT`` goes straight to
``RB_RELEASE``. Otherwise, in clock ``k`` of ``RB_RESTORE`` word ``k`` of
the committed slot is read and corrected, and it is written through the
state port in the next clock. An uncorrectable word is not written, and
the phase becomes ``FATAL`` two clocks after that word was read.

The interval timer is loaded with ``interval_i`` at the entry to
``CKPT_COMMIT`` and ``RB_RELEASE`` and in the clock of ``start_i``. Its
request is raised ``CKPT_INTERVAL`` clocks after the first clock that
holds the loaded count, which is the ``CKPT_COMMIT`` or ``RB_RELEASE``
clock or the first ``RUN`` clock. Any checkpoint start clears the request,
and an interval of 0 raises none.

========================= ================================== ======================================
Event                     Clock on ``event_o``               ``value``
========================= ================================== ======================================
``ROLLBACK``              first ``RB_QUIESCE`` clock         ``commit_seq_o`` in that clock
``CHECKPOINT``            ``CKPT_COMMIT``                    the new ``commit_seq_o``
``FATAL``                 first ``FATAL`` clock              0
``DRAIN_ERROR``           the clock after ``drain_error_i``  ``drain_error_addr_i``
``SLOT_FIXED``            the corrected word's write clock   word index
========================= ================================== ======================================

A ``ROLLBACK`` event has ``abandoned`` set when it leaves ``CKPT_HALT`` to
``CKPT_PARITY``, ``no_slot`` when no slot is committed, and
``device_repeat`` when ``device_load_i`` was high since the last commit,
start or rollback start.

The slots use a Hsiao (39,32) code. Check bit ``r`` is the parity of the
data bits whose column contains ``r``. The columns of data bits 0 to 31 are
the three-element sets of check bits 0 to 6 in lexicographic order, without
{0, 1, 2}, {0, 3, 4} and {1, 5, 6}. A syndrome equal to a data column
corrects that bit, a syndrome with one bit set is a corrected check bit,
and any other non-zero syndrome is uncorrectable. The host window reads 0
for a word index of ``StateWords`` or more and while no slot is committed.

Host unit
---------

``ep_lockstep_host`` (``StateWords``) holds the registers, counters,
interrupt causes and the 16-entry log in flops, behind ``ep_host_axi``. The
slave's RAM window is answered at once with an error, so those addresses get
SLVERR. Register reads and writes complete in the clock the slave presents
them, except a slot word read, which is answered two clocks later because
``window_data_i`` is registered in the checkpoint slots. Register writes
ignore ``wstrb`` and address bits 1:0, as on the bus controller. A read of
``COMMAND`` returns 0 with OKAY, and every unused offset below 0x300 gets
SLVERR.

An ``ENABLE`` set is accepted when ``phase_i`` is ``DISABLED`` or ``FATAL``
and ``quiet_i`` is high, and is then a one-clock ``start_o`` in the clock
after the write, together with ``enable_o``. Entry to the fatal state (a
``FATAL`` event) clears ``ENABLE``. An accepted set in the same clock wins,
because the controller is then in the fatal phase and takes the start. The
pending checkpoint request is set by ``COMMAND`` bit 0 and cleared only by
``ckpt_taken_i`` or reset, so it also survives a disable.

Counters and interrupt causes are derived from the events in the clock they
arrive, whether or not the log has room.

====================== ==================================================
Counter                Counted for
====================== ==================================================
``CHECKPOINTS``        a ``CHECKPOINT`` event
``ROLLBACKS``          a ``ROLLBACK`` event
``MISMATCH_*``         a ``ROLLBACK`` event with cause ``MISMATCH`` or
                       ``SELFTEST``, by its group
``ALERTS``             a ``ROLLBACK`` event with cause ``ALERT_A`` or
                       ``ALERT_B``
``HALT_TIMEOUTS``      a ``ROLLBACK`` event with cause ``HALT_TIMEOUT``
``SLOT_CORRECTED``     a ``SLOT_FIXED`` event
``SLOT_UNCORRECTABLE`` a ``FATAL`` event with cause ``SLOT_ERROR``
``PARITY_ERRORS``      a ``ROLLBACK`` event with cause ``PARITY``
``DRAIN_ERRORS``       a ``DRAIN_ERROR`` event
``SELFTESTS``          ``selftest_done_i`` with ``selftest_passed_i`` in
                       report mode
====================== ==================================================

``LAST_MISMATCH`` is loaded by a ``ROLLBACK`` event with cause ``MISMATCH``
or ``SELFTEST``. A report-mode self-test does not load it, and only reset
clears it.

A ``SELFTEST`` write is ignored with OKAY from the write that sets ``go``
until ``selftest_done_i``, so ``selftest_bit_o`` and ``selftest_real_o``
hold the armed test. ``SELFTEST_STATUS`` is cleared when a test starts and
loaded at ``selftest_done_i``. Every test end, in either mode, writes a
``SELFTEST`` entry with cause, group and first bit 0 and the armed bit as
its value.

The log writes up to two entries a clock, both with ``time_i`` of that
clock. When a checkpoint controller event and a self-test end arrive
together, the event takes the first free place and the self-test entry the
next, and an entry that finds no place is dropped and counted. An entry that
was never written reads 0.

======================= ===== ===================== ==========================================
Port                    Dir   Type                  Meaning
======================= ===== ===================== ==========================================
``s_axi_*``             \-                          AXI4-Lite slave
``time_i``              in    ``time_t``
``regions_o``           out   ``region_t [4]``
``enable_o``            out   logic
``start_o``             out   logic
``interval_o``          out   24 bits               as stored
``max_rollbacks_o``     out   8 bits
``reset_hold_o``        out   8 bits
``halt_timeout_o``      out   16 bits
``ckpt_req_o``          out   logic                 pending host request
``ckpt_taken_i``        in    logic
``selftest_go_o``       out   logic
``selftest_bit_o``      out   8 bits
``selftest_real_o``     out   logic
``selftest_busy_i``     in    logic
``selftest_done_i``     in    logic
``selftest_passed_i``   in    logic
``selftest_reported_i`` in    logic
``selftest_group_i``    in    ``group_e``
``selftest_seen_i``     in    8 bits
``phase_i``             in    ``phase_e``
``fatal_i``             in    logic
``fatal_cause_i``       in    ``cause_e``
``slot_valid_i``        in    logic
``commit_seq_i``        in    32 bits
``quiet_i``             in    logic
``count_i``             in    6 bits                buffered entries
``window_index_o``      out   ``state_addr_t``
``window_data_i``       in    ``data_t``
``event_valid_i``       in    logic
``event_i``             in    ``event_t``
``irq_o``               out   logic                 registered
======================= ===== ===================== ==========================================

Fault injection points
----------------------

Tests flip stored bits through these names, relative to the ``ep_lockstep``
instance. They are part of the design's documented state and keep their
names.

================================ ============================================
Name                             State
================================ ============================================
``u_ckpt.u_slots.code_q[s][w]``  word ``w`` of slot ``s``, data in bits 31:0
                                 and the check in bits 38:32
``u_ckpt.u_slots.committed_q``   index of the committed slot
``u_store.entry_q[i]``           store buffer entry ``i`` (``store_entry_t``)
``u_store.count_q``              valid entries
================================ ============================================
