"""Decoder tests of the response limit, a status word and 32 data words
from S of the first sync, and of lines stuck at one level."""

import random

import cocotb

from dec_bench import log_report
from dec_ref import (FOLLOWED_DELIVERY, FOLLOWED_DELIVERY_SPREAD, HELD_CLEAR, HELD_FLAGGED, RESPONSE_LIMIT, WORD_END,
                     Reference)
from line import CLOCK_PS, HIGH, LOW, Word, off_edge
from patterns import PLAIN_CASES, RATES, run_pattern
from test_dec import JITTER_PS, response_words, start

LONGEST_WORDS = 33
LONGEST_RESPONSES = 4
STUCK_CLOCKS = (80_000, 120_000)
# ends of levels after a crossing at the jitter limit, in clocks from End
HELD_SWEEP = range(58, 73)


def response_lengths(bench):
    """Clocks from S of each response's first sync to the end of receiving."""
    first_tags = {sync["cycle"]: sync["tag"] for sync in bench.syncs}
    return [fall - first_tags[rise] for rise, fall in bench._intervals(bench.receiving)
            if rise in first_tags and fall is not None]


def longest_response_test(name, pattern, rate):
    async def test(dut):
        bench, _ = await start(dut)
        rng = random.Random(f"{cocotb.RANDOM_SEED} {name}")
        report = await run_pattern(bench, rng, pattern, False, rate, JITTER_PS,
                                   LONGEST_WORDS * LONGEST_RESPONSES, LONGEST_WORDS)
        log_report(dut, name, report)
        lengths = response_lengths(bench)
        dut._log.info(f"RESULT {name}: receiving ended {min(lengths, default=None)} to "
                      f"{max(lengths, default=None)} clocks after the first S (limit {RESPONSE_LIMIT})")
        assert report.words == LONGEST_WORDS * LONGEST_RESPONSES, f"the reference found {report.words} words"
        assert report.errors == 0, f"{name}: {report.errors} mismatches with the reference"
        assert len(lengths) == LONGEST_RESPONSES, f"{len(lengths)} responses received"
        assert max(lengths) < RESPONSE_LIMIT, "a legal response reached the limit"

    test.__name__ = test.__qualname__ = name
    test.__doc__ = (f"Responses of a status word and 32 data words, {pattern} crossings at "
                    f"+-120 ns, at rate {rate}: every word valid, and receiving and the hold end "
                    f"19 clocks after idle, before the limit.")
    return cocotb.test(test)


for prefix, rate in (("nominal", 1.0),) + RATES:
    for case, pattern in PLAIN_CASES:
        globals()[f"longest_response_{prefix}_{case}"] = longest_response_test(
            f"longest_response_{prefix}_{case}", pattern, rate)


def level_name(level):
    return "high" if level == HIGH else "low"


def limit_figures(bench, line, name):
    """Logs the cycle, from S of the first sync, at which receiving and the
    hold fell in each response the limit ended, and returns their count."""
    reference = Reference(line.events(), bench.clock)
    receiving = bench._intervals(bench.receiving)
    hold = bench._intervals(bench.hold)
    cut = [activity for activity in reference.activities if activity.cut is not None]
    for activity in cut:
        s = activity.first_mid_sync
        fell = next((fall for rise, fall in receiving if s < rise < s + 100), None)
        released = next((fall for rise, fall in hold if rise < s and (fall is None or fall > s)), None)
        bench.dut._log.info(
            f"RESULT {name}: receiving low from S + {None if fell is None else fell - s}, hold from "
            f"S + {None if released is None else released - s} (limit S + {RESPONSE_LIMIT})")
    return len(cut)


def held_word_errors(bench, line, name):
    """Counts the words that a held level follows and that are not handed
    over at End + 83 without a bit-count error, Manchester errors or not."""
    reference = Reference(line.events(), bench.clock)
    seen = {}
    for word in bench.words:
        seen.setdefault(word["tag"], word)
    errors = 0
    for expected in reference.words:
        if expected.held_until is None or not expected.full_length:
            continue
        word = seen.get(expected.tag)
        due = expected.tag + WORD_END + FOLLOWED_DELIVERY
        if word is None or word["bit_count"] or word["cycle"] != due:
            bench.dut._log.error(f"{name}: word of S {expected.tag:#x} seen as {word}, "
                                 f"expected at {due:#x} with no bit-count error")
            errors += 1
    return errors


async def run_line(bench, line, name, tail_clocks=400, hand_over=True):
    """Drives a line and returns the names of the cases that failed, so
    that every case of a test runs. The hand-over of words that a held
    level follows is checked unless hand_over is false."""
    bench.clear()
    await bench.drive(line, tail_clocks)
    report = bench.check(line)
    log_report(bench.dut, name, report)
    late = held_word_errors(bench, line, name) if hand_over else 0
    return [name] if report.errors or late else []


