Remote terminal test plan
=========================

The remote terminal ``ep_rt`` is verified at its ports, against its
interface specification. The cocotb tests in ``dv/rt/tests`` drive the
testbench top ``tb_ep_rt``, which holds one ``ep_rt`` behind a transceiver
delay of 50 ns on each bus. The tests play the host on the AXI4-Lite port,
a bus controller and a transmitting RT on both buses, and noise. Every word
that the block must receive is also fed to the Python transaction model in
``dv/rt/tb``, which gives the expected replies, message ends, log entries,
counters, registers, state rows and buffer contents. The block starts from a
random two-state value in every flop and the RAM, and the concurrent
assertions of the testbench top check the pin rules from the first reset on.

Testbench
---------

============================ =============================================================
File                         Contents
============================ =============================================================
``tb_ep_rt.sv``              clock, chip time, the block, the lines of both buses with the
                             transceiver delay, and the pin assertions (one transmitter at
                             a time, idle and driven pin levels, inhibit in reset, and
                             ``a_start_on_quiet_line``, no start while another sender's
                             signal has been at the bus's receive pins for the decoder's
                             input latency or longer)
``rt_model.py``              message model: commands for this RT, legality, RT-RT, the
                             sender of a broadcast RT-RT, superseding commands, replies and
                             their timing, status word, mode codes, busy, shutdown, the
                             outcome of each end, log entries, counters and interrupts
``rt_buffers.py``            buffer model: descriptors, single, ping-pong and circular
                             addresses, commit, lock and swap, state rows, and the RAM image
``rt_bus.py``                the bus controller, the transmitting RT and the noise source,
                             each able to put any word on either line with bad parity, a
                             Manchester error, a short bit count, a wrong or broken sync
                             or a gap, at an exact pin time and with jitter; the monitor
                             that decodes both transmit pins
``rt_bench.py``              bring-up, host access, and the comparison of each round of
                             traffic with the model
============================ =============================================================

A test runs in rounds. It configures the block and the model, schedules the
words of the round with the ``S`` of each word given in clocks, waits until
the lines are quiet, and then compares the transmissions at the pins (words,
bus, start within one clock of ``P + RESP_DELAY - 96``), the log entries, the
counters, ``LAST_COMMAND``, ``LAST_STATUS``, ``STATUS``, ``SYNC_DATA``,
``SYNC_TAG``, ``SELECTED_WORD``, ``IRQ_STATUS``, ``irq_o``, the ``sync_o``
pulses and the state rows of the descriptors in use with the model. Each test
also states the outcomes it means to provoke, so that a fault of the model
cannot hide a missing case.

The cover points are the model's counts of what the traffic reached, logged
at the end of every test: ``outcome.NAME`` for each outcome, ``mode.CODE.DIR.FORM``
for each mode code with T/R (``rx``, ``tx``) and form (``own``,
``broadcast``), ``subaddress.DIR.FORM``, ``illegal.forbidden`` and
``illegal.table``, ``rtrt.receive``, ``rtrt.receive_broadcast`` and
``rtrt.sender_of_broadcast``, and ``supersede.PHASE`` for the phases ``rx``,
``wait``, ``status``, ``tx_status``, ``tx_data`` and ``silent`` (a message
on a shut-down bus whose reply would have started).

