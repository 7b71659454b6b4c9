Lockstep comparator test plan
=============================

The lockstep comparator ``ep_lockstep`` is verified at its ports, against
its interface specification. The testbench top holds the block, two
identical core models (core A at index 0, core B at index 1), the system
model with memory and device registers behind both system ports, an
AXI4-Lite master and the monitors. The cocotb tests in
``dv/lockstep/tests`` load a program, arm faults, play the host and check
the outcome against two models. The instruction-set model runs the program
without faults and gives the final memory, the architectural state and the
device accesses. The block's reference model gives everything else:
register values, counters, interrupts, the event log and the timing
figures.

Testbench
---------

================================ =============================================================
File                             Contents
================================ =============================================================
``tb_ep_lockstep.sv``            clock, reset, time base, the block, both cores, the system
                                 model, the fault slots, the edge record of halt requests,
                                 halted flags and core resets, the replay rule check, the
                                 cycle watchdog and the shared reset pulse
                                 (``tb_reset_pulse.svh``), which pulls ``rst_ni`` low at the
                                 first edge at which a chosen host access waits for its ready
``tb_ls_core.sv``                core model of an RV32I subset meeting the core contract, with
                                 fault hooks (register flip, output corruption, state port
                                 corruption, alert, never halt) and a back-to-back mode with up
                                 to 2 data requests outstanding
``tb_ls_system.sv``              memory and device registers, grant delays, latencies up to
                                 ``L``, error responses on chosen addresses, the device
                                 access log and the manager rules of both system ports
``tb_ls_axi.sv``                 AXI4-Lite master, one transfer at a time, each of one or more
                                 accesses presented back to back with a count of the
                                 responses, and a mode that drops the valids and readies as
                                 ``rst_ni`` falls and ends the transfer in progress as lost
``tb_ls_monitor.sv``             request records (first presented, grant, response) of core
                                 A's ports and of the system ports
``ls_bench.py``                  bring-up, host access, program loading, fault arming,
                                 stored-bit flips, waits, read-back and measurement records
``ls_iss.py``                    instruction-set model of the subset
``ls_programs.py``               assembler and seeded random program generator
``ls_model.py``                  reference model of the block, and ``BlockCheck``, which
                                 keeps the model beside a running testbench
================================ =============================================================

Every model that acts in every clock is SystemVerilog in the testbench top:
the clock, the cores, the memory and devices, the AXI4-Lite master and the
monitors that measure latencies and phase times. Python hands the testbench
whole transactions (a program, a fault with its clock, a register access)
and waits on a done or event strobe, or on a timer to a computed time. No
Python coroutine wakes on every clock. The log reader of long runs wakes
every 400 clocks on a timer. The watchdog ends a run with ``$error`` after
the number of clocks that the bench states.

The block starts from a random two-state value in every flop. Every run is
made with ``Stagger`` 2, ``StateWords`` 40, ``L`` 8 and ``H`` 64 unless the
build is made with another ``LS_STAGGER``. The module ``test_ls_stagger`` is
run at every ``Stagger`` from 1 to 4.

Reference model
---------------

The model applies the effect of each block event on the registers: a
commit, a rollback with its cause, group and first bit, the fatal state
with its cause, a drain error with its address, a corrected slot word and
the end of a self-test. It holds the counters, ``COMMIT_SEQ``,
``IRQ_STATUS``, ``irq_o``, ``LAST_MISMATCH``, the predictable fields of
``STATUS``, the event ring with ``LOG_WR_INDEX``, ``LOG_RD_INDEX`` and the
overflow count, the rollback count since the last commit and the
``MAX_ROLLBACKS`` limit. It also holds the register map with the reset
values, access types, stored-value rules, SLVERR cases and the ``ENABLE``
accept rule.

