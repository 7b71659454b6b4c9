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

Review of the flush and decoder changes
---------------------------------------

Two later changes were reviewed from the requirements, the specification, the
microarchitecture and the RTL of the changed units. The first frees the
aperiodic queue places at a flush, and the second decides decoder half-bits by
a majority window on a tracked grid. Cases were traced by reading the RTL
cycle by cycle, and the decoder budget was recomputed with a short Python
model of the committed grid, tracking and window equations. No RTL simulation
was run for this review.

No fault was shown in the queue's counts and ring pointers for a flush that
meets a push, the start, acceptance, withdrawal or pop of the head, or a
second flush, nor for a reset during a flush or a push that reuses the index
of a flushed entry. Every entry ends once in those cases. In the decoder the
majority is a running count of one sample a cycle, so it adds no wide adder to
the cycle. A bit whose two halves have the same level is still flagged, and
the tags do not depend on the grid.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - During a 32-word BC-RT, 16 pushes, a flush, 16 pushes and a second
       flush leave 32 flushed ends owed. Sixteen pushes made back to back
       once the BC-RT has ended are all answered OKAY by the model, which
       frees every owed place when the message in progress ends. The block
       frees one place per owed end, and each end needs a capture, the span
       pipeline, the fit settle and an offer (about ten clocks), so the
       pushes that find the 32 places full get SLVERR. The specification
       gives no rate, so push responses cannot be predicted.
     - minor
     - not fixed in the specification, which still gives no rate. The
       model requires SLVERR before the owed ends start to pass and OKAY
       after they have passed, and accepts either answer in between. The
       README lists the gap.
     - ``test_aperiodic.pushes_repeated_while_owed_flushed_ends_pass``,
       ``test_aperiodic.flush_while_earlier_flushed_ends_are_owed``
   * - F2
     - Frames run and a 32-word BC-RT is in progress. A pushed head whose
       duration plus ``GAP`` exceeds ``MINOR_PERIOD`` is captured and waits
       for the engine, and one more entry is pushed. The model ends the head
       as ``NEVER_FITS`` at capture, but the block still counts it, so
       ``APER_STATUS`` reads 2 against 1, and with 15 entries behind it a
       further push is refused by the block and taken by the model. A flush meanwhile makes the block end the head as
       ``SKIPPED`` where the model logs ``END_FAILED``, and an ``ENABLE``
       clear meanwhile makes the block run it. A head that reached
       ``FIT_TIMEOUT`` at a tick behaves in the same way.
     - minor
     - a failed head keeps its outcome and its place until its end record
       passes the engine. A flush spares it and an ``ENABLE`` clear never
       runs it, and the model keeps it queued, as the specification now
       states.
     - ``test_aperiodic.flush_after_a_head_has_ended_as_never_fits``,
       ``test_aperiodic.enable_cleared_after_a_head_has_ended_as_never_fits``,
       ``test_aperiodic.flush_after_a_head_has_timed_out``
   * - F3
     - Two meetings are missing from the table of requests that meet. A
       flush in the cycle in which the engine accepts the head is treated as
       flushing it (``APER_STATUS`` 0, the head is withdrawn and ends
       ``SKIPPED``). A flush while a hold is withdrawing an accepted head back
       to the queue spares it, and the head returns to the queue unflushed
       with ``APER_STATUS`` at 1 although no accepted head waits. The flushed
       ends behind it then wait until it runs or ends as ``FIT_TIMEOUT``, up
       to ``MINOR_COUNT`` ticks later.
     - minor
     - the RTL is kept, because the flush decides by the state in its own
       cycle, as it does for a head that then starts. The second meeting is
       now in the specification's table, and the first is still missing.
     - the first meeting by
       ``test_aperiodic.flush_swept_across_the_offer_of_the_next_head``, the
       second by
       ``test_aperiodic.flush_swept_across_a_hold_that_returns_the_head``
   * - D1
     - A status word after an idle line has every bit 1. The sync's onset
       and mid-sync crossings and all data crossings are 120 ns early, except
       the crossing at the start of one bit, which is 120 ns late. The grid
       sits on the early crossings, and for about 36% of sub-clock phases the
       late crossing is sampled 16.0 clocks from its grid point and taken
       for an early mid-bit crossing. The grid jumps 8 clocks forward (1
       clock later in the word), the first half reads low and the bit has a
       Manchester error. In the model, 5% of words with every transition
       (onsets included) at 120 ns early or late in random signs are lost,
       and none when the onsets stay in place.
     - serious
     - the decision of a first-half slot whose crossing lies within a clock
       of its middle waits for the crossings that follow, because the bit's
       own mid-bit crossing follows a late boundary crossing within about 32
       clocks, while an early mid-bit crossing is followed about 32 clocks or
       more later. Keeping the onset out of the jitter instead would
       contradict the 81 to 111 clock sync halves of the architecture. The
       decoder now holds a crossing within half a clock of the middle of a
       first half until the next crossing or for one half-bit. A chain of
       such crossings is still misread, and the README lists it.
     - the ``random_sign_transitions`` pattern of ``test_dec_jitter`` (onsets and ends moved,
       a known failure with 105 word errors in 10,000)