async def run_cut(bench, line, name, tail_clocks=400):
    """As run_line, for a line with one response that reaches the limit."""
    failed = await run_line(bench, line, name, tail_clocks)
    if limit_figures(bench, line, name) != 1:
        bench.dut._log.error(f"{name}: one response must reach the limit")
        return [name]
    return failed


def end_into(word, level, crossing):
    """Sets the last data bit so that the word's last half-bit is opposite
    to the level that follows it, or equal to it."""
    if (word.half_bits()[-1] != level) != crossing:
        word.data ^= 1
    return word


def check_cases(failed):
    assert not failed, "mismatches with the reference in " + ", ".join(failed)


@cocotb.test()
async def response_past_the_limit(dut):
    """Valid contiguous words past the 33rd, from a nominal and a 0.1 % fast
    sender. Receiving and the hold end at the limit, while the 34th word's
    sync is still unconfirmed. The 33rd word and its End stand, the 34th
    word is delivered with a bit-count error and no End, nothing else is
    reported until the line goes idle, and the next response decodes."""
    bench, rng = await start(dut)
    failed = []
    for rate in (1.0, 1.001):
        line = bench.line(rate=rate)
        line.response(response_words(rng, LONGEST_WORDS + rng.randint(3, 8)))
        line.idle(2000 + rng.random())
        line.response(response_words(rng, 2))
        line.idle(400)
        failed += await run_cut(bench, line, f"response past the limit at rate {rate}")
    check_cases(failed)


@cocotb.test()
async def one_word_past_the_longest_response(dut):
    """A status word and 33 data words, contiguous and with nothing after
    them, from a nominal and a 0.1 % slow sender. The limit falls while the
    34th word's sync is being decided, so 33 valid words with their syncs and
    Ends come first, and the 34th is delivered with a bit-count error, no
    sync confirmation and no End."""
    bench, rng = await start(dut)
    failed = []
    for rate in (1.0, 0.999):
        name = f"one word past the longest response at rate {rate}"
        line = bench.line(rate=rate)
        line.response(response_words(rng, LONGEST_WORDS + 1))
        line.idle(2000 + rng.random())
        line.response(response_words(rng, 2))
        line.idle(400)
        failed += await run_cut(bench, line, name)

        words = bench.words[:LONGEST_WORDS + 1]
        flags = [(word["manchester"], word["parity"], word["bit_count"]) for word in words]
        counts = (len(bench.words), len(bench.syncs), len(bench.ends))
        dut._log.info(f"RESULT {name}: words, syncs and ends {counts}, last word's flags {flags[-1:]}")
        if counts != (LONGEST_WORDS + 3, LONGEST_WORDS + 2, LONGEST_WORDS + 2) \
                or flags[:-1] != [(0, 0, 0)] * LONGEST_WORDS or flags[-1][2] != 1:
            dut._log.error(f"{name}: the 34th word must be the only flagged word, with a bit-count error "
                           f"and no sync or End")
            failed.append(name)
    check_cases(failed)


@cocotb.test()
async def word_in_progress_at_the_limit(dut):
    """Eleven bits after the parity of the tenth word move the following
    words so that the limit falls in the data bits of the 33rd. That word
    is handed over with a bit-count error and no End, the tenth one with a
    bit-count error, and nothing follows until the line goes idle."""
    bench, rng = await start(dut)
    failed = []
    for _ in range(2):
        line = bench.line()
        words = response_words(rng, LONGEST_WORDS + 4)
        # the last extra bit ends opposite to the first half of the next sync
        last = 0 if words[10].command else 1
        words[9].extra_bits = [rng.randrange(2) for _ in range(10)] + [last]
        line.response(words)
        line.idle(2000 + rng.random())
        line.response(response_words(rng, 2))
        line.idle(400)
        failed += await run_cut(bench, line, "word in progress at the limit")
    check_cases(failed)


@cocotb.test()
async def stuck_line_after_one_bit(dut):
    """A command or data sync and one data bit, then the line stuck high or
    low for 80,000 to 120,000 clocks. The level lasts past End + 71, so the
    word is handed over at End + 83 with Manchester errors and no bit-count
    error. Receiving and the hold end at the limit, nothing is reported
    until the line goes idle, and the next response decodes."""
    bench, rng = await start(dut)
    failed = []
    for index, level in enumerate((HIGH, LOW, HIGH, LOW)):
        line = bench.line()
        line.response([Word(index < 2, rng.randrange(1 << 16), bits=1)])
        line.stuck(level, rng.randint(*STUCK_CLOCKS) + rng.random())
        line.idle(2000 + rng.random())
        line.response(response_words(rng, 2))
        line.idle(400)
        sync = "command" if index < 2 else "data"
        failed += await run_cut(bench, line, f"{sync} sync and one bit, then stuck {level_name(level)}")
    check_cases(failed)