The model does not run clock by clock. Where an event falls in a clock that
only the block can know, such as the clock in which a flipped register first
reaches an output or the clock in which a checkpoint starts, the test reads
the event log and replays the observed entries through the model. Each entry
is checked against the model's state before it is applied: a checkpoint
entry must carry the next ``COMMIT_SEQ``, a rollback entry the committed
sequence number, a cause that can start a rollback, ``no_slot`` exactly when
no slot is committed, and a first bit inside its group, a fatal entry a
fatal cause and the value 0, and a rollback that exceeds ``MAX_ROLLBACKS +
1`` since the last commit must be followed by a fatal entry with cause
``ROLLBACK_LIMIT``. At the end of a test every register that the model
predicts is read and compared, with ``irq_o``.

Where a test knows the clock of a fault, the model also predicts the clock
of the event. The figures are listed below.

================================ ==============================================================
Figure                           Expected
================================ ==============================================================
comparator report                a difference of field ``F`` in bits ``M`` gives the group of
                                 the lowest index of ``M`` in ``F`` and that index
mismatch                         rollback entry time ``t + 3``, ``t`` being the clock in which
                                 core B drives the difference (a core A output corrupted in
                                 clock ``c`` gives ``t = c + Stagger``)
alert                            rollback entry time ``a + 1`` for an alert in clock ``a``
added fetch latency              1 clock, system request in the clock after the grant
added load latency               2 clocks, system request in the clock after the grant
store response                   ``core_data_rvalid_o[0]`` in the clock after the grant
system request rate              grants in consecutive clocks on each system port
checkpoint duration              at most ``StateWords + Stagger + n + L + 16``
rollback duration                at most ``RESET_HOLD + StateWords + Stagger + n + H + 2L + 32``
checkpoint phases                ``CKPT_READ`` from the clock after the first with
                                 ``core_halted_i[0]``, then ``StateWords`` clocks of reads,
                                 ``Stagger + 3`` of ``CKPT_COMPARE`` and one of ``CKPT_PARITY``
================================ ==============================================================

The device accesses that the system model logged are compared with those of
the fault-free run in order. Every device store must come exactly once and
in program order. A device load may come again only as part of a run of
loads that repeats the latest loads since the last store, and the number of
such runs must equal the number of rollbacks whose entry has
``device_repeat`` set and that resumed.

Every test that runs a program ends with a final checkpoint requested by
the host. A host request is used up when its checkpoint starts, so a final
checkpoint that is abandoned is asked for again once the cores have run to
the end from the restored slot. The memory and the architectural state of
both cores are then compared with the instruction-set model, and the
committed slot (read through the slot window) with the same state. After the
fatal state the program is run again from the reset vector on the memory
left, and the instruction-set model is run on that memory too.

Cover points
------------

A cover point is a name that a test logs, as ``cover NAME COUNT`` in the
simulation log, when its traffic reached the case. The model counts the
points of block events (``checkpoint``, ``rollback.cause.CAUSE``,
``rollback.group.GROUP``, ``rollback.abandoned``, ``rollback.no_slot``,
``rollback.device_repeat``, ``fatal.CAUSE``, ``drain.error``,
``slot.corrected``, ``log.overflow``, ``selftest.passed`` and
``selftest.failed``). A test fails when a cover point that it names was not
reached.

