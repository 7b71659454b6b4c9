Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later by reading the plan
against the requirements. Each row gives the failing case they showed, its
severity, the fix now in the specification or the reason for none, and the
test or run that covers it. Each named test passed in the last
full run unless the README's known issues list it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - RT-RT: the receiving RT's status came after ``D`` measured from the
       transmitted words, so every RT-RT failed
     - serious
     - second window from ``P2``; one health event for each RT; first bus
       avoids a bus demoted for either RT
     - ``test_transfers.every_transfer_type_to_good_rts_on_both_buses``, ``test_transfers.rt_rt_silent_sender_receiver_answers``, ``test_corners.rt_rt_sender_outside_window_receiver_answers``
   * - 2
     - a busy RT sent only its status to a 32-word RT-BC and the attempt
       failed as a format error, demoting a good bus
     - serious
     - outcome order: a valid status with message error or busy is a
       status-only reply
     - ``test_corners.busy_and_message_error_on_every_transfer_type``, ``test_transfers.faulty_rt_replies_on_both_buses``
   * - 3
     - fit check used figures that the run did not keep to (silent windows
       left out, registers sampled at start, gap expiry ignored)
     - serious
     - one snapshot at capture for duration and run; ``TIMEOUT`` for every
       window; earliest start includes the gap
     - ``test_aperiodic.every_transfer_type_fitted_exactly_before_a_fixed_start``, ``test_aperiodic.large_gap_fitted_exactly``, ``test_aperiodic.policy_raised_after_the_head_is_captured``, ``test_sched.registers_changed_after_capture``
   * - 4
     - ping-pong buffer resolved at lookahead capture, so a run filled the
       buffer the host had been told was complete
     - serious
     - ping-pong state in flops, read at acceptance and updated at the end
     - ``test_host.ping_pong_receive_once_and_twice_per_frame``, ``test_host.ping_pong_transmit_once_and_twice_per_frame``; protocol model (pipeline)
   * - 5
     - capture read the old command words and the new buffers of a
       descriptor being rewritten
     - serious
     - one configuration row, written whole by commit in one RAM cycle
     - ``test_host.commit_racing_a_scheduled_capture_at_every_relative_cycle``; protocol model (pipeline)
   * - 6
     - a tick or an ``ENABLE`` clear could end a message twice or never
     - serious
     - started means first sync on the pins; a withdrawal meeting a start
       resolves as started
     - ``test_sched.tick_swept_across_hold_and_start``, ``test_sched.enable_clear_swept_across_hold_and_start``; protocol model (messages)
   * - 7
     - noise on the failed bus held a retry on the other bus for up to the
       fail-safe time
     - serious
     - hold for one sync decision time after an onset, and through a
       confirmed response only
     - ``test_retry.noise_on_failed_bus_leaves_retry_at_timeout_plus_gap``
   * - 8
     - a full event log dropped the failures and late starts that the
       invariants need
     - serious
     - saturating counters that never drop
     - ``test_host.event_log_fills_and_overflows``
   * - 9
     - a schedule offset of 0 was always late
     - serious
     - lookahead across frames and arming with a target frame time
     - ``test_bc_rt.bc_rt_every_length_scheduled_on_bus_a``, ``test_sched.scheduled_starts_on_time_over_random_schedules``
   * - 10
     - a realistic schedule did not fit the RAM map with 32-byte descriptors
     - serious
     - 16-byte descriptors
     - ``test_example.example_schedule_of_the_design_review``
   * - 11
     - the host could read the log write index between the two row writes
     - minor
     - the index advances after both rows
     - ``test_host.event_log_fills_and_overflows``
   * - 12
     - a health snapshot could mix two selections
     - minor
     - four words latched at once, write response held
     - ``test_health.snapshots_racing_updates``; protocol model (pipeline)
   * - 13
     - an instance re-enabled alone restarted out of phase
     - minor
     - ``START_TIME``
     - ``test_four.four_instances_stay_aligned``, ``test_sched.start_time_picks_the_first_frame``
   * - 14
     - RT-RT with a silent transmitter was a format error, so a
       no-response-only policy never retried
     - minor
     - counted as no response from the transmitting RT, status logged as
       unexpected
     - ``test_transfers.rt_rt_silent_sender_receiver_answers``
   * - 15
     - AXI access during the post-reset clear was undefined
     - minor
     - served, only ``ENABLE`` refused
     - ``test_reset.access_in_first_cycle_after_reset``, ``test_resets.reset_during_post_reset_clear``
   * - 16
     - a fail-safe trip left ``P`` and ``D`` undefined
     - minor
     - the trip restarts the gap timer; ``FAILSAFE`` at least 34 words
     - ``test_corners.failsafe_trip_on_a_long_bc_rt`` (forces a fail-safe value below the register minimum on an internal net, because no legal value trips on a legal transmission), encoder proofs in ``doc/formal.rst``
   * - 17
     - demotion raced the next acceptance, and the threshold compare was
       unclear
     - minor
     - bitmap updated before acceptance, compare "at least", restore clears
       the counts
     - ``test_health.demote_n_crossing_back_to_back``, ``test_health.threshold_lowered_below_live_count``, ``test_health.demotion_and_restoration_with_hysteresis``
   * - 18
     - invariant 1 could not be decided at the pins
     - minor
     - arriving means the first edge came at least the input latency before
       the start
     - ``test_retry.late_response_onsets_swept_around_retry_start`` with the testbench assertions of invariant 1
   * - 19
     - an aperiodic head that never fits blocked the queue
     - minor
     - it fails at once; flush command
     - ``test_aperiodic.oversized_head_ahead_of_a_normal_entry``
   * - 20
     - data pulses of 79 clocks against sync halves of 81
     - minor
     - confirm a sync at 76 clocks per half, only where a sync can start
     - ``make jitter`` (``test_dec_jitter.jitter_10000_words``)
   * - 21
     - the fit-check sum could wrap in 24 bits
     - minor
     - 26-bit compare without wrap-around
     - ``test_sched.large_minor_period_with_a_start_near_the_frame_end``
   * - 22
     - data-word tags were kept nowhere
     - minor
     - tagged buffers store the low 16 tag bits beside each word
     - ``test_transfers.ping_pong_and_tagged_buffers``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - a transmit descriptor both scheduled and queued: the aperiodic copy,
       captured with an old swap toggle, swapped back to the buffer the host
       was refilling
     - serious
     - the block keeps a copy of each swap toggle, updated by every host
       write of the row, and reads it at acceptance
     - ``test_host.swap_toggle_flipped_while_scheduled_and_queued``; protocol model (pipeline)
   * - S2
     - an aperiodic head too long for every gap of the schedule, but shorter
       than a minor frame, blocked the queue for ever
     - serious
     - a head that has not fitted for one major frame ends as
       ``FIT_TIMEOUT``
     - ``test_aperiodic.head_that_fits_no_gap_times_out``
   * - S3
     - after a format error in the transmitting RT's response, the retry
       collided with the receiving RT's status
     - serious
     - the attempt stays open through the receiving RT's window
     - ``test_corners.rt_rt_sender_outside_window_receiver_answers``
   * - S4
     - mode codes 2 and 18 read back a retained message error and failed
     - minor
     - message error and busy do not fail these two codes; code 18's data
       word is accepted
     - ``test_corners.mode_codes_2_and_18_complete_with_retained_errors``
   * - S5
     - reset asserted just before a clock edge changed the RAM pins inside
       the macro's setup and hold window
     - serious
     - the internal reset is asserted and released synchronously; only the
       transmit output flops take ``rst_ni`` directly
     - not yet covered (timing of an asynchronous input cannot be shown in
       RTL simulation)
   * - S6
     - an aperiodic message held by a late response started without a new
       fit check and delayed the next fixed start
     - serious
     - an armed aperiodic message is checked again until it starts and is
       withdrawn to the queue head when it no longer fits
     - ``test_aperiodic.hold_withdraws_an_armed_aperiodic_message``