Messages and buffers
--------------------

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Feature or corner case
     - Test
     - Cover point
   * - receive of 1 to 32 words into single buffers on both buses, with and
       without ``log_success``
     - ``test_rt_receive.receive_every_count_single``
     - ``subaddress.rx.own``, ``outcome.OK``
   * - broadcast receive stored without reply, BCR shown by transmit status
       word, ignored while ``BCAST_ENABLE`` is clear
     - ``test_rt_receive.receive_broadcast_then_status``
     - ``subaddress.rx.broadcast``
   * - command words with bad parity, a Manchester error, a data sync, a
       broken sync, another address, and while ``ENABLE`` is clear
     - ``test_rt_receive.receive_ignored_words``
     - none counted (no message starts)
   * - ping-pong receive with lock, a message that fails after writing part
       of the other buffer while locked, and unlock
     - ``test_rt_receive.receive_ping_pong_lock``
     - ``outcome.DATA_ERROR``
   * - circular receive wrapped more than twice, wrap count and data
       addresses
     - ``test_rt_receive.receive_circular_wraps``
     - ``subaddress.rx.own``
   * - transmit of 1 to 32 words from single buffers on both buses
     - ``test_rt_transmit.transmit_every_count_single``
     - ``subaddress.tx.own``
   * - ping-pong transmit with host swaps between messages
     - ``test_rt_transmit.transmit_ping_pong_swap``
     - ``subaddress.tx.own``
   * - circular transmit that wraps
     - ``test_rt_transmit.transmit_circular``
     - ``subaddress.tx.own``
   * - an extra data word at the reply start with ``RESP_DELAY`` of 320, 384
       and 768, a command for this RT in its place, and a data word after a
       mode code without data
     - ``test_rt_transmit.extra_word_at_reply_start``
     - ``outcome.WORD_COUNT``
   * - noise that forms no sync between ``P`` and the reply start
     - ``test_rt_transmit.late_reply_after_noise``
     - ``outcome.LATE_REPLY``
   * - trains of 3 to 5 pulses of 28 to 36 clocks, 90 to 170 clocks long,
       beginning 20 to 150 clocks before the reply start of mode code 19 at
       ``RESP_DELAY`` 768 and still on the line at that start. The reply
       starts only after the line is quiet. Every train goes idle within
       170 clocks of its onset, so the hold ends 19 clocks later and the
       reply starts within one sync decision time (193 clocks) of the onset
     - ``test_rt_transmit.reply_waits_for_a_quiet_line``
     - ``outcome.LATE_REPLY``
   * - another sender's command sync and one data bit on bus A, then the
       line stuck high or low for 80,000 to 120,000 clocks, on an idle bus
       and between ``P`` and the reply start of a transmit command on bus A,
       which ends as ``WORD_COUNT``. Commands on bus B before and after the
       response limit and on bus A after the line goes idle are served on
       time, and bus A's decoder ends the response at the limit
     - ``test_rt_stuck.other_sender_stuck_on_bus_a``
     - ``outcome.WORD_COUNT``
   * - a receive of 4 or 32 data words on bus A whose last word a line stuck
       high or low follows with no idle, the level continuing the last
       parity half or beginning with a crossing. The level lasts past
       ``End + 71``, so the last word is valid and stored, and bus A's
       decoder ends the response at the limit from the command's ``S``.
       With 4 words the status reply, ME clear, is held until the limit and
       starts on the stuck line within one clock of it, and the decoder's
       hold when it listens again 64 clocks after the reply lasts one sync
       decision time. With 32 words the limit falls while the level can
       still be a sync half, so a further word with a bit-count error ends
       the message as ``WORD_COUNT`` with no reply and nothing committed. A
       transmit status word mode code on bus B during the stuck line shows
       ME as the message left it
     - ``test_rt_stuck.receive_into_stuck_bus_a``
     - ``outcome.LATE_REPLY``, ``outcome.WORD_COUNT``
   * - a receive of 32 data words on bus A or B followed contiguously by
       one more data word, which the decoder delivers at its length limit
       with a bit-count error. The message ends as ``WORD_COUNT`` with no
       reply and stores nothing, a transmit status word mode code after it
       shows ME, and bus A's decoder ends the response at the limit
     - ``test_rt_stuck.receive_of_32_words_and_one_more``
     - ``outcome.WORD_COUNT``
   * - a ``LOCK`` write at every cycle from 20 before to 32 after the valid
       end of a ping-pong receive, then a further message while locked
     - ``test_rt_buffers.lock_swept_across_a_commit``
     - ``subaddress.rx.own``
   * - a message that fails after writing the other buffer while locked
       (parity, gap, superseding command, reset remote terminal in place of
       a data word), then the unlock
     - ``test_rt_buffers.failed_message_never_current``
     - ``supersede.rx``, ``outcome.WORD_COUNT``
   * - an unlock during a receive message that then ends valid, fails after
       a data word or is superseded before any
     - ``test_rt_buffers.unlock_during_a_message``
     - ``outcome.SUPERSEDED``
   * - a ping-pong transmit buffer refilled and swapped while a message
       sends it
     - ``test_rt_buffers.swap_never_during_a_message``
     - ``subaddress.tx.own``
   * - a ``swap_toggle`` write at every cycle from 16 before to 64 after the
       end of a ping-pong transmit command word, then every 16 cycles to past
       the reply start, with the buffer sent, ``current`` and
       ``swap_applied``
     - ``test_rt_modes.swap_swept_across_a_transmit_command``
     - ``subaddress.tx.own``
   * - an unlock at every cycle from 24 before to 40 after the valid end of
       a ping-pong receive while the other buffer holds a locked message
     - ``test_rt_modes.unlock_swept_across_a_commit``
     - ``subaddress.rx.own``
   * - a superseding command and reset remote terminal on the other bus,
       and reset remote terminal in place of a data word, in the middle of a
       single, ping-pong and circular message in each direction
     - ``test_rt_modes.interruptions_in_every_mode``
     - ``supersede.rx``, ``supersede.tx_data``, ``mode.8.tx.own``
   * - a descriptor rewritten (addresses, mode, swap) while its message
       runs, in each mode and direction
     - ``test_rt_modes.descriptor_rewritten_during_a_message``
     - ``subaddress.rx.own``, ``subaddress.tx.own``
   * - ``rst_ni`` while receiving data, while replying and just after a
       commit in ping-pong traffic with a lock held, ``LOCK`` and every
       state row after the post-reset pass, and the first messages after
       ``ENABLE``
     - ``test_rt_modes.reset_in_ping_pong_traffic``
     - ``subaddress.rx.own``, ``subaddress.tx.own``
   * - receive and transmit rings of 1, 8 and 16 words wrapped at least
       twice, with messages that end at the ring end or pass it twice, read
       by the host during each message
     - ``test_rt_rings.ring_wrapped_twice``
     - ``subaddress.rx.own``, ``subaddress.tx.own``
   * - random traffic with parity errors and superseding commands to
       subaddresses in all three modes while the host locks and reads the
       receive ping-pong buffers and swaps a transmit one; every locked read
       equals the model's current buffer, a whole message
     - ``test_rt_rings.host_never_reads_a_torn_buffer``
     - ``outcome.DATA_ERROR``, ``outcome.SUPERSEDED``
   * - host reads of a ping-pong current buffer, a transmit buffer and the
       registers while messages run on both buses
     - ``test_rt_host.host_reads_while_traffic_runs``
     - ``subaddress.rx.own``, ``subaddress.tx.own``