Normal operation
----------------

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Feature or corner case
     - Test
     - Cover point
   * - stores of every byte-enable pattern, then every load form at every
       legal offset of each stored word, forwarded from the buffer and again
       from memory after a drain
     - ``test_ls_memory.byte_enables``
     - ``store.be.N`` for each pattern
   * - a load forwarded from several buffered entries of one word, each byte
       from the youngest entry that holds it and the rest from memory
     - ``test_ls_memory.forwarding``
     - ``load.forwarded``
   * - a normal store merges only into the youngest entry, never into an
       older one, and not after a load granted since that entry was
       written, checked by the buffered entries in ``STATUS`` and the order
       of the drain
     - ``test_ls_memory.merging``
     - ``store.merged``, ``store.not_merged``
   * - a load between two stores to one word sees the first store only
     - ``test_ls_memory.load_between_stores``
     - ``load.between``
   * - a load presented right behind a store, before the store is
       answered, is forwarded from the buffer
     - ``test_ls_full.loads_behind_stores``
     - ``load.behind_store``
   * - two loads to two words that each hold three buffered entries of
       every store form, granted back to back against a data port with
       grants in 50 % of clocks and latencies of 4 to ``L``, so that both
       wait for their responses with stores buffered for each
     - ``test_ls_pipeline.load_pairs_forwarded``
     - ``load.pair_outstanding``
   * - a store granted while a load is outstanding, to the loaded word and
       to another, with the load seeing the memory before the store and a
       later load seeing the store
     - ``test_ls_pipeline.store_behind_load``
     - ``store.behind_load``
   * - seeded runs of loads and stores of every form over four words, with
       grants in 40 % of clocks and latencies of 2 to ``L``
     - ``test_ls_pipeline.interleaved``
     - ``load.pair_outstanding``, ``store.behind_load``
   * - code written by the cores is fetched after the checkpoint that
       drains it, and a fetch of a word with a buffered store gets the old
       word
     - ``test_ls_memory.fetch_written_code``
     - ``fetch.written_code``
   * - device stores reach the device once each, in program order, inside a
       halt of core A
     - ``test_ls_device.device_stores``
     - ``device.store``
   * - two device stores to one address and a third to the same word both
       reach the device in order
     - ``test_ls_device.same_address_stores``
     - ``device.store_pair``
   * - index and data stores to two device registers with a normal store
       between them reach the devices in order
     - ``test_ls_device.index_data_pair``
     - ``device.index_data``
   * - a device load with the buffer empty is granted ``Stagger + 2``
       clocks after core A first presents it, as soon as core B's copy is
       reported equal, and asks for a checkpoint
     - ``test_ls_device.device_load_empty_buffer``
     - ``device.load_direct``
   * - a device load with stores buffered is granted only after the drain
       and after core A presents it again
     - ``test_ls_device.device_load_withdrawn``
     - ``device.load_withdrawn``
   * - core A's device load address, then core B's, corrupted for one
       clock at each clock of the hold: no access at the corrupted address,
       one rollback, and a repeat of the load only with ``device_repeat``
     - ``test_ls_device.device_load_hold_fault``
     - ``device.load_hold_fault``, ``rollback.device_repeat``
   * - a fetch from a device region is answered with ``err`` and is never
       issued
     - ``test_ls_device.device_fetch``
     - ``fetch.device_error``

Checkpoints
-----------

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Feature or corner case
     - Test
     - Cover point
   * - the interval timer asks ``CKPT_INTERVAL`` clocks after ``ENABLE`` and
       after each commit, the halt request rising at most 4 clocks later
     - ``test_ls_checkpoint.interval``
     - ``checkpoint.interval``
   * - the store buffer asks after the 27th entry, and the drain holds at
       most 32
     - ``test_ls_checkpoint.high_water``
     - ``checkpoint.high_water``
   * - a device store asks for a checkpoint
     - ``test_ls_checkpoint.device_store``
     - ``checkpoint.device_store``
   * - a device load asks for a checkpoint
     - ``test_ls_checkpoint.device_load``
     - ``checkpoint.device_load``
   * - the host asks with ``COMMAND`` bit 0, and a request written during a
       rollback runs after it
     - ``test_ls_checkpoint.host_request``
     - ``checkpoint.host``
   * - after a rollback the interval counts from the rollback's halt
       release
     - ``test_ls_checkpoint.interval_after_rollback``
     - ``checkpoint.interval``
   * - the halt request of an interval checkpoint rises exactly
       ``CKPT_INTERVAL + 1`` clocks after a commit's halt release, after a
       rollback's halt release and after core A leaves reset at ``ENABLE``
     - ``test_ls_meets.interval_exact``
     - ``checkpoint.interval_exact``
   * - ``CKPT_INTERVAL`` written with 1 is stored as 256 and a random
       program still runs to its end
     - ``test_ls_checkpoint.short_interval``
     - ``checkpoint.short_interval``
   * - back-to-back stores past the mark, with 0, 1 and 2 stores allowed
       after a halt request: the halt request rises within 4 clocks of the
       27th store, every drain writes exactly the stores granted since the
       last one and at most 32, and no store waits with the halt request low
     - ``test_ls_full.store_runs_to_mark``
     - ``buffer.entries.N``
   * - a device load right behind back-to-back stores, and one right behind
       a run that reaches the mark, each withdrawn at the halt request and
       issued once after the drain
     - ``test_ls_full.device_load_meets_checkpoint``
     - ``device.load_withdrawn``
   * - store runs with loads behind them, grants in 40 % of clocks and
       latencies of 1 to ``L``: the mark's checkpoints drain at most 32
       stores each and the program runs to its end
     - ``test_ls_full.mark_under_backpressure``
     - ``checkpoint``