Faults found at the ports after release
---------------------------------------

The cases below were run at the ports of the released blocks. Each fault
was mended in the unit named, with a top-level test that failed before the
mend and passes after it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Frame 0's only entry runs from offset 1,000 and ends. A mode code
       pushed at frame time 5,000 fits before the end of the frame, but the
       next frame's entry, captured ahead and accepted as soon as the retry
       engine is free, holds the engine until its start. The head never
       starts and ends as ``FIT_TIMEOUT`` at the next tick.
     - serious
     - the retry engine accepts an entry of the current frame no earlier
       than 64 clocks before its start, and an entry of the next frame only
       when its offset is below 64, which then yields to a head that fits
       (``ep_sched``, as mended for P6)
     - ``test_aperiodic.head_fits_after_the_last_entry_of_the_frame``,
       ``test_aperiodic.heads_fit_while_the_next_frames_entry_waits``
   * - P2
     - ``ENABLE`` is cleared, set again with a new ``START_TIME`` and
       cleared again while one long message spans the restart. The walker,
       still behind in the stopped run's list, enters the restarted frame 0
       as frame 1, so the second clear withdraws frame 1's entries as
       ``SKIPPED`` and none of frame 0's.
     - serious
     - the timer marks each epoch where a run began, and the walker takes
       the minor frame of the current and next frame from the timer
       (``ep_sched_timer``, ``ep_sched_walk``)
     - ``test_sched.enable_cleared_again_after_a_restart_inside_one_message``
   * - P3
     - A status or last data word stops 0 to 16 bits after its sync. The
       decoder delivers the cut word when the line goes idle and drops its
       hold, while the word's end pulse, the gap reference, comes at
       ``S + 1184``. The retry or the next message starts 28 to 180 clocks
       after the line goes idle.
     - serious
     - the decoder holds a start until a confirmed word's end pulse has
       passed (``ep_mnch_dec``)
     - ``test_retry.gap_after_a_response_cut_short``,
       ``test_dec.hold_after_cut_in_last_bits``
   * - P4
     - Pulses of 24 to 40 clocks run into a status sync with no idle line
       between. The decoder ends its decision hold once the remaining
       decision time cannot confirm a sync, although the line is still
       active, and the new sync raises no hold until it is confirmed. The
       bus controller starts while the status word arrives, and the remote
       terminal replies while pulses are still on the line.
     - serious
     - the decision hold lasts until the line goes idle, and past the
       decision time until the level then on the line ends or the sync it
       begins is decided (``ep_mnch_dec``)
     - ``test_corners.start_held_by_a_status_behind_short_pulses``,
       ``test_rt_transmit.reply_waits_for_a_quiet_line``
   * - P5
     - A manager drops ``ARVALID``, ``AWVALID`` and ``WVALID`` as
       ``rst_ni`` falls, as AXI allows. The AXI slave's channel assertions
       are disabled only by the synchronized reset, two clocks later, and
       fire.
     - minor
     - the assertions are disabled by the raw reset as well
       (``ep_host_axi``, simulation only)
     - ``test_reset.valids_dropped_as_reset_falls``,
       ``test_rt_reset.host_access_cut_by_reset``,
       ``test_ls_reset.host_access_cut_by_reset``
   * - P6
     - Ticks come 64 to 8,000 clocks earlier than ``MINOR_PERIOD``, and each
       frame holds a transmit-status mode code at offset 0 to 6. The mend of
       P1 offered the next frame's entry only from ``MINOR_PERIOD + offset -
       64``, so after an early tick it was offered at the tick and started
       at ``T0 + 7`` with ``LATE_START``.
     - serious
     - a next-frame entry with an offset below 64 is accepted as soon as
       the engine is free and kept in the slot until it starts; a head that
       fits withdraws it with no end, an end record without bus activity
       needs 64 clocks of room, and an accepted head that has not started
       goes back to the queue at a tick (``ep_sched``, ``ep_sched_aper``)
     - ``test_sched.early_ticks_before_transmit_status_at_short_offsets``,
       ``test_sched.early_tick_before_a_short_offset``,
       ``test_aperiodic.head_runs_while_a_short_offset_entry_waits_for_its_tick``,
       ``test_aperiodic.early_tick_while_an_accepted_head_waits_out_the_gap``
   * - P7
     - A valid sync on bus B, one data bit, then the line held at one level
       for 80,000 clocks or more. The decoder kept ``receiving`` and its
       hold until the line went idle, so every start on both buses waited,
       the alternate-bus retry included (R2 below).
     - serious
     - the decoder ends a response 42,271 clocks after ``S`` of its first
       sync and ignores the line until it goes idle; a word begun after the
       last one delivered, also one whose sync is undecided, is delivered
       with a bit-count error, and the remote terminal's reply wait ends as
       ``WORD_COUNT`` on such a word (``ep_mnch_dec``, ``ep_rt_msg_phase``)
     - ``test_corners.start_after_a_response_cut_at_its_length_limit``,
       ``test_retry.retry_on_bus_a_after_a_response_cut_on_bus_b``,
       ``test_closure.response_one_data_word_over_the_count``,
       ``test_rt_stuck.receive_of_32_words_and_one_more``,
       ``test_dec_limit.one_word_past_the_longest_response``