Errors, legality and mode codes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Feature or corner case
     - Test
     - Cover point
   * - every receive row of the error table on both buses: parity,
       Manchester and bit-count errors, a command sync for another RT, a
       command for this RT in place of a data word, too few and too many
       words, a gap, no data word at all
     - ``test_rt_receive.receive_error_table``
     - ``outcome.DATA_ERROR``, ``outcome.WORD_COUNT``
   * - every form that the standard forbids, with an empty table
     - ``test_rt_legality.forbidden_forms``
     - ``illegal.forbidden``
   * - a random sample of 48 table bits and the bits of every mode code,
       own and broadcast, on subaddresses 0 and 31
     - ``test_rt_legality.table_sample_and_every_mode_code``
     - ``illegal.table``
   * - a table write answered before the command applies to it
     - ``test_rt_legality.table_write_applies_to_next_command``
     - ``illegal.table``
   * - all 4,096 table bits, outside CI (``make -j8 rt-illegal-sweep``)
     - ``test_rt_legality.every_table_bit``
     - ``illegal.table``
   * - every mode code with T/R set and clear, own and broadcast, on
       subaddress 0 or 31, on either bus
     - ``test_rt_mode.mode_codes_every_form``
     - ``mode.CODE.DIR.FORM``, all 128
   * - transmit status word and transmit last command after a good, an
       errored, a broadcast and an illegal message
     - ``test_rt_mode.mode_status_and_last_command``
     - ``mode.2.tx.own``, ``mode.18.tx.own``
   * - synchronize with and without data, vector, BIT and selected words,
       own and broadcast
     - ``test_rt_mode.mode_synchronize_and_data_words``
     - ``mode.1.tx.broadcast``, ``mode.17.rx.broadcast``
   * - inhibit and override of the terminal flag, dynamic bus control with
       ``DBC_ACCEPT`` clear and set
     - ``test_rt_mode.mode_terminal_flag_and_bus_control``
     - ``mode.0.tx.own``, ``mode.6.tx.broadcast``
   * - reset remote terminal among receive and transmit messages on both
       buses, own and broadcast
     - ``test_rt_mode.mode_reset_remote_terminal_mid_traffic``
     - ``mode.8.tx.own``, ``mode.8.tx.broadcast``
   * - busy with subaddress, broadcast and mode code messages
     - ``test_rt_host.busy_and_mode_codes``
     - ``outcome.BUSY``
   * - transmitter shutdown, a receive, a transmit and a mode code on the
       shut-down bus, and the override, own and broadcast, for both buses
     - ``test_rt_host.shutdown_and_override``
     - ``outcome.SHUTDOWN``, ``mode.4.tx.broadcast``, ``mode.5.tx.own``

