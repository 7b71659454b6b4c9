Test plan
=========

Epernay-BC is verified at its ports. The cocotb tests in ``dv/tests`` drive
the testbench top ``tb_ep_bc`` (one block) or ``tb_ep_bc4`` (four blocks on
one chip time and one sync strobe), play the host on the AXI4-Lite port and
the remote terminals on both buses, and compare everything the block does
with the Python transaction model in ``dv/tb``. The three invariants of the
requirements are checked in every test, by concurrent assertions at the pins
of the testbench top and by the tests' own comparisons. The regression runs
on the team's simulator. Line, branch and cover point coverage is measured by
running the same tests under Verilator.

Each row below names a feature or corner case of the requirements or of the
interface specification, the test that exercises and checks it, and the cover
point that shows the case was reached. A test is named as module and
function. A cover point named ``c_...`` is a cover property, and a name such
as ``attempt_cg.unicast`` is a coverpoint or cross of a covergroup, every bin
of which must be reached. The cover points are in
``dv/coverage/ep_bc_cover.sv``, which the coverage build binds into every
``ep_bc``.

Transfers and responses
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Feature or corner case
     - Test
     - Cover point
   * - every transfer type and broadcast form to good RTs, preferred bus A
       and then B
     - ``test_transfers.every_transfer_type_to_good_rts_on_both_buses``
     - ``attempt_cg.unicast_type``, ``attempt_cg.silent_type``,
       ``bus_cg.first_bus``
   * - BC-RT of 1 to 32 words at their offsets on bus A
     - ``test_bc_rt.bc_rt_every_length_scheduled_on_bus_a``
     - ``attempt_cg.unicast_outcome``
   * - every faulty reply (mute, busy, message error, trailing data, wrong
       address, data sync, parity, Manchester, bit count, word count, late,
       outside ``RESP_MIN`` and ``RESP_MAX``, wrong bus, broken sync) on both
       buses
     - ``test_transfers.faulty_rt_replies_on_both_buses``
     - ``attempt_cg.unicast``, ``word_cg``
   * - busy and message error on every transfer type, alone and followed by
       data, under retrying and non-retrying policies
     - ``test_corners.busy_and_message_error_on_every_transfer_type``
     - ``attempt_cg.unicast``, ``attempt_cg.broadcast_rt_rt``
   * - a word in the silent window of a broadcast BC-RT, mode code and mode
       code with data, at and after ``D``, retried under a format trigger
     - ``test_closure.word_in_the_silent_window_of_a_broadcast``
     - ``attempt_cg.broadcast_silent``, ``attempt_cg.silent_outcome``
   * - the response time reported for a word in a silent window
     - ``test_closure.response_time_of_a_word_in_a_silent_window``
     - ``attempt_cg.silent_outcome``
   * - a broadcast RT-RT whose transmitting RT is silent or late, and a mode
       code with BC data to a silent or late RT
     - ``test_closure.silent_rts_after_broadcast_rt_rt_and_mode_code_with_data``
     - ``attempt_cg.broadcast_rt_rt``, ``attempt_cg.unicast``
   * - the retry after a late transmitting RT of a broadcast RT-RT
     - ``test_closure.late_sender_of_a_broadcast_rt_rt_holds_the_retry``
     - ``event_cg.code.late_response``
   * - a response of 64 and 72 words to an RT-BC of 32
     - ``test_closure.response_longer_than_the_word_counter``
     - ``attempt_cg.unicast_outcome``
   * - a response with one data word too many to an RT-BC of 32, and an
       RT-RT of 32 whose transmitting RT sends 33, from RTs at the nominal
       rate and 0.1 % slow. The extra word meets the decoder's length limit,
       each message ends as ``FORMAT``, and only the RT that sent the words
       is charged with a fault
     - ``test_closure.response_one_data_word_over_the_count``
     - ``attempt_cg.unicast_outcome``
   * - two responses on the other bus in one attempt under a long ``TIMEOUT``
     - ``test_closure.second_response_on_the_other_bus_in_one_attempt``
     - ``event_cg.code.wrong_bus``
   * - mode codes 2 and 18 complete with a retained message error or busy
     - ``test_corners.mode_codes_2_and_18_complete_with_retained_errors``
     - ``c_retained_status_mode``
   * - a response on the wrong bus
     - ``test_corners.wrong_bus_responses_during_retries``
     - ``event_cg.code.wrong_bus``
   * - response time swept clock by clock across ``RESP_MIN``, ``RESP_MAX``
       and ``D``
     - ``test_corners.response_time_swept_clock_by_clock``
     - ``c_status_on_deadline``, ``c_status_after_deadline``
   * - RT-RT whose transmitting RT is silent while the receiving RT answers
     - ``test_transfers.rt_rt_silent_sender_receiver_answers``
     - ``event_cg.code.unexpected``
   * - RT-RT whose transmitting RT answers outside its window or past ``D``
     - ``test_corners.rt_rt_sender_outside_window_receiver_answers``,
       ``test_corners.rt_rt_sender_past_timeout_receiver_answers``
     - ``event_cg.code.late_response``
   * - invalid descriptors end with no bus activity
     - ``test_transfers.descriptor_errors_end_without_bus_activity``
     - ``end_cg.scheduled.desc_error``, ``end_cg.aperiodic.desc_error``,
       ``end_cg.attempts.none``
   * - ping-pong buffers and tagged receive buffers
     - ``test_transfers.ping_pong_and_tagged_buffers``
     - ``end_cg.ping_pong``, ``c_tagged_receive``
   * - replies with ±120 ns zero-crossing jitter, and glitches of 1 to 3
       clocks
     - ``test_transfers.jittered_replies_and_short_glitches``
     - ``word_cg.parity``
   * - transmitter fail-safe trip, and the longest BC-RT under the minimum
       ``FAILSAFE``
     - ``test_corners.failsafe_trip_on_a_long_bc_rt``,
       ``test_corners.failsafe_minimum_lets_the_longest_bc_rt_through``
     - ``attempt_cg.transmitter_fault``, ``event_cg.code.failsafe_trip``

