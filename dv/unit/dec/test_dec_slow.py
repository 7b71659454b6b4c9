"""Decoder tests with slow zero crossings, where a transceiver shows both
receive lines low for a short stretch around every crossing."""

import copy
import dataclasses
import random
from types import SimpleNamespace

import cocotb

from dec_bench import DecoderBench, Report, log_report
from dec_ref import Activity, ExpectedWord, Reference
from line import CLOCK_PS, HALF_BIT, HIGH, IDLE, LOW, SYNC_HALF_BITS, Word, off_edge
from test_dec import JITTER_PS, gap, random_word, response_words, with_manchester_error

# a slow crossing lies at the middle of its stretch, to one clock
TAG_TOLERANCE = 1
IDLE_CLOCKS = 16


def slowed(line, rng, low, high, jitter_ps=0):
    """Expected and driven copies of a line. In the driven copy every
    crossing between two bus levels becomes an idle stretch of low to high
    clocks, and in the expected copy the crossing lies at the middle of that
    stretch. With jitter every transition moves, but a stretch as a whole
    stays within the jitter limit of its nominal crossing."""
    expected = copy.deepcopy(line)
    driven = copy.deepcopy(line)
    driven.transitions = []
    levels = (HIGH, LOW)
    for index, (time_ps, level) in enumerate(line.transitions):
        before = line.transitions[index - 1][1] if index else IDLE
        if before in levels and level in levels:
            width = round(rng.uniform(low, high) * CLOCK_PS)
        else:
            width = 0
        limit = max(jitter_ps - width / 2, 0)
        middle = time_ps + round(rng.uniform(-limit, limit))
        expected.transitions[index][0] = middle
        if width:
            driven.transitions.append([middle - width // 2, IDLE])
        driven.transitions.append([middle - width // 2 + width, level])
    expected._check_order()
    driven._check_order()
    return expected, driven


def reported(bench, expected):
    """The expected words and activities with each S replaced by the tag the
    decoder reported for it, where that tag lies within one clock of S, so
    that the bench's exact checks of syncs, ends and holds apply."""
    def tag_near(tag):
        return next((sync["tag"] for sync in bench.syncs if abs(sync["tag"] - tag) <= TAG_TOLERANCE), tag)

    return SimpleNamespace(
        words=[dataclasses.replace(word, tag=tag_near(word.tag)) for word in expected.words],
        activities=[dataclasses.replace(activity, first_mid_sync=tag_near(activity.first_mid_sync))
                    if activity.synced else activity for activity in expected.activities])


def check(bench, expected):
    report = Report(words=len(expected.words))
    bench._check_words(expected, report, TAG_TOLERANCE)
    bench.check_counts(report)
    seen = reported(bench, expected)
    bench._check_syncs(seen, report)
    bench._check_ends(seen, report)
    bench._check_hold(seen, report, True)
    return report


async def start(dut):
    bench = DecoderBench(dut)
    await bench.start()
    return bench, random.Random(cocotb.RANDOM_SEED)


async def run(bench, driven, expected, name):
    bench.clear()
    await bench.drive(driven)
    report = check(bench, expected)
    log_report(bench.dut, name, report)
    assert report.words > 0, f"{name}: nothing expected"
    assert report.errors == 0, f"{name}: {report.errors} mismatches with the reference"


async def run_slowed(bench, rng, line, name, low=1, high=14, jitter_ps=0):
    expected, driven = slowed(line, rng, low, high, jitter_ps)
    await run(bench, driven, Reference(expected.events(), bench.clock), name)


def responses(bench, rng, count):
    line = bench.line()
    for _ in range(count):
        line.idle(gap(rng))
        if rng.random() < 0.25:
            line.response([random_word(rng) for _ in range(rng.randint(1, 6))])
        else:
            line.response(response_words(rng, rng.randint(1, 6)))
    line.idle(400)
    return line


@cocotb.test()
async def slow_crossings(dut):
    """Every crossing passes through 1 to 14 idle clocks, with the crossing
    phase swept across the clock."""
    bench, rng = await start(dut)
    await run_slowed(bench, rng, responses(bench, rng, 60), "slow crossings")


@cocotb.test()
async def wide_dead_band(dut):
    """Every crossing passes through 12 to 14 idle clocks."""
    bench, rng = await start(dut)
    await run_slowed(bench, rng, responses(bench, rng, 40), "wide dead band", low=12)


@cocotb.test()
async def slow_crossings_with_jitter(dut):
    """Slow crossings under the full jitter limit, which both ends of every
    stretch keep."""
    bench, rng = await start(dut)
    await run_slowed(bench, rng, responses(bench, rng, 100), "slow crossings with jitter",
                     jitter_ps=JITTER_PS)


@cocotb.test()
async def slow_crossings_with_errors(dut):
    """Manchester, parity, short and long words with slow crossings."""
    bench, rng = await start(dut)
    line = bench.line()
    for _ in range(10):
        line.idle(gap(rng))
        words = response_words(rng, 3)
        with_manchester_error(rng, words[-1])
        line.response(words)
        line.idle(gap(rng))
        line.response([Word(rng.random() < 0.5, rng.randrange(1 << 16), parity_error=True)])
        line.idle(gap(rng))
        line.response([Word(rng.random() < 0.5, rng.randrange(1 << 16), bits=rng.randint(2, 16))])
        line.idle(gap(rng))
        line.response([Word(rng.random() < 0.5, rng.randrange(1 << 16), extra_bits=[1, 0])])
    line.idle(400)
    await run_slowed(bench, rng, line, "slow crossings with errors", jitter_ps=JITTER_PS)


@cocotb.test()
async def idle_at_crossing(dut):
    """An idle stretch of 16 clocks or more at a crossing in the data bits is
    an idle line: the word ends there as a short word, and the rest of it is
    new activity that forms no sync."""
    bench, rng = await start(dut)
    clock = bench.clock
    for _ in range(16):
        line = bench.line()
        mid_sync = line.response([random_word(rng)])[0]
        line.idle(400)
        reference = Reference(line.events(), clock)
        word = reference.words[0]
        activity = reference.activities[0]

        crossings = [index for index, (time_ps, level) in enumerate(line.transitions)
                     if level != IDLE and line.transitions[index - 1][1] != IDLE
                     and time_ps > mid_sync + SYNC_HALF_BITS * HALF_BIT * CLOCK_PS]
        index = rng.choice(crossings[:-1])
        time_ps, level = line.transitions[index]
        width = round(rng.choice([IDLE_CLOCKS, rng.uniform(IDLE_CLOCKS, 40)]) * CLOCK_PS)
        cut = time_ps - width // 2
        line.transitions[index:index + 1] = [[cut, IDLE], [cut + width, level]]

        def cycle(time_ps):
            return clock.cycle(clock.clocks(off_edge(time_ps)))

        expected = SimpleNamespace(
            words=[ExpectedWord(tag=word.tag, command=word.command, data=None, manchester=None,
                                parity=None, bit_count=1, contiguous=0, full_length=False)],
            activities=[
                dataclasses.replace(activity, idle=cycle(cut)),
                Activity(onset=cycle(cut + width), idle=activity.idle, synced=False,
                         first_mid_sync=None),
            ])
        await run(bench, line, expected, "idle at a crossing")