The mends of P1 to P4 were then reviewed from the requirements, the
specification and the RTL of the changed units. Cases were traced by reading
the RTL cycle by cycle, and one scheduler case (heads pushed across the
opening of a fixed entry's acceptance lead, over 16 frames) was simulated.
No fault was shown in the acceptance lead, the walker's choice of minor
frame, the end-pulse hold or the 131-clock and 391-clock bounds. The
mends of P6 and P7 were reviewed the same way, with probe tests run on the
trees before and after them, and gave R3 to R6, each mended and covered by
the test named.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The line stays active after an onset, and a response's sync begins
       185 clocks after it through a low-low stretch of 15 clocks. The
       decoder takes that crossing 7 clocks late, inside the decision
       time's last clocks, and ends its hold, so a start can come about 14
       clocks into the response. Every bound of the hold counted from a
       crossing at the pins is off by the crossing lag.
     - minor
     - the specification gives the bounds that hold: a response is held
       when it begins up to 178 clocks after the onset, and a level ends
       the hold 7 to 14 clocks after its crossing
     - traced by reading only
   * - R2
     - A valid sync is confirmed on one bus, and the line then sticks at
       one level or keeps toggling with levels of 76 to 123 clocks without
       going idle. The decoder keeps ``receiving`` and its hold for as long
       as the line is active, and the start hold of the bus controller is
       the OR of both decoders, so every start on the other bus is held
       too, the alternate-bus retry included.
     - serious
     - mended as P7
     - see P7
   * - R3
     - A head that ends at once (``NEVER_FITS``) pushed 26 to 16 clocks
       before an on-time tick took the place of the waiting offset-0 entry,
       which then started 2 to 8 clocks late.
     - serious
     - such a record fits only with 64 clocks of room (``ep_sched_aper``)
     - ``test_aperiodic.never_fits_heads_pushed_just_before_each_tick``,
       ``test_aperiodic.heads_flushed_just_before_each_tick``
   * - R4
     - An out-of-order entry that yielded to a head logged
       ``OUT_OF_ORDER`` again when it was accepted again.
     - minor
     - the slot records that its entry was logged (``ep_sched``)
     - ``test_aperiodic.out_of_order_entry_logged_once_when_it_yields``
   * - R5
     - A next-frame entry at offset 3,000 with a descriptor error was
       accepted early and ended as ``DESC_ERROR`` in the frame before its
       own, also when an ``ENABLE`` clear then stopped the frames.
     - minor
     - only an entry with an offset below 64 is accepted early, and the
       specification states that such an entry ends at once
     - ``test_sched.enable_clear_with_a_descriptor_error_captured_ahead``
   * - R6
     - A 32-word RT-BC answered with 63 data words ended as good: the
       decoder's cut fell while the 33rd data word's sync was undecided.
     - serious
     - that word is delivered with a bit-count error (``ep_mnch_dec``)
     - ``test_closure.response_longer_than_the_word_counter``,
       ``test_dec_limit.one_word_past_the_longest_response``

Remote terminal review
----------------------

The remote terminal's plan was reviewed before design work by a reviewer who
had the requirements, the plan and the bus controller's architecture. The
rows follow the same form as above.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - a locked ping-pong subaddress whose other buffer was partly
       overwritten by a failed message became current at the unlock, and a
       lock that met a decided commit could lock the buffer that was about
       to stop being current
     - serious
     - ``fresh`` flag, cleared by the first word written and set only at a
       valid end; current buffer and flag in flops with the state row as
       mirror; the ``LOCK`` response waits for decided commits; an unlock
       during a message is decided at its end
     - ``test_rt_receive.receive_ping_pong_lock``,
       ``test_rt_buffers.failed_message_never_current``,
       ``test_rt_buffers.lock_swept_across_a_commit`` (every cycle from 20
       before to 32 after the end), ``test_rt_buffers.unlock_during_a_message``;
       the buffer ownership model for both cases
   * - R2
     - the abort of a transmission by a command on the other bus came
       after the table read and the form rules, five clocks or more after
       the word left the decoder
     - serious
     - a supersede strobe from the command unit's first stage straight to
       the message engine and the other encoder, with the look-up after it
     - ``test_rt_supersede.supersede_abort_clocks`` (at most 2 clocks,
       measured from the decoder's ``word_valid_o``),
       ``test_rt_supersede.supersede_every_phase``
   * - R3
     - a broadcast receive followed by a transmit command to this RT ended
       as a word count error with ME, a log entry and a count
     - serious
     - the broadcast receive of a broadcast RT-RT in which this RT sends is
       dropped without BCR, ME, log entry or count
     - ``test_rt_rtrt.broadcast_rtrt_as_sender``
   * - R4
     - straps latched as reset ended read as zero behind the reset
       synchronizer, a parity error that kept the RT silent
     - serious
     - straps synchronized at all times and latched by the ``CTRL`` write
       that sets ``ENABLE``; even parity or address 31 refuses that write
     - ``test_rt_reset.straps_change_before_enable``,
       ``test_rt_reset.refused_straps``
   * - R5
     - broadcast dynamic bus control was accepted by every RT
     - serious
     - one rule for broadcast forms: receive subaddress commands and mode
       codes 1, 3 to 8, 17, 20 and 21; 0, 2, 16, 18, 19 and every
       transmit subaddress command are forbidden as broadcast
     - ``test_rt_mode.mode_codes_every_form``,
       ``test_rt_legality.forbidden_forms``
   * - R6
     - circular mode was claimed free of torn reads without a reader index
     - minor
     - the torn-read invariant covers ping-pong only; the ring counts its
       wraps and the log gives each message's data address
     - ``test_rt_receive.receive_circular_wraps``,
       ``test_rt_transmit.transmit_circular``
   * - R7
     - reset was said to clear ping-pong state that lived in the RAM
     - minor
     - the state is in flops cleared by reset; a post-reset pass rewrites
       the state rows, and ``ENABLE`` is refused until it ends
     - ``test_rt_reset.reset_in_mid_message``,
       ``test_rt_reset.refused_straps``
   * - R8
     - the plan's forbidden forms (a mode code 16 to 31 with T/R set) made
       transmit vector word, transmit last command and transmit BIT word
       illegal; found while the specification was written
     - serious
     - the forbidden forms are mode codes 0 to 15, 16, 18 and 19 with T/R
       clear and 17, 20 and 21 with T/R set; reserved codes 22 to 31 follow
       the table in either direction
     - ``test_rt_mode.mode_codes_every_form``,
       ``test_rt_legality.forbidden_forms``

Lockstep comparator review
--------------------------

The lockstep comparator's plan was reviewed in the same way by one reviewer
who had only the requirements and the plan. Rows L1 to L5 are serious and
L6 to L8 minor. The protocol models in the models manual check rows L1 to
L4 as well.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - with ``Stagger`` 2 a device load reached the system at t+3 while the
       verdict on core B's copy came at t+4, so a flipped address bit
       popped a device FIFO that no rollback restores
     - serious
     - the load is held until the comparator has reported core B's copy
       equal, with the request unchanged since it was first presented, so
       the earliest grant is ``Stagger + 2`` clocks after it is presented
     - ``test_ls_device.device_load_hold_fault``,
       ``test_ls_device.device_load_empty_buffer``, ``test_ls_timing``
       (grant exactly ``Stagger + 2`` clocks after the request)
   * - L2
     - two stores to a UART transmit register merged into one entry and
       lost a character, and an index store merged into an older entry
       passed the data store between them
     - serious
     - a device store takes an entry of its own, a normal store merges only
       into the youngest entry when that entry holds no device store and no
       load was granted since, and forwarding takes each byte from the
       youngest entry that holds it
     - ``test_ls_device.same_address_stores``,
       ``test_ls_device.index_data_pair``, ``test_ls_memory.merging``,
       ``test_ls_memory.forwarding``,
       ``test_ls_memory.load_between_stores``; protocol models
       ``MERGE_DEVICE_STORES``, ``MERGE_AFTER_LOOKUP``,
       ``OLDEST_BYTE_WINS``
   * - L3
     - a device load, or a store to a full buffer, waiting ungranted kept
       the core from halting, so the drain never started
     - serious
     - every request still ungranted at the halt request is withdrawn, the
       high-water mark is derived from the halt path as built, and
       ``HALT_TIMEOUT`` rolls back a core that does not halt
     - ``test_ls_device.device_load_withdrawn``,
       ``test_ls_full.device_load_meets_checkpoint``,
       ``test_ls_full.store_runs_to_mark``,
       ``test_ls_full.mark_under_backpressure``,
       ``test_ls_faults.never_halts``,
       ``test_ls_faults.halt_timeout_in_rollback``; protocol model
       ``NO_WITHDRAW_AT_HALT``. A conforming core never finds the buffer
       full (it peaks at 30 entries), so the full-buffer withdrawal is
       shown by the protocol model only
   * - L4
     - a fetch outstanding at an ``ENABLE`` clear was executed as the first
       instruction of the next run, core B reset at once was compared with
       core A's outputs from before the reset, and a clear in mid-drain
       left half a checkpoint in memory
     - serious
     - the clear finishes outstanding transactions and a drain in progress,
       core B's reset goes through the replay with the comparison masked on
       core B's timeline, and ``ENABLE`` is accepted only with the system
       ports quiet and empties both slots
     - ``test_ls_enable.clear_in_checkpoint``,
       ``test_ls_enable.clear_in_rollback``,
       ``test_ls_enable.clear_with_slow_fetch``,
       ``test_ls_enable.clear_with_slow_loads``,
       ``test_ls_enable.set_refused_while_busy``
   * - L5
     - an alert in the first clock of a 32-store drain with two-clock write
       responses took ``RESET_HOLD + 78`` clocks against a budget of
       ``RESET_HOLD + 74``
     - serious
     - the bounds name the drain in progress ``n``, the system's response
       bound ``L`` and the core's halt bound ``H``, and the drain keeps up
       to 8 writes outstanding so that the ``n + L`` term holds for ``L``
       up to 8
     - ``test_ls_full.alert_at_each_drain_clock``,
       ``test_ls_timing.rollback_duration``,
       ``test_ls_timing.checkpoint_duration``,
       ``test_ls_timing.checkpoint_duration_slow_port``,
       ``test_ls_faults.alert_at_each_step``,
       ``test_ls_faults.mismatch_at_each_step``
   * - L6
     - with ``Stagger`` 4 and a short ``RESET_HOLD`` the comparator still
       saw core B's diverged run after the mask opened, so one fault gave
       two rollbacks
     - minor
     - the masks open on core B's timeline plus the comparator's latency,
       and faults are ignored until ``Stagger + 2`` clocks after core A
       enters reset
     - ``test_ls_stagger`` at every ``Stagger`` from 1 to 4 with
       ``RESET_HOLD`` 1 (targets ``test-ls-stagger1`` to ``test-ls-stagger4``), ``test_ls_faults.one_rollback_per_fault``
   * - L7
     - a drained store answered with an error broke the memory invariant
     - minor
     - such stores are left out of the invariant, counted, logged with
       their address and raised as an interrupt cause
     - ``test_ls_faults.drain_error``,
       ``test_ls_host.counters_and_interrupts``
   * - L8
     - a very short checkpoint interval stopped all progress
     - minor
     - ``CKPT_INTERVAL`` values from 1 to 255 are stored as 256
     - ``test_ls_checkpoint.short_interval``