The core model waits for each store's response before its next request
unless the bench selects its back-to-back mode, in which the core keeps up
to 2 data requests outstanding. Stores then retire at their grant and can
issue in consecutive clocks, and a load follows a store without waiting for
its response. The tests of ``test_ls_full`` run in this mode and check the
waits and withdrawals that the core model counts. The mode can also let
loads retire at their grant and write their register at the response
(``set_back_to_back(loads=True)``). A load or store that uses no register
of an outstanding load is then issued behind it, which is how the tests of
``test_ls_pipeline`` keep two loads outstanding. A core that meets the
contract still fills at most 30 entries, because in the runs made the halt
request rose 2 clocks after the grant of the 27th store, which leaves one
store before it and the 2 allowed after it. A store therefore never finds
the buffer full, and the withdrawal of a store at a full buffer is not
reached.

Rollbacks
---------

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Feature or corner case
     - Test
     - Cover point
   * - a mismatch in each compared group, each with the group and first bit
       in the log entry, the group's counter and ``LAST_MISMATCH``, ending
       with the fault-free memory and state. The groups are reached by an
       ``instr_addr`` bit, a ``data_wdata`` bit, two ``data_be`` bits, a
       ``state_rdata`` bit during a checkpoint and a core B that ignores
       its halt request out of a rollback's reset (``halted`` alone). An
       alert cannot give a control mismatch, because the alert's own
       rollback starts first.
     - ``test_ls_rollback.fetch_group``, ``data_group``,
       ``data_group_byte_enables``, ``state_group``, ``control_group``
     - ``rollback.group.GROUP``
   * - a rollback before the first checkpoint restarts from the reset vector
       with ``no_slot`` set
     - ``test_ls_rollback.before_first_checkpoint``
     - ``rollback.no_slot``
   * - an alert of either core, cause ``ALERT_A`` or ``ALERT_B``
     - ``test_ls_rollback.alerts``
     - ``rollback.cause.ALERT_A``, ``rollback.cause.ALERT_B``
   * - a mismatch kept through a restore rolls back in the clock after the
       halt release
     - ``test_ls_rollback.control_group``
     - ``rollback.group.control``
   * - a mismatch report and an alert in one clock give one rollback with
       cause ``MISMATCH``, and alerts of both cores in one clock one with
       cause ``ALERT_A``
     - ``test_ls_rollback.mismatch_and_alert_together``
     - ``rollback.cause.MISMATCH``
   * - a second alert before core A's reset is ignored, and one during the
       restore is kept and rolls back in the clock after the halt release
     - ``test_ls_rollback.second_fault_in_rollback``
     - ``rollback.cause.ALERT_A``

