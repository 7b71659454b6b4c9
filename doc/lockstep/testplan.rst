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
                                 model, the AXI4-Lite master, the monitors, the replay rule
                                 assertions and the cycle watchdog
``tb_ls_core.sv``                core model of an RV32I subset meeting the core contract, with
                                 fault hooks (register flip, output corruption, state port
                                 corruption, alert, never halt)
``tb_ls_system.sv``              memory and device registers, grant delays, latencies up to
                                 ``L``, error responses on chosen addresses, the device
                                 access log
``ls_bench.py``                  bring-up, host access, program loading, fault arming,
                                 stored-bit flips, waits, read-back and measurement records
``ls_iss.py``                    instruction-set model of the subset
``ls_programs.py``               assembler and seeded random program generator
``ls_model.py``                  reference model of the block
================================ =============================================================

Every model that acts in every clock is SystemVerilog in the testbench top:
the clock, the cores, the memory and devices, the AXI4-Lite master and the
monitors that measure latencies and phase times. Python hands the testbench
whole transactions (a program, a fault with its clock, a register access)
and waits on a done or event strobe, or on a timer to a computed time. No
Python coroutine wakes on every clock. The watchdog ends a run with
``$error`` after the number of clocks that the bench states.

The block starts from a random two-state value in every flop. Every run is
made with ``Stagger`` 2 and ``StateWords`` 40 unless a test names another
build.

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
no slot is committed, and a first bit inside its group, and a rollback that
exceeds ``MAX_ROLLBACKS + 1`` since the last commit must be followed by a
fatal entry with cause ``ROLLBACK_LIMIT``. After the replay every register
that the model predicts is read and compared.

Where a test knows the clock of a fault, the model also predicts the clock
of the event. The figures are listed below.

================================ ==============================================================
Figure                           Expected
================================ ==============================================================
comparator report                a difference of field ``F`` in bits ``M`` gives the group of
                                 the lowest index of ``M`` in ``F`` and that index
mismatch                         rollback entry time and ``RB_QUIESCE`` in clock ``t + 3``,
                                 ``t`` being the clock in which core B drives the difference
                                 (a core A output corrupted in clock ``c`` gives
                                 ``t = c + Stagger``)
alert                            rollback entry time ``a + 1`` for an alert in clock ``a``
added fetch latency              1 clock
added load latency               2 clocks
store response                   ``core_data_rvalid_o[0]`` in the clock after the grant
system request rate              one request per clock on each system port
checkpoint duration              at most ``StateWords + Stagger + n + L + 16``
rollback duration                at most ``RESET_HOLD + StateWords + Stagger + n + H + 2L + 32``
================================ ==============================================================

The device accesses that the system model logged are compared with those of
the fault-free run in order. Every device store must come exactly once and
in program order. A device load may come again only as part of a run of
loads that repeats the latest loads since the last store, and the number of
such runs must equal the number of rollbacks whose entry has
``device_repeat`` set and that resumed.

Every test that runs a program ends with a final checkpoint requested by
the host and compares the memory and the architectural state of both cores
with the instruction-set model, and the committed slot (read through the
slot window) with the same state.

Cover points
------------

A cover point is a name that a test logs when its traffic reached the case,
as ``cover NAME`` in the simulation log. The tests check their own cover
points, so a test fails when the case it was written for was not reached.
The names are listed with the features below.