The descriptor error test queues scheduled entries only. An aperiodic entry
with an invalid descriptor is reached in ``test_host``, which does not check
it. The fail-safe cannot trip from a fault-free sequencer, because 33 words last
42,240 clocks and ``FAILSAFE`` is at least 43,520. The trip test therefore
forces a shorter fail-safe into the timing configuration.

No RT answers a broadcast, so the silent window tests put the words on the
bus themselves. A word whose sync begins within 64 clocks of the end of the
block's last word falls in the receiver's echo blanking and is not heard,
so these words come at least 220 clocks after ``P``.

Retry and bus choice
--------------------

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Feature or corner case
     - Test
     - Cover point
   * - a retry on the alternate bus starts within one clock of ``D + GAP``
     - ``test_retry.alternate_bus_retry_starts_at_timeout_plus_gap``
     - ``bus_cg.retry_bus``, ``bus_cg.retry_switch``
   * - each trigger set and clear, both orders, forced bus and eight attempts
     - ``test_retry.retry_policies_orders_and_triggers``
     - ``bus_cg.retry_order``, ``bus_cg.retry_cause``,
       ``bus_cg.forced_retry``, ``end_cg.attempts``
   * - a status sync one clock before, on and one clock after ``D``
     - ``test_retry.status_sync_on_the_timeout_cycle``
     - ``c_status_on_deadline``, ``c_status_after_deadline``
   * - noise with no sync on the failed bus across the retry start
     - ``test_retry.noise_on_failed_bus_leaves_retry_at_timeout_plus_gap``
     - ``c_noise_releases_hold``
   * - late response onsets swept around the retry start
     - ``test_retry.late_response_onsets_swept_around_retry_start``
     - ``event_cg.code.late_response``, ``event_cg.code.attempt_failed``
   * - three pulses of 24 to 40 clocks running into a status that no
       attempt asked for, its sync beginning 170 clocks before a scheduled
       start, on the start's bus and on the other, hold the start until
       ``GAP`` after that word's End
     - ``test_corners.start_held_by_a_status_behind_short_pulses``
     - ``event_cg.code.late_response``
   * - a command sync and one data bit on bus B, then the line held high or
       low for 80,000 to 120,000 clocks or to the end of the test, and a
       message forced on bus A pushed 1,500 clocks after the sync begins.
       The start on bus A comes at ``S + 42,272`` of that sync, when the
       decoder ends the response, and a message queued behind it starts
       ``GAP`` after its status
     - ``test_corners.start_after_a_response_cut_at_its_length_limit``,
       ``test_corners.starts_beside_a_transmitter_that_fails_on``
     - ``event_cg.code.late_response``, ``c_aperiodic_frames_stopped``
   * - the same held line on bus B with a message that prefers bus B and
       retries once on the alternate bus. The first attempt starts on bus B
       at ``S + 42,272`` and goes unanswered, and the retry on bus A starts
       within one clock of ``D + GAP`` and completes
     - ``test_retry.retry_on_bus_a_after_a_response_cut_on_bus_b``
     - ``bus_cg.retry_switch``, ``bus_cg.retry_cause``
   * - a status or last data word cut 0 to 16 bits after its sync, retried
       or with a message queued behind, at ``GAP`` of 200, 600 and 1000. The
       next start is at ``S + 1184 + GAP`` and never less than ``GAP`` after
       the line goes idle
     - ``test_retry.gap_after_a_response_cut_short``
     - ``word_cg.bit_count``, ``bus_cg.retry_cause``
   * - a window with no response decided at ``D + 82`` for every
       ``TIMEOUT``, from 0 to 4095
     - ``test_retry.no_response_end_tagged_alike_for_every_timeout``
     - none, because the test compares log tags
   * - retries after a silent RT with ``TIMEOUT`` from 0 to 33, where the
       end of the last word can come after ``D``
     - ``test_retry.retry_after_silence_starts_at_gap_release_for_short_timeouts``,
       ``test_retry.retry_after_late_sender_and_silent_receiver_for_short_timeouts``
     - none, because the tests measure start times

Bus health
----------

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Feature or corner case
     - Test
     - Cover point
   * - demotion after ``DEMOTE_N`` faults, restoration after ``RESTORE_M``
       good transfers, RT-RT avoiding a bus demoted for either RT, host
       restore
     - ``test_health.demotion_and_restoration_with_hysteresis``
     - ``event_cg.code.demoted``, ``event_cg.code.restored``,
       ``bus_cg.first_bus_choice``, ``c_host_restore``
   * - back-to-back messages to one RT crossing ``DEMOTE_N``
     - ``test_health.demote_n_crossing_back_to_back``
     - ``bus_cg.first_bus_choice``
   * - ``DEMOTE_N`` lowered below a live consecutive count
     - ``test_health.threshold_lowered_below_live_count``
     - ``event_cg.code.demoted``
   * - snapshots racing updates of the same entry
     - ``test_health.snapshots_racing_updates``
     - ``c_snapshot_meets_update``
   * - ``consecutive`` and ``good_streak`` held at 255 after 256 faults and
       256 good transfers
     - ``test_closure.health_counts_saturate``
     - ``event_cg.code.attempt_failed``

``failures`` reaches its limit of 0xFFFF only after 65,535 faults of one RT
on one bus, about 150 million clocks, and no test runs that long.