Ports, reset and measurements
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Feature or corner case
     - Test
     - Cover point
   * - grants in 40 % of clocks and latencies of 1 to ``L`` on both system
       ports, two random programs
     - ``test_ls_ports.backpressure``
     - ``port.grant_delay``
   * - every response ``L`` clocks after its grant on both system ports
     - ``test_ls_ports.slow_responses``
     - ``port.latency_max``
   * - loads answered with ``err``
     - ``test_ls_ports.load_errors``
     - ``load.error``
   * - ``rst_ni`` in mid-traffic: outputs low during the reset, every
       register at its reset value, the slot window 0, an AXI read at once
       after the reset, then the program from the start
     - ``test_ls_reset.reset_in_traffic``
     - ``reset.mid_traffic``
   * - ``ENABLE`` written at once after ``rst_ni`` rises, core A leaving
       reset in the clock after the write and core B ``Stagger`` clocks
       later, and core A's first fetch
     - ``test_ls_reset.first_clock_after_reset``
     - ``reset.first_clock``
   * - a read of ``ID`` or a write of ``IRQ_MASK`` among accesses presented
       back to back, cut by ``rst_ni`` low for 2 to 4 clocks while it waits
       for its ready, the master dropping its valids and readies as
       ``rst_ni`` falls. No assertion fires, the accesses answered before
       the reset are right, every register reads its reset value, and the
       first read and write after the reset are served
     - ``test_ls_reset.host_access_cut_by_reset``
     - ``reset.host_access_cut``
   * - added fetch and load latency, store response, grants in consecutive
       clocks on each system port
     - ``test_ls_timing.latencies``
     - ``measure.latency``
   * - mismatch and alert report clocks
     - ``test_ls_timing.report_time``
     - ``measure.report``
   * - checkpoint durations with responses in the next clock and ``L``
       clocks after the grant
     - ``test_ls_timing.checkpoint_duration``,
       ``checkpoint_duration_slow_port``
     - ``measure.duration``
   * - rollback duration with ``RESET_HOLD`` 4 and 40
     - ``test_ls_timing.rollback_duration``
     - none
   * - a mismatch and an alert in a drain of about 30 stores, with write
       responses in the next clock and ``L`` clocks after the grant: the
       drain commits, the rollback returns to the new checkpoint within the
       bound with ``n`` stores
     - ``test_ls_timing.mismatch_in_drain``, ``alert_in_drain``,
       ``alert_in_slow_drain``
     - ``rollback.after_drain``
   * - an alert in every clock of a drain of about 30 stores, from 3 clocks
       before its first write to its commit, with write responses 2 clocks
       after the grant: a drain that has started commits, and the rollback
       ends within the bound with ``L`` 2 and ``n`` the stores drained
     - ``test_ls_full.alert_at_each_drain_clock``
     - ``rollback.after_drain``

Random programs
---------------

``test_ls_random`` runs random programs from the seeds 101, 102 and 103
with random backpressure, each with one fault of one kind: a flip of the
data pointer, the device pointer or the program counter in one core, a
one-clock corruption of one output field, a corrupted state port read word,
and an alert. Each run ends with the fault-free memory and state and
exactly one rollback of the fault's cause. The tests are
``register_flip``, ``output_corruption``, ``state_corruption`` and
``alert``. Cover points: ``random.KIND``. Other seeds can be run outside CI
by listing them in the environment variable ``LS_RANDOM_SEEDS``.
``test_ls_full.random_programs`` runs the same seeds without faults in the
back-to-back mode, with grants in 60 % of clocks. The fault campaign of
``test_ls_campaign`` runs many faults of every kind per program.

