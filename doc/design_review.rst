Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second time later by reading the plan
against the requirements. Each row gives the failing case they showed, its
severity, the fix now in the specification or the reason for none, and the
test or run that covers it. "Not yet covered" means that no test exercises
the case yet.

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
     - not yet covered
   * - 2
     - a busy RT sent only its status to a 32-word RT-BC and the attempt
       failed as a format error, demoting a good bus
     - serious
     - outcome order: a valid status with message error or busy is a
       status-only reply
     - not yet covered
   * - 3
     - fit check used figures that the run did not keep to (silent windows
       left out, registers sampled at start, gap expiry ignored)
     - serious
     - one snapshot at capture for duration and run; ``TIMEOUT`` for every
       window; earliest start includes the gap
     - not yet covered
   * - 4
     - ping-pong buffer resolved at lookahead capture, so a run filled the
       buffer the host had been told was complete
     - serious
     - ping-pong state in flops, read at acceptance and updated at the end
     - not yet covered
   * - 5
     - capture read the old command words and the new buffers of a
       descriptor being rewritten
     - serious
     - one configuration row, written whole by commit in one RAM cycle
     - not yet covered
   * - 6
     - a tick or an ``ENABLE`` clear could end a message twice or never
     - serious
     - started means first sync on the pins; a withdrawal meeting a start
       resolves as started
     - not yet covered
   * - 7
     - noise on the failed bus held a retry on the other bus for up to the
       fail-safe time
     - serious
     - hold for one sync decision time after an onset, and through a
       confirmed response only
     - not yet covered
   * - 8
     - a full event log dropped the failures and late starts that the
       invariants need
     - serious
     - saturating counters that never drop
     - not yet covered
   * - 9
     - a schedule offset of 0 was always late
     - serious
     - lookahead across frames and arming with a target frame time
     - not yet covered
   * - 10
     - a realistic schedule did not fit the RAM map with 32-byte descriptors
     - serious
     - 16-byte descriptors
     - not yet covered
   * - 11
     - the host could read the log write index between the two row writes
     - minor
     - the index advances after both rows
     - not yet covered
   * - 12
     - a health snapshot could mix two selections
     - minor
     - four words latched at once, write response held
     - not yet covered
   * - 13
     - an instance re-enabled alone restarted out of phase
     - minor
     - ``START_TIME``
     - not yet covered
   * - 14
     - RT-RT with a silent transmitter was a format error, so a
       no-response-only policy never retried
     - minor
     - counted as no response from the transmitting RT, status logged as
       unexpected
     - not yet covered
   * - 15
     - AXI access during the post-reset clear was undefined
     - minor
     - served, only ``ENABLE`` refused
     - not yet covered
   * - 16
     - a fail-safe trip left ``P`` and ``D`` undefined
     - minor
     - the trip restarts the gap timer; ``FAILSAFE`` at least 34 words
     - not yet covered
   * - 17
     - demotion raced the next acceptance, and the threshold compare was
       unclear
     - minor
     - bitmap updated before acceptance, compare "at least", restore clears
       the counts
     - not yet covered
   * - 18
     - invariant 1 could not be decided at the pins
     - minor
     - arriving means the first edge came at least the input latency before
       the start
     - not yet covered
   * - 19
     - an aperiodic head that never fits blocked the queue
     - minor
     - it fails at once; flush command
     - not yet covered
   * - 20
     - data pulses of 79 clocks against sync halves of 81
     - minor
     - confirm a sync at 76 clocks per half, only where a sync can start
     - not yet covered
   * - 21
     - the fit-check sum could wrap in 24 bits
     - minor
     - 26-bit compare without wrap-around
     - not yet covered
   * - 22
     - data-word tags were kept nowhere
     - minor
     - tagged buffers store the low 16 tag bits beside each word
     - not yet covered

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
     - not yet covered
   * - S2
     - an aperiodic head too long for every gap of the schedule, but shorter
       than a minor frame, blocked the queue for ever
     - serious
     - a head that has not fitted for one major frame ends as
       ``FIT_TIMEOUT``
     - not yet covered
   * - S3
     - after a format error in the transmitting RT's response, the retry
       collided with the receiving RT's status
     - serious
     - the attempt stays open through the receiving RT's window
     - not yet covered
   * - S4
     - mode codes 2 and 18 read back a retained message error and failed
     - minor
     - message error and busy do not fail these two codes; code 18's data
       word is accepted
     - not yet covered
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
     - not yet covered