Frame scheduler
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Feature or corner case
     - Test
     - Cover point
   * - scheduled starts within one clock of ``T0 + offset`` over random
       schedules, offset 0 included, with ``MINOR_COUNT`` not a power of two
     - ``test_sched.scheduled_starts_on_time_over_random_schedules``
     - ``c_offset_zero_start``, ``c_next_frame_entry``
   * - a sync strobe mid-message, with skips, overrun and late starts
     - ``test_sched.sync_strobe_mid_message``
     - ``c_tick_mid_message``, ``c_tick_while_transmitting``,
       ``event_cg.code.frame_overrun``, ``event_cg.code.late_start``,
       ``end_cg.scheduled.skipped``
   * - the tick swept across the hold and the start cycle, so that a
       withdrawal meets a start
     - ``test_sched.tick_swept_across_hold_and_start``
     - ``c_withdraw_meets_start``
   * - ``ENABLE`` cleared across the hold and the start cycle
     - ``test_sched.enable_clear_swept_across_hold_and_start``
     - ``c_enable_clear_skips``
   * - ``ENABLE`` cleared with the next frame's entry armed, waiting behind
       a long message, or being offered, and across the tick of an empty
       frame
     - ``test_closure.enable_cleared_with_the_next_frame_captured``,
       ``test_closure.enable_clear_swept_across_the_offer_of_the_next_frame``,
       ``test_closure.enable_clear_swept_across_an_empty_frame_tick``
     - ``c_next_frame_entry``
   * - ``ENABLE`` cleared late in a frame whose next frame begins with an
       entry that has a descriptor error. At offset 30 the entry was
       accepted early and ended as ``DESC_ERROR`` right after the last
       entry of the frame, and at offset 3000 it is dropped. No end follows
       the clear
     - ``test_sched.enable_clear_with_a_descriptor_error_captured_ahead``
     - ``end_cg.scheduled.desc_error``, ``c_next_frame_entry``
   * - ``ENABLE`` cleared while the last message of a frame runs, or after
       it has ended while the next frame's entry at offset 0 is accepted
       early, then set again with ``START_TIME`` after that entry's row was
       rewritten. The captured or accepted entry never starts or ends, and
       the new frames start every entry once at ``T0 + offset``
     - ``test_sched.enable_clear_drops_the_entry_captured_ahead``,
       ``test_sched.enable_clear_drops_the_entry_accepted_early``
     - ``c_next_frame_entry``
   * - ``ENABLE`` cleared and set again while a message runs with entries of
       its frame behind it
     - ``test_closure.enable_cleared_and_set_again_while_a_message_runs``
     - ``end_cg.scheduled.skipped``, ``c_frames_begin``
   * - ``ENABLE`` cleared, set again with a later ``START_TIME`` and cleared
       once more while one 32-word message spans the restart, the second
       clear at four points of the restarted frame 0. Each entry of that
       frame is skipped once, after the message, and frames 1 and 2 end
       nothing
     - ``test_sched.enable_cleared_again_after_a_restart_inside_one_message``
     - ``end_cg.scheduled.skipped``, ``c_frames_begin``
   * - ``ENABLE`` cleared and set twice while one message spans both
       restarts, then cleared in the last frame 0 or in frame 1. Only the
       entries of the frame the last tick began are skipped
     - ``test_sched.enable_cleared_after_two_restarts_inside_one_message``
     - ``end_cg.scheduled.skipped``, ``c_frames_begin``
   * - a tick 300 or 700 clocks before ``MINOR_PERIOD`` with the next
       frame's first entry at offset 0 to 40: the entry is accepted before
       the tick and starts within one clock of ``T0 + offset``, with no
       ``LATE_START``
     - ``test_sched.early_tick_before_a_short_offset``
     - ``c_next_frame_entry``
   * - ``MINOR_PERIOD`` 20,000 and ``MINOR_COUNT`` 4, one transmit-status
       mode code a frame at offset 0 to 6, and three ticks in four 64 to
       8,000 clocks before ``MINOR_PERIOD``: every start within one clock of
       ``T0 + offset``, with no ``LATE_START``
     - ``test_sched.early_ticks_before_transmit_status_at_short_offsets``
     - ``c_next_frame_entry``, ``c_offset_zero_start``
   * - the first tick swept across the ``ENABLE`` write
     - ``test_closure.first_tick_swept_across_the_enable_write``
     - ``c_frames_begin``
   * - an overrun while four entries of the frame wait behind the message
     - ``test_closure.overrun_with_the_lookahead_inside_the_frame``
     - ``event_cg.code.frame_overrun``, ``c_tick_mid_message``
   * - a tick that withdraws the entries of the frame it ends, placed from
       20 clocks before to 60 after the End of a 32-word RT-BC that ran
       across the previous tick while that frame's skip ends still pass.
       ``FRAME_OVERRUN`` must be logged and counted for the frame each time
       (listed as a known failure)
     - ``test_sched.overrun_logged_while_the_earlier_frames_skip_ends_pass``
     - ``event_cg.code.frame_overrun``
   * - entries out of order and at equal offsets
     - ``test_sched.out_of_order_and_equal_offsets``
     - ``event_cg.code.out_of_order``
   * - an out-of-order entry behind a 32-word RT-BC that runs past the
       next two ticks, also with early ticks. Each instance that has not
       started ends as ``SKIPPED`` while the next frame's entry waits in the
       lookahead, and the instance that runs logs one ``OUT_OF_ORDER`` record
     - ``test_sched.out_of_order_entry_skipped_behind_a_long_rt_bc``
     - ``event_cg.code.out_of_order``
   * - ``ENABLE`` cleared in each clock in which the next frame's early offer
       waits for the retry engine, and set again late in the frame or by the
       next write. The entry is dropped without a start or an end
     - ``test_sched.enable_clear_swept_across_an_early_offer_waiting_for_the_engine``
     - ``c_next_frame_entry``
   * - frame 0 begins at the first tick at or after ``START_TIME``
     - ``test_sched.start_time_picks_the_first_frame``
     - ``c_frames_begin``
   * - timing and policy registers changed after capture
     - ``test_sched.registers_changed_after_capture``
     - ``c_settings_change_while_running``
   * - ``MINOR_PERIOD`` near 2^24 with a fit sum that a 24-bit adder would
       wrap
     - ``test_sched.large_minor_period_with_a_start_near_the_frame_end``
     - ``c_frame_time_upper_half``
   * - the design review's example schedule laid out in the message RAM
     - ``test_example.example_schedule_of_the_design_review``
     - ``end_cg.ping_pong.receive_flip``
   * - four blocks keep their frames aligned, one of them re-enabled
     - ``test_four.four_instances_stay_aligned``
     - none, because alignment is between blocks and the test compares
       their ticks