Normal operation
----------------

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Feature or corner case
     - Test
     - Cover point
   * - loads and stores of every byte-enable pattern (bytes, halves, words
       at every legal offset) to memory, checked through the final memory
       and loaded register values
     - ``test_ls_memory.byte_enables``
     - ``store.be.N`` for each pattern
   * - a load forwarded from several buffered entries of one word, each byte
       from the youngest entry that holds it
     - ``test_ls_memory.forwarding``
     - ``load.forwarded``
   * - a normal store merges only into the youngest entry, never into an
       older one, and not after a load granted since that entry was written
     - ``test_ls_memory.merging``
     - ``store.merged``, ``store.not_merged``
   * - a load between two stores to one word sees the first store only
     - ``test_ls_memory.load_between_stores``
     - ``load.between``
   * - code written by the cores is fetched after the checkpoint that
       drains it, and a fetch never sees a buffered store
     - ``test_ls_memory.fetch_written_code``
     - ``fetch.written_code``
   * - device stores reach the device once each, in program order, only
       after a checkpoint
     - ``test_ls_device.device_stores``
     - ``device.store``
   * - two device stores to one address take two entries and both reach
       the device in order
     - ``test_ls_device.same_address_stores``
     - ``device.store_pair``
   * - an index store and a data store to two device registers reach the
       device in order
     - ``test_ls_device.index_data_pair``
     - ``device.index_data``
   * - a device load with the buffer empty is granted ``Stagger + 2``
       clocks after core A first presents it at the earliest, and asks for a
       checkpoint
     - ``test_ls_device.device_load_empty_buffer``
     - ``device.load_direct``
   * - a device load with stores buffered is withdrawn at the halt request,
       the checkpoint drains the buffer, and the load follows the drain
     - ``test_ls_device.device_load_withdrawn``
     - ``device.load_withdrawn``
   * - a fetch from a device region is answered with ``err`` and ``rdata`` 0
       and is never issued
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
   * - the interval timer asks for a checkpoint ``CKPT_INTERVAL`` clocks
       after ``ENABLE`` and after each commit
     - ``test_ls_checkpoint.interval``
     - ``checkpoint.interval``
   * - the store buffer asks at 27 entries, and a store that finds the
       buffer full is withdrawn at the halt request
     - ``test_ls_checkpoint.high_water``
     - ``checkpoint.high_water``
   * - a device store asks for a checkpoint
     - ``test_ls_checkpoint.device_store``
     - ``checkpoint.device_store``
   * - a device load asks for a checkpoint
     - ``test_ls_checkpoint.device_load``
     - ``checkpoint.device_load``
   * - the host asks with ``COMMAND`` bit 0, and the request stays pending
       through a rollback
     - ``test_ls_checkpoint.host_request``
     - ``checkpoint.host``
   * - ``CKPT_INTERVAL`` written with 1 is stored as 256 and the program
       still progresses to its end
     - ``test_ls_checkpoint.short_interval``
     - ``checkpoint.short_interval``

Rollbacks
---------

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Feature or corner case
     - Test
     - Cover point
   * - a mismatch in each compared group, each rolled back to the
       committed slot and ending with the fault-free memory and state, with
       the group's counter, ``LAST_MISMATCH`` and the log entry. The groups
       are reached by an ``instr_addr`` bit, a ``data_wdata`` bit, a
       ``state_rdata`` bit during a checkpoint and a core B that does not
       halt (``halted``). An alert cannot give a control mismatch, because
       the alert's own rollback starts first.
     - ``test_ls_rollback.fetch_group``, ``data_group``, ``state_group``,
       ``control_group``
     - ``rollback.group.NAME``
   * - a rollback before the first checkpoint restarts from the reset vector
       with ``no_slot`` set
     - ``test_ls_rollback.before_first_checkpoint``
     - ``rollback.no_slot``
   * - an alert of either core, cause ``ALERT_A`` or ``ALERT_B``, logged in
       clock ``a + 1``
     - ``test_ls_rollback.alerts``
     - ``rollback.cause.ALERT_A``, ``rollback.cause.ALERT_B``

Ports, reset and measurements
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Feature or corner case
     - Test
     - Cover point
   * - random grant delays on both system ports with a program of loads,
       stores and fetches
     - ``test_ls_ports.backpressure``
     - ``port.grant_delay``
   * - response latencies up to ``L`` on both system ports
     - ``test_ls_ports.slow_responses``
     - ``port.latency_max``
   * - ``rst_ni`` in mid-traffic, then a program from the start, with an
       AXI access and a core request in the first clock after the reset
       ends
     - ``test_ls_reset.reset_in_traffic``, ``first_clock_after_reset``
     - ``reset.mid_traffic``
   * - added fetch latency 1, added load latency 2, one request per clock on
       each system port
     - ``test_ls_timing.latencies``
     - ``measure.latency``
   * - mismatch report and alert times
     - ``test_ls_timing.report_time``
     - ``measure.report``
   * - checkpoint and rollback durations against their bounds
     - ``test_ls_timing.durations``
     - ``measure.duration``

