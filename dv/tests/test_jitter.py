"""Response times and word tags with the RTs' zero crossings at exactly
+-120 ns in fixed patterns.

S is the mid-sync crossing as it reaches the pins. Each patterned reply
puts its status word's crossing in the pin cycle that its response time
names, and every later word's S 1280 clocks after the one before, so the
model's response times and tags hold to one clock. The other crossings
follow the pattern."""

import random

import cocotb

from bus import PERIOD_PS, WORD
from rt import Behaviour, Reply
from test_corners import corner_setup, next_round, run_sweep
from transfers import Replies, make_descriptor, run

JITTER_PS = 120_000
PATTERNS = ("late", "early", "alternating", "runs", "random_sign")


def check_placement(scenario):
    """Every RT response on the line has its first S in the pin cycle its
    RT recorded, and each later S exactly one word after the one before."""
    bench = scenario.bench
    checker = scenario.checker
    placed = {}
    for monitor in bench.lines:
        for item in monitor.transmissions:
            if item.words:
                placed[(monitor.bus, bench.timebase.cycle(item.words[0].mid_ps + bench.xcvr_delay_ps))] = item
    count = 0
    for terminal in bench.rts.terminals.values():
        for sent in terminal.sent:
            item = placed.get((sent.bus, sent.mid_cycle))
            if not checker.expect(item is not None, f"RT {sent.rt}: no response with S in pin cycle"
                                                    f" {sent.mid_cycle} on bus {'AB'[sent.bus]}"):
                continue
            count += 1
            steps = [later.mid_ps - earlier.mid_ps for earlier, later in zip(item.words, item.words[1:])]
            checker.expect(all(step == WORD * PERIOD_PS for step in steps),
                           f"RT {sent.rt}: S of the words at {sent.mid_cycle} not one word apart: {steps}")
    return count


@cocotb.test()
async def response_time_swept_with_patterned_crossings(dut):
    """Response times from 10 clocks below RESP_MIN to 10 past TIMEOUT, every clock, then the edges of the
    reset window, with every RT crossing at exactly +-120 ns in one of the patterns."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await corner_setup(dut, "response_time_swept_with_patterned_crossings", resp_min=260,
                                         resp_max=300, timeout=330)
    bench.rts.pattern_replies(JITTER_PS, PATTERNS)
    deviations, outcomes = await run_sweep(scenario, rng, range(250, 341))
    placed = check_placement(scenario)
    dut._log.info(f"narrow window: outcomes {dict(outcomes)}, response time error {dict(deviations)},"
                  f" {placed} responses placed")
    first = scenario.checker

    scenario = await next_round(bench, "response_time_swept_with_patterned_crossings_reset_window")
    more, outcomes = await run_sweep(scenario, rng, (250, 255, 256, 257, 500, 767, 768, 769, 895, 896, 897, 898))
    placed = check_placement(scenario)
    dut._log.info(f"reset window: outcomes {dict(outcomes)}, response time error {dict(more)},"
                  f" {placed} responses placed, patterns {dict(bench.rts.pattern_counts)}")
    first.errors += scenario.checker.errors
    first.check()


@cocotb.test()
async def tagged_words_with_patterned_crossings(dut):
    """RT-BC, RT-RT and mode-code data into tagged buffers, each reply in one crossing pattern; every stored
    tag is the S of its word at the pins, to one clock."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await corner_setup(dut, "tagged_words_with_patterned_crossings", resp_min=250,
                                         resp_max=800, timeout=900)
    bench.rts.pattern_replies(JITTER_PS, PATTERNS)
    replies = Replies()
    kinds = ("rt_bc", "rt_rt", "mode_rt_data")
    order = []
    for index in range(1, 31):
        kind = kinds[index % len(kinds)]
        rt = index % 15 + 1
        bus = index // len(kinds) & 1
        sender = None
        if kind == "rt_rt":
            sender = rt + 15
            replies.add(sender, Reply(response_time=rng.randrange(260, 790)))
        replies.add(rt, Reply(response_time=rng.randrange(260, 790)))
        scenario.add(index, make_descriptor(scenario, rng, kind, rt, bus, words=rng.randrange(1, 33), sender=sender,
                                            tag_words=True))
        order.append(index)
    replies.apply(scenario, Behaviour, Reply(response_time=420))
    await run(scenario, order, check=False)
    placed = check_placement(scenario)
    dut._log.info(f"{placed} responses placed, patterns {dict(bench.rts.pattern_counts)}")
    scenario.checker.check()
