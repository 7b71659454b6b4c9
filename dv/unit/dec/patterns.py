"""Zero-crossing displacement patterns for the decoder's jitter tests."""

import dataclasses
from types import SimpleNamespace

from bus import crossing_factors
from dec_bench import Report
from dec_ref import Reference
from line import CLOCK_PS, HIGH, IDLE, LOW, off_edge
from test_dec import JITTER_PS, random_word, response_words

# the shortest idle gap between responses: the hold of one response has
# dropped 19 clocks after its end before the next onset raises it again
MIN_GAP = 24

# longest slow crossing, below the 16 idle clocks that end a response
SLOW_WIDTH = 14

# a slow crossing lies at the middle of its stretch, to one clock
TAG_TOLERANCE = 1

PLAIN_CASES = [
    ("late_crossings", "late"),
    ("early_crossings", "early"),
    ("alternating_crossings", "alternating"),
    ("early_and_late_runs", "runs"),
    ("random_sign_crossings", "random_sign"),
    ("random_sign_transitions", "random_sign_all"),
    ("uniform_crossings", "uniform"),
]

# patterns that move onsets and ends as well as the zero crossings
MOVING_ENDS = ("random_sign_all", "uniform")

# sender bit rates off nominal by the 0.1 % stability of a transmitter
RATES = (("sender_fast", 1.001), ("sender_slow", 0.999))

# a sender off nominal sends messages of this many contiguous words
RATE_MESSAGE_WORDS = 32

# test name, pattern, slow crossings, sender bit rate
CASES = ([(name, pattern, False, 1.0) for name, pattern in PLAIN_CASES]
         + [(f"slow_{name}", pattern, True, 1.0) for name, pattern in PLAIN_CASES]
         + [(f"{prefix}_{name}", pattern, False, rate) for prefix, rate in RATES
            for name, pattern in PLAIN_CASES])


def slow_widths(jitter_ps):
    """Widths in clocks of a slow crossing whose stretch fits within twice the
    peak displacement, or None where no stretch of a clock fits."""
    high = min(SLOW_WIDTH, 2 * jitter_ps / CLOCK_PS)
    if high < 1:
        return None
    return 1, high


def displaced(line, rng, pattern, jitter_ps, widths=None):
    """Expected and driven copies of a line.

    The sign patterns move every zero crossing by exactly the peak, early or
    late; onsets and ends are not zero crossings and stay in place, except
    in random_sign_all, which moves them by the peak as well. The uniform
    pattern moves every transition, onsets and ends included, by its own
    uniform offset. With widths, a crossing in the driven copy is an
    idle stretch of that many clocks, and the expected copy has the crossing
    at its middle. The stretch's far end then lies at the pattern's
    displacement, so both ends stay within the peak."""
    expected = line.copy()
    driven = line.copy()
    driven.transitions = []
    signs = None if pattern == "uniform" else crossing_factors(pattern.removesuffix("_all"), rng)
    levels = (HIGH, LOW)
    for index, (time_ps, level) in enumerate(line.transitions):
        before = line.transitions[index - 1][1] if index else IDLE
        crossing = before in levels and level in levels
        width = round(rng.uniform(*widths) * CLOCK_PS) if crossing and widths else 0
        reach = max(jitter_ps - (width + 1) // 2, 0)
        if signs is None:
            shift = rng.uniform(-reach, reach)
        elif crossing or pattern in MOVING_ENDS:
            shift = next(signs) * reach
        else:
            shift = 0
        middle = time_ps + round(shift)
        expected.transitions[index][0] = middle
        if width:
            driven.transitions.append([middle - width // 2, IDLE])
        driven.transitions.append([middle - width // 2 + width, level])
    expected._check_order()
    driven._check_order()
    return expected, driven


def reported(bench, expected, tolerance):
    """The expected words and activities with each S replaced by the tag the
    decoder reported for it, where that tag lies within the tolerance of S,
    so that the bench's exact checks of syncs, ends and holds apply."""
    first_seen = {}
    for number, sync in enumerate(bench.syncs):
        first_seen.setdefault(sync["tag"], number)

    def tag_near(tag):
        found = [(first_seen[near], near) for near in range(tag - tolerance, tag + tolerance + 1)
                 if near in first_seen]
        return min(found)[1] if found else tag

    return SimpleNamespace(
        words=[dataclasses.replace(word, tag=tag_near(word.tag)) for word in expected.words],
        activities=[dataclasses.replace(activity, first_mid_sync=tag_near(activity.first_mid_sync))
                    if activity.synced else activity for activity in expected.activities])


def as_sent(clock, line, moved):
    """The words and activities of a line as sent, each time point taken from
    the moved copy. Every word's content then comes from the undisplaced
    line, which holds at any displacement."""
    reference = Reference(line.events(), clock)

    def cycle(time_ps):
        return clock.cycle(clock.clocks(off_edge(time_ps)))

    moved_cycle = {cycle(time_ps): cycle(change[0]) for (time_ps, _), change in
                   zip(line.transitions, moved.transitions)}
    moved_cycle[None] = None
    return SimpleNamespace(
        words=[dataclasses.replace(word, tag=moved_cycle[word.tag]) for word in reference.words],
        activities=[dataclasses.replace(activity, onset=moved_cycle[activity.onset],
                                        idle=moved_cycle[activity.idle],
                                        first_mid_sync=moved_cycle[activity.first_mid_sync])
                    for activity in reference.activities])


def check(bench, expected, tolerance=TAG_TOLERANCE):
    report = Report(words=len(expected.words))
    bench._check_words(expected, report, tolerance)
    bench.check_counts(report)
    seen = reported(bench, expected, tolerance)
    bench._check_syncs(seen, report)
    bench._check_ends(seen, report)
    bench._check_hold(seen, report, True)
    return report


def gap(rng, floor):
    """Idle clocks before a response, from the floor upwards."""
    draw = rng.random()
    if draw < 0.3:
        return rng.uniform(floor, floor + 16)
    if draw < 0.5:
        return rng.uniform(floor + 16, 150)
    return rng.uniform(150, 600)


def traffic(line, rng, words, floor, length=None):
    """Responses of 1 to 33 contiguous words, or of the given length, most of
    them a status word and data words, the rest words of either sync type."""
    sent = 0
    while sent < words:
        count = min(length or rng.randint(1, 33), words - sent)
        line.idle(gap(rng, floor))
        if rng.random() < 0.25:
            line.response([random_word(rng) for _ in range(count)])
        else:
            line.response(response_words(rng, count))
        sent += count
    line.idle(400)


async def run_pattern(bench, rng, pattern, slow, rate, jitter_ps, words, length=None):
    """Drives one pattern and returns the report against the reference.
    Without a length, a sender off nominal sends responses of
    RATE_MESSAGE_WORDS words and a nominal one those that traffic() draws."""
    floor = MIN_GAP
    if pattern in MOVING_ENDS:
        floor += 2 * jitter_ps / CLOCK_PS
    if length is None and rate != 1.0:
        length = RATE_MESSAGE_WORDS
    line = bench.line(rate=rate)
    traffic(line, rng, words, floor, length)
    widths = slow_widths(jitter_ps) if slow else None
    moved, driven = displaced(line, rng, pattern, jitter_ps, widths)
    bench.clear()
    await bench.drive(driven)
    return check(bench, as_sent(bench.clock, line, moved), TAG_TOLERANCE if widths else 0)