Aperiodic messages
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Feature or corner case
     - Test
     - Cover point
   * - every transfer type fitted with no clock to spare before a fixed
       start, and one clock too long
     - ``test_aperiodic.every_transfer_type_fitted_exactly_before_a_fixed_start``
     - ``c_aperiodic_in_frame``, ``end_cg.aperiodic.ok``
   * - the fit boundary swept, a large ``GAP``, and a policy raised after
       capture
     - ``test_aperiodic.fit_boundary_swept``,
       ``test_aperiodic.large_gap_fitted_exactly``,
       ``test_aperiodic.policy_raised_after_the_head_is_captured``
     - ``c_aperiodic_in_frame``, ``end_cg.aperiodic.failed``
   * - ``FLUSH`` ends the queued entries as skipped
     - ``test_aperiodic.flush_ends_every_queued_entry``
     - ``end_cg.aperiodic.skipped``
   * - a push to a full queue is refused
     - ``test_aperiodic.push_to_a_full_queue_is_refused``
     - ``c_aperiodic_queue_full``
   * - a flush frees every place at once, during a 32-word message, with a
       fixed entry accepted before the first tick, with nothing running and for a partly full queue,
       and the new entries run in order behind the flushed ends
     - ``test_aperiodic.flush_of_a_full_queue_during_a_long_message_frees_every_place``,
       ``test_aperiodic.flush_with_a_fixed_entry_armed_frees_every_place``,
       ``test_aperiodic.flush_with_nothing_running_frees_every_place``,
       ``test_aperiodic.flush_of_a_partly_full_queue_frees_every_place``,
       ``test_aperiodic.pushes_after_a_flush_reuse_the_flushed_indices``
     - ``end_cg.aperiodic.skipped``, ``c_aperiodic_queue_full``
   * - a second flush while the ends of the first are owed, and pushes while
       owed ends pass
     - ``test_aperiodic.second_flush_right_after_the_first``,
       ``test_aperiodic.flush_while_earlier_flushed_ends_are_owed``,
       ``test_aperiodic.pushes_repeated_while_owed_flushed_ends_pass``,
       ``test_aperiodic.flushed_ends_pass_while_the_host_reads_the_ram``
     - ``end_cg.aperiodic.skipped``
   * - a flush spares an accepted head and a failed head, and an ``ENABLE``
       clear never runs a failed head
     - ``test_aperiodic.flush_spares_an_accepted_head_waiting_for_its_start``,
       ``test_aperiodic.flush_after_a_head_has_ended_as_never_fits``,
       ``test_aperiodic.enable_cleared_after_a_head_has_ended_as_never_fits``,
       ``test_aperiodic.flush_after_a_head_has_timed_out``
     - ``end_cg.aperiodic.never_fits``, ``end_cg.aperiodic.fit_timeout``
   * - a flush swept clock by clock across the offer of the next head
     - ``test_aperiodic.flush_swept_across_the_offer_of_the_next_head``
     - ``end_cg.aperiodic.skipped``
   * - a flush before, during and after a hold that returns an accepted head
       to the queue, swept clock by clock across the return
     - ``test_aperiodic.flush_swept_across_a_hold_that_returns_the_head``
     - ``c_withdraw_to_queue``, ``end_cg.aperiodic.skipped``
   * - queued messages run as soon as they can while frames are stopped
     - ``test_aperiodic.unscheduled_operation``
     - ``c_aperiodic_frames_stopped``
   * - a hold withdraws an armed aperiodic message back to the head
     - ``test_aperiodic.hold_withdraws_an_armed_aperiodic_message``
     - ``c_withdraw_to_queue``
   * - a head that can never fit, and one that fits no gap
     - ``test_aperiodic.oversized_head_ahead_of_a_normal_entry``,
       ``test_aperiodic.head_that_fits_no_gap_times_out``
     - ``end_cg.aperiodic.never_fits``, ``end_cg.aperiodic.fit_timeout``
   * - a head that fits after the last entry of its frame starts in that
       frame, and a head pushed too late for its frame starts at the next
       tick ahead of that frame's entry, while the next frame's entry is
       already captured
     - ``test_aperiodic.head_fits_after_the_last_entry_of_the_frame``,
       ``test_aperiodic.heads_fit_while_the_next_frames_entry_waits``
     - ``c_aperiodic_in_frame``
   * - heads queued before the first tick and pushed early in frame 0 run
       ahead of frame 0's only entry at a large offset, which is not
       accepted (``STATUS.MESSAGE`` 0) until 64 clocks before its start
     - ``test_aperiodic.heads_fit_before_frame_zeros_only_entry``
     - ``c_aperiodic_in_frame``
   * - a head that fits before ``MINOR_PERIOD`` runs in its frame while the
       next frame's entry at offset 0 to 6 waits, and that entry starts
       within one clock of ``T0 + offset``, with the tick at
       ``MINOR_PERIOD`` or early after the head has ended
     - ``test_aperiodic.head_runs_while_a_short_offset_entry_waits_for_its_tick``
     - ``c_aperiodic_in_frame``, ``c_next_frame_entry``
   * - an early tick swept clock by clock across a head taking the place of
       the waiting entry: every late start is logged with its lateness, and
       every entry ends once, also when the head times out at the tick
     - ``test_aperiodic.early_tick_swept_across_a_head_taking_the_entrys_place``,
       ``test_aperiodic.entry_ends_once_with_the_tick_just_after_a_head_is_pushed``
     - ``event_cg.code.late_start``, ``c_tick_mid_message``,
       ``end_cg.aperiodic.fit_timeout``
   * - with ``GAP`` 4000 a head pushed right after the frame's entry is
       accepted at once and waits out the gap, and an early tick comes
       inside that wait. The head goes back to the queue, the new frame's
       entry at offset 0 or 6 starts at the gap release and the head after
       it
     - ``test_aperiodic.early_tick_while_an_accepted_head_waits_out_the_gap``
     - ``event_cg.code.late_start``, ``c_withdraw_to_queue``
   * - a head that can never fit pushed, or a head that does not fit
       flushed, 68 to 8 clocks before an on-time tick, one clock position a
       frame, while the next frame's entry at offset 0 waits accepted. The
       entry starts at ``T0`` within a clock with no ``LATE_START``, and the
       ``NEVER_FITS`` or ``SKIPPED`` end is recorded right after that
       entry's end, since ``E + 64 <= L`` fails until then
     - ``test_aperiodic.never_fits_heads_pushed_just_before_each_tick``,
       ``test_aperiodic.heads_flushed_just_before_each_tick``
     - ``end_cg.aperiodic.never_fits``, ``end_cg.aperiodic.skipped``,
       ``c_offset_zero_start``
   * - an out-of-order entry of the next frame, accepted early behind an
       entry that ends as ``DESC_ERROR``, yields to a head in every frame and
       logs one ``OUT_OF_ORDER`` record for each instance
     - ``test_aperiodic.out_of_order_entry_logged_once_when_it_yields``
     - ``event_cg.code.out_of_order``, ``c_withdraw_to_queue``
   * - ``ENABLE`` cleared across the yield of such an entry: while it waits
       accepted, while its withdrawal is pending, while the head runs, in
       each clock in which its new offer waits for the retry engine, and
       after it is accepted again. The instance is dropped without a start
       or an end and keeps its one ``OUT_OF_ORDER`` record
     - ``test_aperiodic.enable_clear_swept_across_the_yield_of_an_out_of_order_entry``,
       ``test_aperiodic.enable_clear_swept_across_the_offer_after_a_yield``
     - ``event_cg.code.out_of_order``, ``c_withdraw_to_queue``

