"""Response times and word tags with the RTs' zero crossings at exactly
+-120 ns in fixed patterns.

S is the mid-sync crossing as it reaches the pins. Each patterned reply
puts its status word's crossing in the pin cycle that its response time
names, and every later word's S 1280 clocks after the one before, so the
model's response times and tags hold to one clock. The other crossings
follow the pattern."""

import random

import cocotb

from bus import END_AFTER_SYNC, PERIOD_PS, WORD
from model_corners import CornerModel, CornerScenario
from regs import REGS
from rt import Behaviour, Reply
from test_corners import corner_setup, next_round, run_sweep
from transfers import Replies, make_descriptor, run

JITTER_PS = 120_000
PATTERNS = ("late", "early", "alternating", "runs", "random_sign")

# RT bit rates 0.1 % fast and 0.1 % slow, the stability a transmitter keeps
OFF_NOMINAL_RATES = (1.001, 0.999)


class OffNominalModel(CornerModel):
    """The corner model with the last S of each reply taken from the pin
    cycles its RT recorded, where a sender off the nominal bit rate has moved
    it from the 1280-clock grid. The response's end and P2 follow it."""

    def __init__(self, *args, last_mids=None, **options):
        super().__init__(*args, **options)
        self.last_mids = last_mids or {}

    def window(self, index, attempt_number, bus, rt, reply, returned, p, cmd, silent=False, unexpected=None):
        result, response = super().window(index, attempt_number, bus, rt, reply, returned, p, cmd, silent,
                                          unexpected)
        last = None if reply is None else self.last_mids.get((bus, p + reply.response_time))
        if last is None or result.last_mid is None:
            return result, response
        if result.reference == result.last_mid + END_AFTER_SYNC:
            result.reference = last + END_AFTER_SYNC
        result.last_mid = last
        return result, response


class OffNominalScenario(CornerScenario):
    def predict(self, **options):
        last_mids = {(sent.bus, sent.mid_cycle): sent.mid_cycles[-1]
                     for terminal in self.bench.rts.terminals.values() for sent in terminal.sent
                     if sent.mid_cycles}
        end_counts = {index: row >> REGS.RES_END_COUNT_SHIFT & REGS.RES_END_COUNT_MASK
                      for index, row in self.first_rows.items()}
        self.model = OffNominalModel(self.settings, self.descriptors, self.behaviours, end_counts,
                                     failsafe=self.failsafe, last_mids=last_mids, **options)
        self.model.health_changes = list(self.health_changes)
        self.model.run_frames(self.lists, self.ticks, self.frames)
        return self.model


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
            if sent.mid_cycles:
                mids = [bench.timebase.cycle(word.mid_ps + bench.xcvr_delay_ps) for word in item.words]
                checker.equal(mids, sent.mid_cycles, f"RT {sent.rt}: S of the words at {sent.mid_cycle}")
                continue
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


async def tagged_transfers(dut, name, rates=(1.0,), words=None):
    """Thirty RT-BC, RT-RT and mode-code transfers into tagged buffers, each
    reply in one crossing pattern, with the RTs' bit rates taken in turn
    from rates; words sets the data words of a transfer, random when None."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, corner = await corner_setup(dut, name, resp_min=250, resp_max=800, timeout=900)
    scenario = OffNominalScenario(bench, corner.settings, name)
    bench.rts.pattern_replies(JITTER_PS, PATTERNS)
    replies = Replies()
    kinds = ("rt_bc", "rt_rt", "mode_rt_data")
    order = []
    for index in range(1, 31):
        kind = kinds[index % len(kinds)]
        rt = index % 15 + 1
        bus = index // len(kinds) & 1
        rate = rates[index % len(rates)]
        sender = None
        if kind == "rt_rt":
            sender = rt + 15
            replies.add(sender, Reply(response_time=rng.randrange(260, 790), rate=rate))
        replies.add(rt, Reply(response_time=rng.randrange(260, 790), rate=rate))
        count = words if words is not None else rng.randrange(1, 33)
        scenario.add(index, make_descriptor(scenario, rng, kind, rt, bus, words=count, sender=sender,
                                            tag_words=True))
        order.append(index)
    replies.apply(scenario, Behaviour, Reply(response_time=420))
    await run(scenario, order, check=False)
    placed = check_placement(scenario)
    drift = max((abs(sent.mid_cycles[-1] - sent.word_mid(0) - WORD * (len(sent.mid_cycles) - 1))
                 for terminal in bench.rts.terminals.values() for sent in terminal.sent if sent.mid_cycles),
                default=0)
    dut._log.info(f"{placed} responses placed, patterns {dict(bench.rts.pattern_counts)},"
                  f" last S up to {drift} clocks off the 1280-clock grid")
    scenario.checker.check()


@cocotb.test()
async def tagged_words_with_patterned_crossings(dut):
    """RT-BC, RT-RT and mode-code data into tagged buffers, each reply in one crossing pattern; every stored
    tag is the S of its word at the pins, to one clock."""
    await tagged_transfers(dut, "tagged_words_with_patterned_crossings")


@cocotb.test()
async def replies_off_the_nominal_bit_rate(dut):
    """The same transfers of 32 data words from RTs whose bit rate is 0.1 % fast or 0.1 % slow, each reply
    in one crossing pattern at +-120 ns; every word is stored, and every tag is the S of its word at the pins,
    to one clock, although the last S of a response lies about 41 clocks from the nominal grid."""
    await tagged_transfers(dut, "replies_off_the_nominal_bit_rate", OFF_NOMINAL_RATES, words=32)