RT-RT and superseding commands
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Feature or corner case
     - Test
     - Cover point
   * - RT-RT receive of 1 to 32 words, own and broadcast, the transmitting
       RT answering 4 to 40 µs after ``P2``
     - ``test_rt_rtrt.rtrt_receive_good``
     - ``rtrt.receive``, ``rtrt.receive_broadcast``
   * - a transmitting RT that is silent, wrongly addressed, busy, in error,
       of data sync or bad parity, or whose data words are bad, gapped,
       short or long
     - ``test_rt_rtrt.rtrt_sender_faults``
     - ``outcome.NO_STATUS``, ``outcome.BAD_STATUS``
   * - the transmitting RT's status at ``Q`` and at ``Q + 1`` for
       ``RTRT_TIMEOUT`` from 256 to 8191
     - ``test_rt_rtrt.rtrt_decision_at_q``
     - ``outcome.NO_STATUS``
   * - broadcast RT-RT with this RT as sender, then transmit status word;
       a receive to another RT ahead of a transmit to this RT
     - ``test_rt_rtrt.broadcast_rtrt_as_sender``
     - ``rtrt.sender_of_broadcast``
   * - a second command to this RT, to 31, to a mode code and a receive
       command after a receive command
     - ``test_rt_rtrt.rtrt_status_of_sender_not_a_command``
     - ``outcome.WORD_COUNT``, ``outcome.DATA_ERROR``
   * - a command for this RT on the other bus while receiving, waiting to
       reply, waiting for the transmitting RT and transmitting the status
       or a data word
     - ``test_rt_supersede.supersede_every_phase``
     - ``supersede.rx``, ``supersede.wait``, ``supersede.status``,
       ``supersede.tx_status``, ``supersede.tx_data``
   * - commands for this RT from both decoders in one cycle
     - ``test_rt_supersede.supersede_both_buses_same_cycle``
     - ``outcome.SUPERSEDED``
   * - commands for this RT on both buses delivered 1 to 8 clocks apart,
       each bus first in turn
     - ``test_rt_meet.commands_on_both_buses_clocks_apart``
     - ``supersede.wait``
   * - a command on the good bus 1,000 clocks before and 300 clocks after a
       message on a shut-down bus would have ended, transmit and receive
     - ``test_rt_meet.end_on_a_shut_down_bus``
     - ``supersede.silent``, ``outcome.SHUTDOWN``
   * - a receive superseded by a receive on the other bus, which a transmit
       supersedes 1 to 12 clocks later while the host reads the RAM, then
       an ordinary receive to the superseded subaddress
     - ``test_rt_meet.superseded_before_its_start_is_sent``
     - ``supersede.rx``
   * - the abort swept over the status word and every data word of a reply
     - ``test_rt_supersede.supersede_abort_clocks``
     - ``supersede.tx_status``, ``supersede.tx_data``

Host, reset and straps
----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Feature or corner case
     - Test
     - Cover point
   * - reset values, read-write masks, range checks, read-only registers,
       strobes, unlisted offsets, both windows, refused state-row writes,
       and the ``VERSION`` fields (major 1, minor 0, bits 31:16 zero)
     - ``test_rt_host.registers_reset_and_access``
     - none
   * - counters of every class and their clear, the ``LOG`` and
       ``OVERFLOW`` causes, the mask and ``irq_o``, a full log
     - ``test_rt_host.counters_interrupts_and_log``
     - ``outcome.ILLEGAL``, ``outcome.DATA_ERROR``
   * - a fail-safe trip during a reply on either bus, with each encoder's
       fail-safe input forced to 3,000 clocks, and the reply after the
       release
     - ``test_rt_host.failsafe_trip``
     - ``outcome.FAILSAFE``
   * - ``SYNC_TAG_HI`` after reset, and the high half latched by a
       ``SYNC_TAG_LO`` read while a synchronize mode code moves the tag
       across a 2^32 boundary
     - ``test_rt_host.sync_tag_high_half_latched``
     - ``mode.1.tx.own``
   * - ``ENABLE`` cleared during a reply, and commands while it is clear
     - ``test_rt_host.enable_cleared_mid_message``
     - ``outcome.DISABLED``
   * - straps changing during reset and before ``ENABLE``, and commands to
       the old, live and latched addresses
     - ``test_rt_reset.straps_change_before_enable``
     - ``mode.2.tx.own``
   * - ``ENABLE`` refused for even strap parity, address 31 and during the
       post-reset pass
     - ``test_rt_reset.refused_straps``
     - none
   * - ``rst_ni`` during a reply, registers, RAM and state rows after it, and
       the first ping-pong message after ``ENABLE``
     - ``test_rt_reset.reset_in_mid_message``
     - ``subaddress.rx.own``
   * - a write and a read from the first cycle after reset, and ``ENABLE``
       in that cycle
     - ``test_rt_reset.access_in_first_cycle_after_reset``
     - none
   * - one of the reads and writes presented back to back, cut by
       ``rst_ni`` low for 2 to 4 clocks while it waits for its ready,
       the master dropping its valids and readies as ``rst_ni`` falls. No
       assertion fires, the accesses answered before the reset are right,
       and the first read and write after it are served with one handshake
       on each channel they use
     - ``test_rt_reset.host_access_cut_by_reset``
     - none