Host access and message RAM
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Feature or corner case
     - Test
     - Cover point
   * - register reset values, masks, clamps and access types
     - ``test_host.register_reset_values_and_access``
     - ``c_write_refused``
   * - ``VERSION`` gives major 1 and minor 1 with bits 31:16 zero, and the
       register header gives the same value
     - ``test_host.version_gives_the_released_version``
     - none
   * - refused accesses change nothing, ``ENABLE`` during the health clear
       included
     - ``test_host.refused_accesses_change_nothing``
     - ``c_read_refused``, ``c_enable_refused``
   * - a write and a read of one address presented in the same cycle
     - ``test_host.axi_read_and_write_in_one_cycle``
     - ``c_write_and_read_together``
   * - host reads and writes of the message RAM back to back while messages
       run
     - ``test_closure.host_ram_traffic_while_messages_run``
     - ``c_tagged_receive``
   * - a commit racing the capture of the same descriptor at every relative
       cycle
     - ``test_host.commit_racing_a_scheduled_capture_at_every_relative_cycle``
     - ``c_commit_meets_capture``
   * - a commit and an ``APER_PUSH`` of one descriptor
     - ``test_host.commit_and_push_of_one_descriptor``
     - ``c_commit_while_queued``
   * - the host rewriting an active descriptor
     - ``test_host.host_rewrites_an_active_descriptor``
     - ``c_host_writes_running_descriptor``
   * - ping-pong receive and transmit, once and twice per frame, and the
       swap toggle flipped at random times
     - ``test_host.ping_pong_receive_once_and_twice_per_frame``,
       ``test_host.ping_pong_transmit_once_and_twice_per_frame``,
       ``test_host.swap_toggle_flipped_while_scheduled_and_queued``
     - ``end_cg.ping_pong``
   * - a full event log, with failures and late starts counted while their
       entries are dropped
     - ``test_host.event_log_fills_and_overflows``
     - ``c_log_full``
   * - ``LOG_RD_INDEX`` written as an entry is appended to a full ring
     - ``test_host.log_read_index_written_as_an_entry_is_appended``
     - ``c_read_index_meets_full_ring``
   * - random schedules, behaviours, policies and timing with host
       backpressure
     - ``test_random.random_schedules_with_host_backpressure``
     - ``end_cg.scheduled``, ``event_cg.code.end_failed``,
       ``event_cg.code.end_completed``, ``event_cg.code.end_skipped``

Reset
-----

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Feature or corner case
     - Test
     - Cover point
   * - reset while a message is on the pins and a write response is pending
     - ``test_reset.reset_in_mid_traffic``,
       ``test_resets.reset_mid_word_on_bus_a``,
       ``test_resets.reset_mid_word_on_bus_b``,
       ``test_resets.reset_between_retry_attempts``
     - ``c_reset_while_transmitting``
   * - reset during an AXI read, an AXI write and a descriptor commit
     - ``test_resets.reset_during_axi_read``,
       ``test_resets.reset_during_axi_write``,
       ``test_resets.reset_during_descriptor_commit``
     - ``c_reset_with_response_pending``, ``c_reset_during_commit``
   * - reads and writes presented back to back with their responses held
       back, the master dropping its valids as ``rst_ni`` falls for 2 to 4
       clocks. No assertion fires, no held response comes, and an access in
       the first cycle after reset is served
     - ``test_reset.valids_dropped_as_reset_falls``
     - ``c_reset_with_response_pending``
   * - an access in the first cycle after reset, and a second reset during
       the health clear
     - ``test_reset.access_in_first_cycle_after_reset``,
       ``test_resets.reset_during_post_reset_clear``
     - ``c_access_after_reset``, ``c_enable_refused``

Invariants and targets
----------------------