Random programs
---------------

``test_ls_random`` runs random programs from fixed seeds, each with one
fault of one kind: a register flip in one core, a one-clock corruption of
one output field, a corrupted state port read word during a checkpoint, and
an alert. Each run ends with the fault-free memory and state and exactly one
rollback. The tests ``register_flip``, ``output_corruption``,
``state_corruption`` and ``alert`` each run several seeds. Cover points:
``random.KIND`` and ``rollback.group.NAME``.

Fault paths
-----------

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Feature or corner case
     - Test
     - Cover point
   * - a mismatch, an alert and a halt timeout at each checkpoint step up to
       the parity check abandon the checkpoint, keep the committed slot and
       drain nothing
     - ``test_ls_faults.abandon_each_step``
     - ``abandon.PHASE``
   * - a mismatch during a drain lets the checkpoint commit and rolls back
       to the new checkpoint
     - ``test_ls_faults.mismatch_in_drain``
     - ``rollback.after_drain``
   * - one fault gives one rollback for ``Stagger`` 1 to 4 with
       ``RESET_HOLD`` 1, one build per ``Stagger``
     - ``test_ls_faults.one_rollback_per_fault``
     - ``stagger.N``
   * - the rollback after ``MAX_ROLLBACKS + 1`` since a commit enters the
       fatal state with cause ``ROLLBACK_LIMIT``, and ``ENABLE`` recovers
     - ``test_ls_faults.rollback_limit``
     - ``fatal.ROLLBACK_LIMIT``
   * - an uncorrectable slot word enters the fatal state with cause
       ``SLOT_ERROR``, and ``ENABLE`` recovers
     - ``test_ls_faults.slot_uncorrectable``
     - ``fatal.SLOT_ERROR``
   * - a single-bit slot error is corrected, counted and logged with its
       word
     - ``test_ls_faults.slot_corrected``
     - ``slot.corrected``
   * - a store buffer parity error abandons the checkpoint
     - ``test_ls_faults.buffer_parity``
     - ``rollback.cause.PARITY``
   * - a drained store answered with ``err`` is lost, counted and logged
       with its address, and the checkpoint commits
     - ``test_ls_faults.drain_error``
     - ``drain.error``
   * - a core that never halts is rolled back by the halt timeout
     - ``test_ls_faults.never_halts``
     - ``rollback.cause.HALT_TIMEOUT``
   * - ``ENABLE`` cleared at each phase of a checkpoint and of a rollback,
       a drain in progress committing first, and set again with the ports
       quiet
     - ``test_ls_faults.disable_each_phase``
     - ``disable.PHASE``

Host interface
--------------

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Feature or corner case
     - Test
     - Cover point
   * - every register's reset value, access type and stored-value rule,
       SLVERR outside the map and on writes to the log and slot windows
     - ``test_ls_host.registers``
     - none
   * - ``ENABLE`` refused with SLVERR outside the disabled and fatal phases,
       a write of 1 while set is ignored with OKAY
     - ``test_ls_host.enable_rules``
     - ``enable.refused``
   * - the self-test in report mode passes for a bit of each group and is
       counted without a rollback
     - ``test_ls_host.selftest_report``
     - ``selftest.report``
   * - the self-test in mismatch mode runs a whole rollback with cause
       ``SELFTEST``
     - ``test_ls_host.selftest_mismatch``
     - ``selftest.mismatch``
   * - a self-test while the comparison is disabled ends as failed
     - ``test_ls_host.selftest_disabled``
     - ``selftest.failed``
   * - the log ring fills at 16 entries, drops and counts further events,
       sets the overflow cause, and the counter clear clears
       ``LOG_OVERFLOW`` and the counters
     - ``test_ls_host.log_overflow``
     - ``log.overflow``
   * - ``irq_o`` follows ``IRQ_STATUS & IRQ_MASK`` one clock later, and
       ``IRQ_STATUS`` clears by writing 1
     - ``test_ls_host.interrupts``
     - ``irq.masked``