No legal reply reaches the fail-safe time (33 words last 42,240 clocks, the
fail-safe 43,520), so the trip test forces a shorter fail-safe into both
encoders through the hierarchy.

Measurements
------------

Each measurement is printed by its test as one line that starts with
``RESULT``, and the test fails when the target is missed.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Measurement
     - Test
     - Target
   * - ``R - P`` against ``RESP_DELAY`` from 320 to 768 for eight command
       forms
     - ``test_rt_timing.response_time_sweep``
     - within one clock
   * - clocks from the superseding word leaving the other bus's decoder to
       idle pins
     - ``test_rt_supersede.supersede_abort_clocks``
     - at most two
   * - RT-RT decision at ``Q`` and ``Q + 1``
     - ``test_rt_rtrt.rtrt_decision_at_q``
     - exact to one clock
   * - words with every zero crossing moved by up to 120 ns
     - ``test_rt_jitter.jitter_receive``
     - no word error
   * - clocks from ``S`` of the sync that began a response on a stuck bus A
       to the end of its decoder's hold and receiving
     - ``test_rt_stuck.other_sender_stuck_on_bus_a``,
       ``test_rt_stuck.receive_into_stuck_bus_a``
     - 42,271

The delivery cycle of the superseding word is read at ``word_valid_o`` of
the block's decoder through the hierarchy, and the end of a response at the
limit at its ``hold_o`` and ``receiving_o``, for those measurements only.

Random regression
-----------------

``test_rt_random.random_traffic`` runs rounds of constrained-random traffic
against the same model and with the same comparison as the directed tests.
A round holds 2 to 6 messages, each on a bus drawn at random, and the next
message starts 300 to 2,500 clocks (one in ten up to 12,000) after the
latest end that the test computes for the previous one from the legality
table, busy, ``RESP_DELAY`` and ``RTRT_TIMEOUT`` it has set. After every
round the receive buffers of all subaddresses in use are read back and
compared word by word, and at the end of the run every transmit buffer too.
The terminal's address, the transmitting RT's and a third RT's are drawn per
seed, and subaddresses 1 to 10 get random descriptors in every mode.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Stimulus
     - Drawn forms
   * - messages
     - receive and transmit at word counts 1 to 32, broadcast receive and
       the forbidden broadcast transmit, all 32 mode codes with either T/R
       on subaddress 0 or 31, own and broadcast, commands whose table bit
       is set, RT-RT with this RT as receiver (own and broadcast) and as
       sender (after a receive to another RT or to 31), and commands to
       another RT with data words
   * - bus faults
     - parity and Manchester errors in the command or a data word, a short
       bit count in the last word, one word too few or one or two too many,
       a gap of 64 to 600 clocks before a data word, a command sync in
       place of a data word, a command for this RT in place of a data word
       or right after the last one
   * - transmitting RT
     - silent, wrongly addressed, of data sync, bad parity, busy or message
       error set, a bad or gapped data word, one word short or long, and
       status at ``Q``, at ``Q + 1`` or 200 to 2,000 clocks after ``Q``
   * - superseding commands
     - a message for this RT on the other bus at a random point of a
       message without faults, a third of them 70 to 200 clocks into the
       reply
   * - noise
     - a steady level of 30 to 70 clocks from 20 to 28 clocks before the
       reply start (late reply), a burst that starts at least 100 clocks
       after ``P`` and ends at least 140 clocks before the reply start
       (reply on time), or a burst on the other, idle bus
   * - host between messages
     - ``LOCK``, descriptor rewrites, new data in both buffers of a
       ping-pong transmit subaddress and its swap toggle, table bits,
       ``STATUS_BITS`` (busy, service request, subsystem and terminal flag),
       ``CTRL`` with the broadcast and dynamic bus control bits, ``ENABLE``
       cleared for one message, counter and interrupt clears, and reads
   * - host within messages
     - ``LOCK`` during a receive, ``ENABLE`` cleared while waiting to reply
       or during the reply, and back-to-back register and RAM reads through
       a whole round
   * - between rounds
     - ``RESP_DELAY`` from 320 to 768, ``RTRT_TIMEOUT`` from 256 to 4,000,
       ``VECTOR``, ``BIT_WORD``, ``IRQ_MASK``, and a 16-entry log that is
       not read for some rounds so that it overflows
   * - reset
     - ``rst_ni`` for 3 to 30 clocks at a random point of one round in
       twelve, and an ``ID`` read in the first cycle after it