The block never transmits on both buses at once or while a response is
arriving. The testbench top asserts both at the pins in every test and counts
violations for the tests to read. Every scheduled message ends exactly once
within its retry bound, which the schedule tests check against the end counts
of the result rows and the log. No start is late without a ``LATE_START``
record or, with a full log, the ``CNT_LATE`` count (``event_cg.code.late_start``).
The start time, response time and retry targets are measured by the tests named
above. The decoder's target of no word error in 10,000 words with ±120 ns
jitter is measured by the decoder's own testbench in ``dv/unit/dec``
(``test_dec_jitter``). Every crossing sits at exactly the limit in fixed
patterns (all late, all early, alternating, in runs, random signs, random
signs with onsets and ends moved as well), plain and with slow crossings, and
the uniform pattern spreads crossings across the limit. ``make jitter`` runs
10,000 words a pattern, ``make test-dec`` 800, and ``make jitter-sweep``
reports the largest jitter at which every pattern decodes. At the top level,
``test_jitter.response_time_swept_with_patterned_crossings`` and
``test_jitter.tagged_words_with_patterned_crossings`` rerun the response time
sweep and the word tags with RT replies whose crossings sit at exactly ±120 ns.
The plain patterns also run from a sender whose bit rate is 0.1 % fast and
0.1 % slow, on messages of 32 contiguous words, and
``test_jitter.replies_off_the_nominal_bit_rate`` repeats the tagged transfers
with 32 data words from RTs that are 0.1 % fast and slow. ``make jitter``
sorts the word errors of each pattern by flag, lost contiguity, missing word
and valid word with wrong data.
``test_dec.manchester_error_before_early_crossing`` places a bit without a
mid-bit crossing where the late mid-bit rule looks, every other transition
120 ns late and the crossing that ends the bit 120 ns early, and requires the
Manchester error.

Every case of the decoder testbench also compares ``hold`` and ``receiving``
with the hold rules of the interface specification, within a clock or two
of each release. ``test_dec.hold_after_short_word`` cuts the last word of a
response 0 to 16 bits after its sync, and
``test_dec.hold_after_cut_in_last_bits`` cuts a word in its last data bit
or its parity bit. Both require the hold to last until the later of the
word's end pulse (``S + 1186``) and 19 clocks after the line goes idle.
``test_dec.short_burst_held_until_idle`` requires a burst that goes idle
within the decision time to hold until 19 clocks after it does, and
``test_dec.sync_after_short_burst_held`` requires a sync that three short
pulses run into to be held from the first pulse until its response ends.
``test_dec.noise_bursts`` drives bursts of up to 40 pulses, many of which
last past the decision time, and ``test_dec.noise_into_response`` runs such
bursts into a sync that begins within the decision time or after it.

The response limit of 42,271 clocks from ``S`` of the first sync is covered
by ``test_dec_limit``, which ``make test-dec`` runs with the other decoder
modules. The cases ``longest_response_RATE_PATTERN`` send four responses of
a status word and 32 data words in each plain pattern at exactly ±120 ns,
at the nominal rate and from a sender 0.1 % fast and slow (``nominal``,
``sender_fast``, ``sender_slow``). Every word must be valid and receiving
must end 19 clocks after idle, before the limit. In
``test_dec_limit.response_past_the_limit`` valid contiguous words run past
the 33rd. In ``test_dec_limit.one_word_past_the_longest_response`` exactly
34 contiguous words come from a nominal and a 0.1 % slow sender, and the
34th must be the only word flagged, with a bit-count error and no sync
confirmation or End. In ``test_dec_limit.word_in_progress_at_the_limit``
eleven bits after the tenth word move the limit into the data bits of the 33rd,
which must be handed over with a bit-count error and no End.
``test_dec_limit.stuck_line_after_one_bit`` follows a sync and one data bit
with a line stuck high or low for 80,000 to 120,000 clocks, and
``test_dec_limit.stuck_line_never_idle`` with one that is still stuck when
the test ends. The stuck level lasts past ``End + 71``, so the word must be
handed over in cycle ``End + 83`` with Manchester errors and no bit-count
error. In all of these, receiving and the hold must end at the limit within
one clock, and no sync, word or hold may follow until the line goes idle,
after which the next response must decode.

``test_dec_limit.word_into_stuck_line`` runs valid words into a stuck line
with no idle. The last word of each response must be handed over in cycle
``End + 83`` without a bit-count error, both when the line goes idle after
100 to 3,000 clocks and when it stays stuck past the limit after 33 words.
In the second case the level continues the last parity half or begins with
a crossing. The limit then falls while the level can still be the first
half of a sync, so one more word must be handed over with the last word's
tag, a bit-count error and no End.
``test_dec_limit.held_level_after_a_crossing_at_the_jitter_limit`` ends a
data word with a crossing 120 ns early or late into a high or low level
that ends 58 to 72 clocks after End, from a nominal sender and from one
0.1 % fast and slow. A level that ends before ``End + 60`` must give a
bit-count error and one that lasts to ``End + 71`` must give none. The test
logs, for each sign of the crossing, the longest level flagged, the shortest
level not flagged and the cycles in which the words were handed over.

Testbench event rule
--------------------

Each testbench top makes its own clock in SystemVerilog, on the team's
simulator and on Verilator alike, and no cocotb coroutine wakes on each clock.
A coroutine waits for the event it needs, such as a valid or a strobe, a
change of a pin or a line, an AXI handshake or a timer to a time it has
computed. Work that must look at each clock is done by SystemVerilog in the
testbench top, which hands Python whole transactions. The rule holds for the
testbenches of all blocks, the decoder unit bench included, and for a block
that joins the project from its first testbench.

The bus controller and remote terminal tops hold the following models, and
the lockstep comparator's top holds the reset pulse as well.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Model
     - Work done every clock or edge
     - Handed to Python
   * - ``dv/tb/tb_axi_host.svh``, included in ``tb_ep_bc_lane`` and
       ``tb_ep_rt``
     - the handshakes of a host transfer whose valids the driver raised,
       the ready delay, the response, and a count of the handshakes of
       every channel. With ``host_reset_drop`` set, the valids and readies
       fall as ``rst_ni`` falls and the transfer in progress ends as lost
     - the end code, response, read data and write response cycle of the
       transfer (``host_*_done`` moves), and the count and last cycle of
       each channel's handshakes (``host_*_taken``, ``host_*_cycle``)
   * - ``dv/tb/tb_reset_pulse.svh``, included in ``tb_ep_rt`` and
       ``tb_ep_lockstep``
     - the handshakes before the chosen access, the first edge at which
       that read or write waits for its ready, and ``rst_ni`` held low from
       that edge for the given number of clocks
     - the end of the pulse (``reset_pulse_done`` moves) and the clock in
       which ``rst_ni`` rises (``reset_pulse_release``)
   * - ``dv/tb/tb_line_monitor.sv``, four in each top (both lines, both
       transmit pin views)
     - the level changes of the view, kept a transmission at a time
     - the edges of a whole transmission once the view is idle again
       (``ends`` moves), for the decoder in Python

