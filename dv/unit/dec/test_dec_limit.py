"""Decoder tests of the response limit, a status word and 32 data words
from S of the first sync, and of lines stuck at one level."""

import random

import cocotb

from dec_bench import log_report
from dec_ref import RESPONSE_LIMIT, Reference
from line import HIGH, LOW, Word
from patterns import PLAIN_CASES, RATES, run_pattern
from test_dec import JITTER_PS, response_words, start

LONGEST_WORDS = 33
LONGEST_RESPONSES = 4
STUCK_CLOCKS = (80_000, 120_000)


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


async def run_cut(bench, line, name, tail_clocks=400):
    """Drives a line with one response that reaches the limit and returns
    the names of the cases that failed, so that every case of a test runs."""
    bench.clear()
    await bench.drive(line, tail_clocks)
    report = bench.check(line)
    log_report(bench.dut, name, report)
    if limit_figures(bench, line, name) != 1:
        bench.dut._log.error(f"{name}: one response must reach the limit")
        return [name]
    return [name] if report.errors else []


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
    low for 80,000 to 120,000 clocks. The word has Manchester errors and a
    bit-count error, receiving and the hold end at the limit, nothing is
    reported until the line goes idle, and the next response decodes."""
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
    to the end of the test. Receiving and the hold end at the limit and
    stay low."""
    bench, rng = await start(dut)
    line = bench.line()
    line.response([Word(True, rng.randrange(1 << 16), bits=1)])
    line.stuck(rng.choice((HIGH, LOW)), 0)
    check_cases(await run_cut(bench, line, "stuck line that never goes idle", tail_clocks=70_000))


@cocotb.test()
async def word_into_stuck_line(dut):
    """Valid words followed with no idle by a line stuck high or low. The
    level after the last parity bit is neither a quiet line nor a sync, so
    that word has a bit-count error. The line goes idle after 100 to 3,000
    clocks, or is stuck past the limit after a status word and 32 data
    words."""
    bench, rng = await start(dut)
    line = bench.line()
    for _ in range(12):
        line.idle(600 + rng.random())
        line.response(response_words(rng, rng.randint(1, 4)))
        line.stuck(rng.choice((HIGH, LOW)), rng.uniform(100, 3000))
    line.idle(400)
    bench.clear()
    await bench.drive(line)
    report = bench.check(line)
    log_report(dut, "words into a stuck line", report)
    failed = ["words into a stuck line"] if report.errors else []
    for level in (HIGH, LOW):
        line = bench.line()
        line.response(response_words(rng, LONGEST_WORDS))
        line.stuck(level, rng.randint(*STUCK_CLOCKS))
        line.idle(2000)
        line.response(response_words(rng, 1))
        line.idle(400)
        failed += await run_cut(bench, line, f"33 words into a line stuck {level_name(level)}")
    check_cases(failed)