Where the specification leaves the order of two events free, or where the
model's event order rests on the decoder's hand-over time, which is not a
figure of the specification, the stimulus keeps out of the window instead
of accepting both outcomes. A superseding command is handed over at least
110 clocks before and 180 clocks after every word hand-over of the message
(taken both at ``S + 1200`` and 64 clocks earlier), ``P``, the reply start
and the reply end. Host writes between messages answer after the latest end
and before the next command. A ``LOCK`` write during a receive answers
after the first 128 clocks of the message and at least 200 clocks before
its end. ``ENABLE`` is cleared at least 150 clocks away from ``P``, the
reply start and the reply end.

In a round with a reset, the transmissions, ends and log entries before
the reset are not compared. The test waits until the round's words have
left the lines, compares the registers, log index and state rows with a
restarted model, writes new data to every buffer and sets its registers
again. Fail-safe trips and jitter are not part of the random traffic.

The test logs one ``RESULT random`` line with the messages run and the
mismatches, the outcomes reached, and a count of each stimulus kind next to
the model's cover points.

The runs below were made on the block as it stands in this tree.

.. list-table::
   :header-rows: 1
   :widths: 40 20 15 25

   * - Run
     - Seeds
     - Messages
     - Result
   * - ``make test-rt-random``
     - 11, 23, 37, 20 rounds each
     - 223
     - 3 passed, no mismatch, 226 s of processor time
   * - ``make rt-soak SOAK_SEEDS=8 SOAK_FIRST=3000``
     - 3000 to 3007, 30 rounds each
     - 1,124
     - 8 passed, no mismatch
   * - ``make rt-soak SOAK_SEEDS=8 SOAK_FIRST=3008``
     - 3008 to 3015, 30 rounds each
     - 1,000
     - 5 passed; 3010, 3013 and 3015 failed on the design's
       ``EndNeedsCommand_A``, ``OpenBounded_A`` and ``OverlapShort_A``
       assertions, with no mismatch against the model
   * - ``make rt-soak-<seed>`` for each seed
     - 4004, 4013 and 4015, 30 rounds each
     - 411
     - 3 passed, no mismatch, after the two model fixes listed below

Each case that the random regression finds is kept as a directed test in
``test_rt_found``, which ``make test-rt-found`` runs.

.. list-table::
   :header-rows: 1
   :widths: 45 35 20

   * - Case
     - Test
     - State
   * - a broadcast receive superseded by a mode code on the other bus,
       whose reply the contiguous transmit command for this RT cuts in
       turn; the design's end and open-message assertions fail after the
       transmit ends, while every compared result matches the model
     - ``test_rt_found.broadcast_receive_superseded_before_its_transmit_command``
     - fixed: the top level's end accounting counted a dropped receive
       that the other bus had already ended
   * - line activity that forms no sync, from 8 clocks after the end of a
       transmit command for 34 clocks; the command is dropped with no
       reply, log entry or count, where the model held and then sent the
       reply on time
     - ``test_rt_found.activity_just_after_a_transmit_command``
     - specification: a word not followed by a quarter bit of quiet line
       has a bit-count error; the model and the test follow it, and the
       test also runs the activity 40 clocks after the end, where the
       reply is held and sent on time
   * - an RT-RT receive whose transmitting RT stays silent, and a
       counter clear or an ``ENABLE`` clear answered about 300 clocks
       after ``Q``; the block ends the message as ``NO_STATUS`` at ``Q``,
       where the model ended it a hand-over time later, after the host
       write
     - ``test_rt_found.host_write_just_after_the_rtrt_decision_point``
     - model: it now ends the message at ``Q`` once no word with
       ``S <= Q`` is still to come
   * - a circular receive ring shrunk from 32 to 4 words with the
       pointer at 26, then a receive that ends in a data error; the block
       leaves the stored pointer at 26, where the model had reduced it to
       2 at the message start
     - ``test_rt_found.failed_receive_on_a_shrunk_ring``
     - model: it now takes the pointer modulo the ring size only where it
       uses it; a valid receive after that advances from the reduced
       pointer, in both

