"""Decoder tests with slow zero crossings, where a transceiver shows both
receive lines low for a short stretch around every crossing."""

import dataclasses
import random
from types import SimpleNamespace

import cocotb

from dec_bench import DecoderBench, log_report
from dec_ref import Activity, ExpectedWord, Reference
from line import CLOCK_PS, HALF_BIT, IDLE, SYNC_HALF_BITS, Word, off_edge
from patterns import check, displaced
from test_dec import JITTER_PS, gap, random_word, response_words, with_manchester_error

IDLE_CLOCKS = 16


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
    expected, driven = displaced(line, rng, "uniform", jitter_ps, (low, high))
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