The host driver ``AxiLite`` sets a transfer's address, data and valids in
the cycle the transfer starts and then sleeps until the top reports its end.
A test that drives the host port itself waits on the handshake counts. A
test that needs a pin level over a window of cycles records its changes and
reads the level of each cycle from them afterwards. The log reader of the
bus controller tests sleeps from one drain to the next, 20,000 clocks apart,
so a long idle stretch costs Python one register read a drain.

Regression run time
-------------------

``make test`` runs every test module as a make target of its own, on as many
jobs as the machine has cores, the scheduler and corner modules first. The
longest case, ``test_sched.large_minor_period_with_a_start_near_the_frame_end``,
runs beside the rest of its module (``test-sched-long`` and
``test-sched-rest``, each with its own results), so the summary expects one
result more than there are modules. ``make mutants`` runs each row of
``dv/mutants/mutants.tsv`` against the one test case named in the row, the
shortest case that was seen to kill its mutant, on as many jobs as there are
cores (``dv/mutants/README.rst``). The coverage run compiles each testbench
top on as many jobs as there are cores, starts the modules of a top as soon
as its build is done and runs the scheduler module in the same two parts. The
simulator counts no coverage, so the coverage run cannot reuse the
regression's simulations, and it is not part of ``make ci``.

Testbench speed
---------------

A test costs the clocks it simulates times the cost of one clock, and
Python's work at the events it waits for, which the event rule keeps small.
The cost of a clock is set by the simulator and the testbench top.

On the team's simulator a clock costs about ten times as much under cocotb
as in a plain SystemVerilog run of the same top, however little Python does.
The cause is the Python interpreter in the simulator's process. A plug-in
that only starts the interpreter, and registers no callback, costs as much as
cocotb. cocotb's library without the interpreter, the callbacks it
registers, the simulator's options for threads, checks and assertions, the
random two-state start and a chip time held still change nothing measurable
(``tools/README.rst`` lists the runs). The cost follows the size of the
design rather than its activity, so an idle clock of ``tb_ep_bc4`` costs
three to five times one of ``tb_ep_bc``, and no change of the testbench
lowers it.

Under Verilator three changes lower the cost of a clock. The testbench top
makes its own clock with timing support, so cocotb no longer toggles it. The
model is compiled at ``-O2`` with link-time optimization. Verilator 5.052
calls its assertion-control query twice before each concurrent assertion it
evaluates, whether or not the design uses ``$assertoff``. At ``-Os`` these
calls took 31 % of an idle clock of ``tb_ep_bc``, and 13 % after link-time
optimization, which inlines most of them. No option removes the calls. The
testbench's own switch costs nothing after reset: ``tb_ep_assert_enable``
turns the assertions off at time zero and on at the third rising edge with
``rst_n`` low, from one initial block.

The table gives the processor time of an idle clock, with Python waiting on
one timer for 100,000 clocks, as the least of three to six runs on a shared
machine. Before is the testbench as it was: the bus controller's tops took
their clock from cocotb under Verilator, the reset count was checked on every
clock and the model was compiled at ``-Os``.

.. list-table:: Processor time of an idle clock, in µs
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Testbench top
     - Simulator, before
     - Simulator, after
     - Verilator, before
     - Verilator, after
   * - ``tb_ep_bc``
     - 20.2
     - 12.2
     - 40.3
     - 28.3
   * - ``tb_ep_bc4``
     - 60.1
     - 63.9
     - 285.6
     - 92.9
   * - ``tb_ep_rt``
     - 9.3
     - 11.9
     - 27.5
     - 13.0
   * - ``tb_dec``
     - 2.0
     - 1.9
     - not built
     - not built

On the simulator the tops do the same work in an idle clock before and
after, and the differences in the table are the spread of the shared
machine, whose runs of one top differed by up to 50 %. The scheduler and
corner tests run on ``tb_ep_bc``. ``tb_dec`` is run on the simulator only.

In whole tests, which include Python's work, one run of each on a shared
machine gave the following processor time a simulated clock. After is the
``make ci`` run of the README on the simulator, and the coverage run of the
same testbench tops under Verilator.

.. list-table:: Processor time a clock of two whole test modules, in µs
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Module (clocks)
     - Simulator, before
     - Simulator, after
     - Verilator, before
     - Verilator, after
   * - ``test_bc_rt`` (0.93 million)
     - 29.9
     - 35.2
     - 56.1
     - 25.9
   * - ``test_rt_receive`` (1.53 million)
     - 26.0
     - 20.8
     - 42.5
     - 26.8

The cases of more than a million clocks are listed below with their run
time in the ``make ci`` run of the README, where each job had a core of its
own. A clock of these top-level cases costs 16 to 37 µs of processor
time, idle or busy, and one of the decoder testbench about 9 µs.