Fault paths
-----------

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Feature or corner case
     - Test
     - Cover point
   * - an alert in every clock and a mismatch in every second clock of a
       host checkpoint, from the halt request to past the first drain
       write: abandoned with nothing drained up to ``CKPT_PARITY``, rolled
       back after the commit from ``CKPT_DRAIN`` on
     - ``test_ls_faults.alert_at_each_step``, ``mismatch_at_each_step``
     - ``abandon.PHASE``, ``commit.CKPT_DRAIN``
   * - one fault gives one rollback with ``RESET_HOLD`` 1, for mismatches
       and alerts of either core (run with ``LS_STAGGER`` 1 to 4)
     - ``test_ls_faults.one_rollback_per_fault``
     - ``stagger.N``
   * - one fault of each kind on core A, then on core B, gives exactly one
       rollback each with ``RESET_HOLD`` 1, at every ``Stagger`` from 1 to 4
       (targets ``test-ls-stagger1`` to ``test-ls-stagger4``): a program
       counter flip, a one-clock data address corruption, a corrupted state
       port read, an alert and a core that ignores a halt request
     - ``test_ls_stagger.register_flip``, ``output_corruption``,
       ``state_read_corruption``, ``alert``, ``never_halts``
     - ``stagger.N``
   * - with ``MAX_ROLLBACKS`` 0 the second rollback after a commit enters
       the fatal state with cause ``ROLLBACK_LIMIT``, and ``ENABLE``
       recovers
     - ``test_ls_faults.rollback_limit``
     - ``fatal.ROLLBACK_LIMIT``
   * - two inverted bits in a slot word enter the fatal state with cause
       ``SLOT_ERROR``, and ``ENABLE`` recovers
     - ``test_ls_faults.slot_uncorrectable``
     - ``fatal.SLOT_ERROR``
   * - an inverted data bit and an inverted check bit are corrected in the
       slot window and by the restore, counted and logged with their words
     - ``test_ls_faults.slot_corrected``
     - ``slot.corrected``
   * - an inverted data bit of a buffered entry abandons the checkpoint for
       parity with nothing drained
     - ``test_ls_faults.buffer_parity``
     - ``rollback.cause.PARITY``
   * - a drained store answered with ``err`` is lost, counted and logged
       with its address before the commit
     - ``test_ls_faults.drain_error``
     - ``drain.error``
   * - cores that ignore the halt request roll back with cause
       ``HALT_TIMEOUT`` ``HALT_TIMEOUT`` clocks after the halt request, in
       ``CKPT_HALT`` and in ``RB_HALT``
     - ``test_ls_faults.never_halts``, ``halt_timeout_in_rollback``
     - ``rollback.cause.HALT_TIMEOUT``

Host interface and enable
-------------------------

``test_ls_host`` covers every register's reset value, access and
stored-value rule, the ``VERSION`` fields (major 1, minor 0, bits 31:16
zero), the SLVERR cases, each counter and interrupt cause with
``irq_o`` and the mask, ``LAST_MISMATCH``, the slot window, the log with its
overflow and ``LOG_RD_INDEX``, the counter clear, the self-test in both modes
and on bits that must fail, host accesses in each phase, and the AXI port
during ``rst_ni``. ``test_ls_enable`` clears and sets ``ENABLE`` in every
phase of a checkpoint and of a rollback, with a slow fetch outstanding, and
recovers from the fatal state. Both use the reference model through
``BlockCheck``.

The tests of ``test_ls_meets`` place host writes on a chosen clock. A
program with no data access makes every interval commit come a fixed
number of clocks after core A halts, and the clock in which a write acts is
taken from the entry of a self-test, which is taken to come 4 clocks after
the write.

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Feature or corner case
     - Test
     - Cover point
   * - a counter clear in every clock from 3 before to 3 after a commit:
       ``CHECKPOINTS`` reads 1 for a clear before the commit and 0 from the
       commit clock on
     - ``test_ls_meets.counter_clear_meets_commit``
     - ``meet.clear_commit``
   * - an ``IRQ_STATUS`` clear of the checkpoint bit in every clock from 3
       before to 3 after a commit: the bit stays set up to the commit clock,
       where the new cause wins, and is clear after it
     - ``test_ls_meets.irq_clear_meets_commit``
     - ``meet.irq_clear_commit``
   * - a report-mode self-test ending in every clock from 2 before to 2
       after a commit: both entries logged with their own times, the
       self-test passed
     - ``test_ls_meets.selftest_meets_commit``
     - ``meet.selftest_commit``
   * - a host request pending through an interval checkpoint, and a second
       one in every clock from 2 before to 6 after the commit: merged
       before the first ``CKPT_HALT`` clock of the pending request's
       checkpoint, a checkpoint of its own from that clock on
     - ``test_ls_meets.request_meets_start``
     - ``meet.request_taken``
   * - a ``SELFTEST`` write with ``go`` set while a self-test waits out a
       ``STOPPING`` phase held by an ungranted system fetch is ignored, and
       the first self-test passes on its own bit
     - ``test_ls_meets.selftest_write_while_busy``
     - ``meet.selftest_busy``

