import cocotb

from bench import Bench
from model import Descriptor, Settings
from rt import command, mode_command
from scenario import Scenario

FRAME = 120_000

KINDS = ("bc_rt", "rt_bc", "rt_rt", "mode", "mode_bc_data", "mode_rt_data")


def make_descriptor(scenario, rng, kind, rt, bus=0, words=None, sender=None, **flags):
    """A descriptor of one transfer kind with fresh buffers; RT-RT sends from
    `sender` to `rt`."""
    subaddress = rng.randrange(1, 31)
    words = words if words is not None else rng.randrange(1, 33)
    row = None
    if kind == "bc_rt":
        first, second = command(rt, 0, subaddress, words & 31), 0
        row = scenario.allocate(words)
        scenario.fill(row, [rng.randrange(0x10000) for _ in range(words)])
    elif kind == "rt_bc":
        first, second = command(rt, 1, subaddress, words & 31), 0
        row = scenario.allocate(words, flags.get("tag_words", False))
    elif kind == "rt_rt":
        first = command(rt, 0, subaddress, words & 31)
        second = command(sender, 1, rng.randrange(1, 31), words & 31)
        row = scenario.allocate(words, flags.get("tag_words", False))
        flags["rt_rt"] = True
    elif kind == "mode":
        first, second = mode_command(rt, 1, rng.choice((1, 2, 3, 4, 5, 6, 7, 8))), 0
    elif kind == "mode_bc_data":
        first, second = mode_command(rt, 0, rng.choice((17, 20, 21))), 0
        row = scenario.allocate(1)
        scenario.fill(row, [rng.randrange(0x10000)])
    elif kind == "mode_rt_data":
        first, second = mode_command(rt, 1, rng.choice((16, 18, 19))), 0
        row = scenario.allocate(1)
    else:
        raise ValueError(kind)
    buffer1 = 0
    if flags.get("ping_pong") and row is not None:
        buffer1 = scenario.allocate(words, flags.get("tag_words", False))
        if kind in ("bc_rt", "mode_bc_data"):
            scenario.fill(buffer1, [rng.randrange(0x10000) for _ in range(words)])
    return Descriptor(first, second, buffer0=row or 0, buffer1=buffer1, preferred_bus=bus, **flags)


class Replies:
    """Per-RT reply sequences built in message order, so that the RTs and the
    model count commands alike."""

    def __init__(self):
        self.sequences = {}

    def add(self, rt, reply):
        self.sequences.setdefault(rt, []).append(reply)

    def apply(self, scenario, behaviour_type, default):
        for rt, sequence in self.sequences.items():
            scenario.behave(rt, behaviour_type(default, sequence=sequence))


async def setup(dut, name, frame=FRAME, **settings):
    bench = Bench(dut, seed=cocotb.RANDOM_SEED)
    await bench.start()
    await bench.wait_clear()
    settings.setdefault("demote_n", 0)
    scenario = Scenario(bench, Settings(minor_period=frame, minor_count=64, **settings), name)
    return bench, scenario


async def run(scenario, indices, buffers=True, health=True, spare=3000, check=True, during=None, arrange=None):
    """Lay out, run and check; `arrange` may move entries once they are laid
    out, and `during` is awaited once the ticks are known."""
    frames = scenario.layout(indices, spare)
    if arrange is not None:
        arrange(scenario)
    await scenario.load()
    await scenario.begin(frames)
    if during is not None:
        await during(scenario)
    await scenario.end()
    await scenario.collect()
    scenario.predict()
    await scenario.verify(health=health)
    if buffers:
        await scenario.compare_received_buffers()
    if check:
        scenario.checker.check()
    return scenario