.. list-table:: Cases of more than a million clocks in ``make ci``
   :header-rows: 1
   :widths: 64 18 18

   * - Case
     - Million clocks
     - Run time (s)
   * - ``test_sched.large_minor_period_with_a_start_near_the_frame_end``
     - 16.84
     - 446
   * - ``test_random.random_schedules_with_host_backpressure``
     - 4.43
     - 109
   * - ``test_retry.alternate_bus_retry_starts_at_timeout_plus_gap``
     - 3.86
     - 110
   * - ``test_rt_legality.table_sample_and_every_mode_code``
     - 2.37
     - 50
   * - ``test_aperiodic.flush_swept_across_a_hold_that_returns_the_head``
     - 2.19
     - 50
   * - ``test_aperiodic.every_transfer_type_fitted_exactly_before_a_fixed_start``
     - 2.01
     - 53
   * - ``test_closure.health_counts_saturate``
     - 1.98
     - 74
   * - ``test_rt_random.random_traffic``, seeds 11, 23 and 37
     - 1.71 to 1.93
     - 42 to 54
   * - ``test_rt_modes.swap_swept_across_a_transmit_command``
     - 1.92
     - 40
   * - ``test_rt_jitter.jitter_receive``
     - 1.73
     - 44
   * - ``test_rt_timing.response_time_sweep``
     - 1.70
     - 33
   * - ``test_rt_buffers.lock_swept_across_a_commit``
     - 1.69
     - 41
   * - ``test_aperiodic.flush_swept_across_the_offer_of_the_next_head``
     - 1.61
     - 47
   * - ``test_sched.scheduled_starts_on_time_over_random_schedules``
     - 1.56
     - 45
   * - ``test_rt_modes.unlock_swept_across_a_commit``
     - 1.44
     - 30
   * - ``test_rt_closure.enable_cleared_around_the_hand_over``
     - 1.43
     - 23
   * - ``test_closure.enable_clear_swept_across_the_offer_of_the_next_frame``
     - 1.27
     - 40
   * - ``test_transfers.faulty_rt_replies_on_both_buses``
     - 1.25
     - 28
   * - ``test_retry.retry_after_silence_starts_at_gap_release_for_short_timeouts``
     - 1.20
     - 39
   * - ``test_jitter.replies_off_the_nominal_bit_rate``
     - 1.20
     - 31
   * - ``test_rt_rings.host_never_reads_a_torn_buffer``
     - 1.17
     - 22
   * - ``test_rt_supersede.supersede_abort_clocks``
     - 1.06
     - 19
   * - ``test_example.example_schedule_of_the_design_review``
     - 1.04
     - 21
   * - ``test_rt_rtrt.rtrt_receive_good``
     - 1.00
     - 19
   * - the 28 jitter patterns of ``test_dec_jitter``, 800 words each
     - 1.03 each
     - 248 in all

``test_sched.large_minor_period_with_a_start_near_the_frame_end`` spends
almost all of its 16.8 million clocks idle, waiting for an entry 30,000
clocks before the end of a minor frame of 2^24 - 1 clocks. The frame timer
counts its own clocks (``now_q`` of ``ep_sched_timer``), so a later chip
time would leave the frame time behind, and the case is run as it was. Python
wakes in its idle stretch only for the log reader's drains, so it costs what
16.8 million clocks of ``tb_ep_bc`` cost.

Coverage
--------

The ``coverage`` target of ``dv/coverage.mk`` (``make -f dv/coverage.mk
coverage``) builds ``tb_ep_bc`` and ``tb_ep_bc4`` under Verilator with line,
branch and user coverage and assertions on, runs every test module listed by
the top-level test makefiles, one per core, with the regression's seed, and
merges the coverage data. It counts the line and
branch points of the files under ``rtl/`` only, after the exclusions of
``dv/coverage/exclusions.txt``, each of which gives its reason. The target
fails when a test fails, when fewer than 90 % of the points are reached, when
an exclusion matches no point, or when a cover point is never reached and is
not listed below. The cover properties that the designers placed in the RTL units
are counted and listed but do not fail the target. It writes
``build/cov/summary.txt``, with the figures per file and every point not
reached, and annotated sources in ``build/cov/annotated``.

The last run of ``make coverage``, on seed 1 and 5 jobs, gave these
figures.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Measure
     - Result
   * - line and branch points of ``rtl/``, after the listed exclusions
     - 1,308 of 1,332 (98.2 %)
   * - cover points of the test plan
     - 143 of 143
   * - cover properties of the RTL units
     - 88 of 108
   * - test modules run
     - 16 of 16, all passed
   * - wall time on 5 jobs, with the remote terminal's and the lockstep
       comparator's shares
     - 7 minutes

Eight of the exclusions are states and transitions of the retry engine,
the sequencer and the lookahead that no legal stimulus reaches, each with
its reason in the file. They were found by reading the RTL, not proved.

The 24 points not reached are these.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Reason
   * - ``ep_mnch_dec.sv`` and ``ep_mnch_dec_grid.sv``, the pending word at a
       pinned crossing, the clamps of the mid-sync offset, activity after the
       parity bit that is not a sync, and the held crossing at the middle of
       a first half with its resolution, and the deferred start (18 points)
     - the top-level tests drive no words beyond the jitter limit, no words
       with extra bits and no crossings at exactly ±120 ns with moved onsets.
       Two of the points were reached before the decoder's response limit,
       which now ends the over-long responses of the closure tests (inferred
       from the count, not traced).
       The held crossing is driven by the decoder's own testbench
       (``test_dec_jitter``), which the coverage run does not include
   * - ``ep_mnch_enc.sv``, the stop input
     - the bus controller ties ``stop_i`` to 0
   * - ``ep_health.sv``, ``failures`` held at 0xFFFF
     - 65,535 faults of one RT on one bus take about 150 million clocks
   * - ``ep_sched_timer.sv``, the frame time held at its maximum
     - it needs 2^24 clocks without a tick
   * - ``ep_msg_seq.sv``, the end of an attempt while a RAM access is
       pending
     - only a fail-safe trip during a data read ends an attempt with a RAM
       access pending, and the fail-safe cannot trip within its register
       range. It is not excluded, because the exclusion format cannot name
       this line alone (``SEQ_DROP`` has the same text, and its branch is
       reached).
   * - ``ep_seq_check.sv``, the word count held at 63
     - the decoder ends a response after at most 34 words, so the tests no
       longer reach the count's saturation. It is not excluded, because
       that rests on the decoder and was not proved for the sequencer alone
   * - ``ep_seq_log.sv``, an event of the sequencer held back by the log
     - it needs the log's four-entry queue full when the sequencer posts,
       and no test was found that fills it

Verilator builds the testbench tops with timing support, so the clock and
the 50 ns transceiver delay are the same as on the team's simulator. The
bench's writes wait for the read-write phase
(``COCOTB_TRUST_INERTIAL_WRITES=0``), so that a write made on a clock edge is
first seen at the next edge on both simulators.

Cover points not yet reached
----------------------------

A cover point that a run does not reach is listed here with its reason. The
last run reached every cover point of the plan.