Coverage
--------

``make coverage-lockstep`` runs every module of ``make test-ls`` under
Verilator on the default build, ``test_ls_stagger`` at ``Stagger`` 2 only,
with the seed of ``make test-ls``. Line and branch coverage of
``rtl/lockstep`` is held to 90 % after the exclusions listed, each with its
reason, in ``dv/coverage/ls_exclusions.txt``. An exclusion is made only for
a point that no legal stimulus can reach or that Verilator cannot count.
The reset synchronizer and the AXI4-Lite slave of ``rtl/common`` are
reported apart. The cover points are the ``cover NAME COUNT`` lines of the
tests, which must all be reached, and the cover properties of the RTL,
which are reported without a goal. Besides the points named in the tables
above, ``test_ls_enable`` logs ``disable.PHASE`` for a clear of ``ENABLE``
in each phase and ``enable.refused``, and ``test_ls_host`` logs
``selftest.report`` and ``selftest.mismatch``.

================================================ ==================================
Figure                                           Measured
================================================ ==================================
line and branch coverage, ``rtl/lockstep``       99.8 % of 537 points, 21 excluded
line and branch coverage, ``rtl/common``         96.7 % of 30 points
test cover points                                107 of 107 reached
cover properties, ``rtl/lockstep``               50 of 56 reached
cover properties, ``rtl/common``                 0 of 2 reached
================================================ ==================================

Points not reached
~~~~~~~~~~~~~~~~~~

The excluded points are the ``default`` arm of the self-test sequencer,
whose encoding is never held, the zero arms of the halt and reset timers,
whose registers are stored as at least 16 and 1, the clock count behind
``CompareWait_A``, which cannot saturate, and 17 arms that only return
(three in ``lowest_group`` and the 14 items of the phase step check of
``PhaseStep_A``). Verilator places the counter of such an arm after the
return, so it reads 0 although the function's block count shows the calls.

Every other point that was not reached can be reached by a legal stimulus
that no test applies yet. The table gives the stimulus that each needs.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Point
     - Why it is not reached
     - Stimulus needed
   * - ``SelftestExpired_C``
     - the comparison is never held off for 256 clocks
     - a ``SELFTEST`` write in ``STOPPING`` with a system port that answers
       more than 256 clocks after its grant (a build with ``LS_LATENCY``
       above 256)
   * - ``ep_lockstep_host_log.sv``, the saturating arm of the overflow count,
       and ``OverflowSaturated_C``
     - the count saturates at 65,535 dropped entries
     - 65,535 block events with the log full and never read, for example
       device stores that each start a checkpoint (several million clocks)
   * - ``OneOfTwoDropped_C``
     - no self-test has ended in the clock of another block event with
       exactly one free log entry
     - a ``SELFTEST`` write swept clock by clock so that the self-test ends
       in the clock of a checkpoint commit, with 15 entries unread
   * - ``RefusedBehindSystem_C``
     - no fetch of a device region was issued as the second of two
       outstanding fetches
     - a program whose fetches run from memory into a device region, so
       that the refused fetch follows a system fetch not yet answered
   * - ``SystemError_C`` (fetch unit)
     - the system answers no fetch with ``err``
     - an error address on the instruction port at a word that the
       program fetches
   * - ``Full_C``
     - a core that meets the contract fills at most 30 entries (see
       Checkpoints)
     - none known that is legal
   * - ``ep_host_axi.sv``, the arm of addresses in the RAM window
     - no host access has address bit 14 set
     - a read and a write at an address from 0x4000 up, each answered
       with SLVERR
   * - ``BothPresented_C``, ``BackToBack_C`` (``ep_host_axi.sv``)
     - the testbench AXI4-Lite master makes one transfer at a time
     - a master that presents a read in the same clock as a write, and a
       read while a write response is presented