@cocotb.test()
async def stuck_line_never_idle(dut):
    """A sync and one data bit, then the line stuck for the 70,000 clocks
    to the end of the test. The word is handed over at End + 83 with no
    bit-count error, and receiving and the hold end at the limit and stay
    low."""
    bench, rng = await start(dut)
    line = bench.line()
    line.response([Word(True, rng.randrange(1 << 16), bits=1)])
    line.stuck(rng.choice((HIGH, LOW)), 0)
    check_cases(await run_cut(bench, line, "stuck line that never goes idle", tail_clocks=70_000))


@cocotb.test()
async def word_into_stuck_line(dut):
    """Valid words followed with no idle by a line stuck high or low. The
    level lasts past End + 71, so the last word of each response is handed
    over at End + 83 with no bit-count error. The line goes idle after 100
    to 3,000 clocks, or is stuck past the limit after a status word and 32
    data words, the level continuing the last parity half or beginning with
    a crossing. The limit then falls while the level can still be the first
    half of a sync, so a further word is handed over with a bit-count error
    and no End."""
    bench, rng = await start(dut)
    line = bench.line()
    for _ in range(12):
        line.idle(600 + rng.random())
        line.response(response_words(rng, rng.randint(1, 4)))
        line.stuck(rng.choice((HIGH, LOW)), rng.uniform(100, 3000))
    line.idle(400)
    failed = await run_line(bench, line, "words into a stuck line")

    for level in (HIGH, LOW):
        for crossing in (False, True):
            line = bench.line()
            words = response_words(rng, LONGEST_WORDS)
            end_into(words[-1], level, crossing)
            line.response(words)
            line.stuck(level, rng.randint(*STUCK_CLOCKS))
            line.idle(2000)
            line.response(response_words(rng, 1))
            line.idle(400)
            how = "after a crossing" if crossing else "from the parity half"
            failed += await run_cut(bench, line, f"33 words into a line stuck {level_name(level)} {how}")

    check_cases(failed)


def held_band(bench, cases, name):
    """Logs, for each sign of the crossing, the longest level that was
    flagged, the shortest that was not, and the hand-over of the words
    that were not, all in clocks from End, and returns the name of the case
    when a hand-over falls outside its specified spread."""
    seen = {}
    late_or_early = []
    for word in bench.words:
        seen.setdefault(word["tag"], word)
    for sign in (-1, 1):
        words = [(clocks, tag, seen[tag]) for case_sign, clocks, tag in cases if case_sign == sign and tag in seen]
        flagged = [clocks for clocks, _, word in words if word["bit_count"]]
        clear = [clocks for clocks, _, word in words if not word["bit_count"]]
        hand_over = [word["cycle"] - tag - WORD_END for _, tag, word in words if not word["bit_count"]]
        bench.dut._log.info(
            f"RESULT {name}, crossing {sign * JITTER_PS // 1000:+d} ns: levels to End + {HELD_SWEEP.start} "
            f"to {HELD_SWEEP.stop - 1}, flagged up to End + {max(flagged, default=None)}, not flagged from "
            f"End + {min(clear, default=None)}, handed over at End + {min(hand_over, default=None)} to "
            f"{max(hand_over, default=None)} (specified: flagged before End + {HELD_FLAGGED}, not from "
            f"End + {HELD_CLEAR}, handed over at End + {FOLLOWED_DELIVERY})")
        first, last = FOLLOWED_DELIVERY_SPREAD
        if any(not first <= cycle <= last for cycle in hand_over):
            late_or_early.append(f"{name}, crossing {sign * JITTER_PS // 1000:+d} ns: hand-over outside "
                                 f"End + {first} to {last}")
    return late_or_early


@cocotb.test()
async def held_level_after_a_crossing_at_the_jitter_limit(dut):
    """A data word followed by a high or low level that begins with a
    crossing 120 ns early or late and ends 58 to 72 clocks after End, from a
    nominal sender and one 0.1 % fast and slow. A level that ends before
    End + 60 gives a bit-count error and one that lasts to End + 71 gives
    none, and those words are handed over from End + 78 to End + 89."""
    bench, rng = await start(dut)
    failed = []
    for rate in (1.0, 1.001, 0.999):
        line = bench.line(rate=rate)
        cases = []
        for sign in (-1, 1):
            for level in (HIGH, LOW):
                for clocks in HELD_SWEEP:
                    line.idle(300 + rng.random())
                    mid_sync = line.response([end_into(Word(False, rng.randrange(1 << 16)), level, True)])[0]

                    # the level ends a whole number of clocks after End (S + 1184) at any rate
                    line.stuck(level, (mid_sync - line.now) / CLOCK_PS + WORD_END + clocks)
                    line.transitions[-1][0] += sign * JITTER_PS
                    cases.append((sign, clocks, bench.clock.cycle(bench.clock.clocks(off_edge(mid_sync)))))
        line.idle(400)
        name = f"levels after a crossing at the jitter limit at rate {rate}"
        failed += await run_line(bench, line, name, hand_over=False)
        failed += held_band(bench, cases, name)
    check_cases(failed)