``make test-rt-found`` runs in CI. A transmit mode code logs the data word
taken at validation in ``second`` even when its reply is cut, as the
specification states, and the model expects that word.

Running
-------

``make test-rt-<module>`` runs one module in ``build/rt_tb/<module>``, and
``make test`` runs them all in parallel with the bus controller's. ``SEED``
sets the random start state and the tests' random choices.
``make test-rt-random`` runs the random regression for the fixed seeds
11, 23 and 37 with 20 rounds each, as CI does, in
``build/rt_tb/random_<seed>``. ``make rt-soak`` runs it outside CI for
``SOAK_SEEDS`` seeds from ``SOAK_FIRST`` (default 20 from 1000) with
``SOAK_ROUNDS`` rounds (default 30), ``SOAK_JOBS`` at a time (default 2),
in ``build/rt_soak/<seed>``. It prints the seeds, messages and mismatches
and fails on any failed or missing seed.
``make -j8 rt-illegal-sweep`` runs the sweep of all table bits in eight
shares of 512, in ``build/rt_tb/illegal_sweep_<share>``. It is not part of
CI.

Each module runs once in ``make ci``, on the team's simulator, and the
coverage run of the next section is made at each release and closure rather
than in CI. The cost of a simulated clock of ``tb_ep_rt`` on both simulators,
and its cause, are given in the bus controller's test plan
(``doc/testplan.rst``, section "Testbench speed").

Coverage
--------

``make coverage-rt`` (``dv/rt/coverage.mk``) builds ``tb_ep_rt`` under
Verilator with line and branch coverage, assertions and timing on, runs every
module of ``RT_TB_MODULES`` (with ``closure``, which ``dv/rt/closure.mk``
adds) on ``RT_COV_JOBS`` jobs, the machine's cores by default, with the
regression's seed, and merges the coverage data in ``build/cov_rt``. It counts the line and branch
points of ``rtl/rt/`` after the exclusions of ``dv/coverage/rt_exclusions.txt``,
each of which gives its reason, and reports the points of ``rtl/common/``
apart, without a goal. The cover points are the counts that the tests log,
and every name that the plan gives in full must be reached. The placeholders
``NAME``, ``CODE``, ``DIR``, ``FORM`` and ``PHASE`` of a name
(``mode.CODE.DIR.FORM``) stand for every value, and the number of names
reached for each such name is listed. The target fails when a
module fails or leaves no data, when fewer than 90 % of the points of
``rtl/rt/`` are reached, when an exclusion matches no point, or when a cover
point is never reached. It writes ``build/cov_rt/summary.txt``, with the
figures per file and every point not reached, and annotated sources in
``build/cov_rt/annotated``.

One run on seed 1 and two jobs gave these figures. The machine was shared
with other runs.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measure
     - Result
   * - line and branch points of ``rtl/rt/``, after the listed exclusions
     - 602 of 608 (99.0 %), against a goal of 90 %
   * - line and branch points of ``rtl/common/``, after the listed exclusions
     - 341 of 361 (94.5 %)
   * - cover points of the test plan
     - 155 of 155, with all 12 outcomes, all 128 mode code forms and all
       6 superseding phases
   * - cover properties of the RTL units
     - 58 of 84
   * - test modules run
     - 15 of 15, all passed
   * - wall time on two jobs
     - about 14 minutes

Three exclusions are state defaults of full or never-taken encodings, one is
the encoder's fail-safe count of 0, which the block's constant input never
gives, and one is a timer armed after its target. The nearest target of a
timer is ``S + 1055 + RESP_DELAY``, at least ``S + 1375``, while a timer is
armed when its word or command is handed over, about ``S + 1200`` plus a
look-up of a few clocks, and ``chip_time_i`` counts every clock. The default
of the command unit's state case stays counted, because its line text also
matches the default of the mode code case, which is reached.

