import random

import cocotb

from bench import Bench
from model import Descriptor, Settings
from rt import Behaviour, Reply, command
from scenario import Scenario

FRAME = 100_000
SHORT_FRAME = 12_000


def pack(spans, gap, limit, margin=64):
    """Offsets for messages of the given spans, each frame starting at offset 0."""
    frames = [[]]
    offset = 0
    for index, span in spans:
        if frames[-1] and offset + span + gap > limit:
            frames.append([])
            offset = 0
        frames[-1].append((index, offset))
        offset += span + gap + margin
    return frames


def bc_rt_span(words, response_time):
    return 1280 * (words + 1) - 32 + response_time + 1184


async def run_bc_rt(dut, name, lengths, frame):
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    await bench.start()
    await bench.wait_clear()

    rng.shuffle(lengths)
    response = {rt: rng.randrange(300, 700) for rt in range(1, 31)}
    descriptors = []
    for k, words in enumerate(lengths):
        rt = 1 + k % 30
        descriptors.append((k + 1, rt, words))
    settings = Settings(minor_period=frame, gap=128)
    spans = [(index, bc_rt_span(words, response[rt])) for index, rt, words in descriptors]
    frames = pack(spans, settings.gap, frame - 2000)

    scenario = Scenario(bench, settings, name)
    for rt, time in response.items():
        scenario.behave(rt, Behaviour(Reply(response_time=time)))
    for index, rt, words in descriptors:
        row = scenario.allocate(words)
        scenario.fill(row, [rng.randrange(0x10000) for _ in range(words)])
        subaddress = rng.randrange(1, 31)
        scenario.add(index, Descriptor(command(rt, 0, subaddress, words & 31), buffer0=row,
                                       log_success=index % 4 == 0))
    scenario.lists = [[] for _ in frames]
    for minor, entries in enumerate(frames):
        for index, offset in entries:
            scenario.schedule(minor, index, offset)
    scenario.guard(len(frames))

    await scenario.load()
    await scenario.run_frames(len(frames))
    await scenario.collect()
    model = scenario.predict()
    worst = await scenario.verify()
    dut._log.info(f"scheduled start deviation: worst {worst} clocks over {len(model.messages)} starts")
    scenario.checker.check()


@cocotb.test()
async def bc_rt_every_length_scheduled_on_bus_a(dut):
    """BC-RT of 1 to 32 words on bus A at their offsets, offset 0 in every frame."""
    await run_bc_rt(dut, "bc_rt_every_length_scheduled_on_bus_a", list(range(1, 33)), FRAME)


# short enough for the gate-level run of the synthesized netlist
@cocotb.test()
async def bc_rt_one_message_on_bus_a(dut):
    """One BC-RT of 4 words on bus A at offset 0 of a short frame."""
    await run_bc_rt(dut, "bc_rt_one_message_on_bus_a", [4], SHORT_FRAME)