The module ``test_rt_closure`` (``make test-rt-closure``) was written for the
points that the other modules left. ``enable_cleared_around_the_hand_over``
reaches ``DISABLED`` at the hand-over of a command, and
``superseded_during_an_illegal_receive`` keeps ``ILLEGAL`` when a superseding
command freezes an illegal message. These points of ``rtl/rt/`` are still not
reached.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Reason
   * - ``ep_rt_buf.sv``, the end of a receive waiting for its last RAM write
     - the last word is written a few clocks after it passes, and the end
       follows it by a whole word or more; host reads at full rate across
       receive ends of 1 to 8 words did not reach it
   * - ``ep_rt_cmd.sv``, the state default
     - its four states fill two bits, and the exclusion format cannot name
       the line
   * - ``ep_rt_msg_end.sv``, a second end queued behind one not yet taken
     - reached by ``seven_ends_under_log_restarts`` only while a stream of
       ``LOG_BASE`` writes could hold the log writer; since the writer's
       restart was fixed no test reaches it, which is why mutant row 2 is
       waived
   * - ``ep_rt_msg_phase.sv``, a data word that is not contiguous
     - a gap before a data word lets the line go idle, which ends the message
       first; gaps of 20 to 200 clocks were run, and a sync whose first half
       is stretched with no idle line, which the testbench's bus driver does
       not form, is the stimulus left
   * - ``ep_rt_msg_phase.sv``, the transmitting RT's status sync after ``Q``
       before the timer decides
     - the decision comes one sync confirmation time after ``Q``, so a
       status with ``S`` from ``Q + 1`` to ``Q + 12`` was confirmed after the
       timer fired
   * - ``ep_rt_msg_xfer.sv``, a start withdrawn while the previous message
       still ends
     - the buffer manager ends a message in fewer clocks than the command
       unit looks up the next command; a transmit superseding a receive 1 to
       40 clocks after its command, with and without host reads, did not
       reach it

The points of ``rtl/common/`` not reached are in the decoder (the pending
crossing, the clamped and deferred grid corrections and the held crossing)
and the encoder (the frame tick and the gap clamp).

Mutants
-------

The remote terminal's 30 mutant rows are in ``dv/mutants/rt_mutants.tsv``,
and ``make mutants-rt-ci`` runs every one of them in CI
(``RT_MUTANT_OPEN`` in ``dv/rt/mutants.mk`` is empty). A row is killed by the
test case it names, or proved equivalent by the harness that
``dv/mutants/rt_equivalent.tsv`` names, or waived with its reason in
``dv/mutants/rt_waived.tsv``. Row 2 is waived. The rows that no
earlier test settled are these.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Row
     - Fault
     - Settled by
   * - 2
     - ``ep_rt_msg_end``, an end taken without the log writer's ready
     - waived: killed by ``test_rt_closure.five_ends_under_log_restarts``
       until the log writer's restart was fixed, and survives every test
       since
   * - 13
     - ``ep_rt_cmd``, the later of two waiting commands served first
     - proof ``rt_proofs/m13.sv``, both units with equal outputs
   * - 18
     - ``ep_rt_msg``, the reset value of ``status_parity_q``
     - proof ``rt_proofs/m18.sv``, the mutated engine idle until its first
       validated command
   * - 26, 28
     - ``ep_rt_msg_xfer``, the withdrawal of a start not yet sent
     - ``test_rt_closure.enable_cleared_around_the_hand_over``

Before the log writer's fix, one run of ``make mutants-rt-ci`` on two jobs
gave 30 of 30 rows passed, 28 killed by their cases and 2 proved equivalent.
After it, row 2 survives its case and is waived.

The proof of row 13 assumes that a decoder delivers at most one word in any
64 clocks and that the arbiter grants the command unit within four clocks and
answers a read two clocks after its grant. These rules were read from the
decoder and ``ep_host_arb`` and are not proved. The proof of row 18 shows a
property of the mutated engine only. That the register is read in the
transmit phase alone, and cleared at every validation, was read from the RTL.

The waiver of row 2 had held that the log writer's queue never fills. A host
that writes ``LOG_BASE`` every third clock restarts the writer before it
finishes an entry, so the queue fills after four ends. With seven ends the
block lost one. A restart now sends an entry under way back to row 0 of the
new ring, and ``seven_ends_under_log_restarts`` passes in CI. An entry then
needs only two grants between restarts, so the writer's queue of four no
longer fills, and row 2, which takes an end without the writer's ready,
survives both cases. No proof of row 2 was run.
