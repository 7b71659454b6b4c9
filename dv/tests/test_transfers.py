import random

import cocotb

from model import Descriptor
from rt import Behaviour, Reply, command, mode_command
from transfers import KINDS, Replies, make_descriptor, run, setup


@cocotb.test()
async def every_transfer_type_to_good_rts_on_both_buses(dut):
    """Each transfer type and broadcast form, good RTs, preferred bus A then B."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "every_transfer_type_to_good_rts_on_both_buses")
    for rt in range(31):
        scenario.behave(rt, Behaviour(Reply(response_time=rng.randrange(300, 700))))
    index = 1
    order = []
    for bus in (0, 1):
        for kind in KINDS:
            rt = rng.randrange(1, 31)
            sender = (rt + rng.randrange(1, 30)) % 30 + 1 if kind == "rt_rt" else None
            if sender == rt:
                sender = rt % 30 + 1
            scenario.add(index, make_descriptor(scenario, rng, kind, rt, bus, sender=sender))
            order.append(index)
            index += 1
        for kind in ("bc_rt", "mode", "mode_bc_data", "rt_rt"):
            sender = rng.randrange(1, 31) if kind == "rt_rt" else None
            scenario.add(index, make_descriptor(scenario, rng, kind, 31, bus, sender=sender))
            order.append(index)
            index += 1
    await run(scenario, order)


FAULTS = [
    ("mute", Reply(kind="mute")),
    ("busy", Reply(kind="busy")),
    ("message error", Reply(kind="msg_error")),
    ("busy with a data word after it", Reply(kind="busy", trailing_data=1)),
    ("wrong RT address", Reply(kind="wrong_address")),
    ("status with a data sync", Reply(kind="data_sync")),
    ("parity error", Reply(kind="noisy", corruption="parity")),
    ("Manchester error", Reply(kind="noisy", corruption="manchester")),
    ("bit count error", Reply(kind="noisy", corruption="bit_count")),
    ("one word too many", Reply(kind="wrong_count", count_delta=1)),
    ("late", Reply(response_time=1300)),
    ("below RESP_MIN", Reply(response_time=200)),
    ("above RESP_MAX", Reply(response_time=830)),
    ("wrong bus", Reply(kind="wrong_bus")),
    ("broken sync", Reply(kind="bad_sync")),
]

DATA_FAULTS = [
    ("one word short", Reply(kind="wrong_count", count_delta=-1)),
    ("parity error in a data word", Reply(kind="noisy", corruption="parity", corrupt_word=2)),
    ("Manchester error in a data word", Reply(kind="noisy", corruption="manchester", corrupt_word=1)),
]


@cocotb.test()
async def faulty_rt_replies_on_both_buses(dut):
    """Every faulty reply against BC-RT, RT-BC, mode with RT data and both RTs of RT-RT."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "faulty_rt_replies_on_both_buses")
    replies = Replies()
    good = Reply(response_time=450)
    index = 1
    order = []
    rt = 0
    cases = [(kind, name, reply) for kind in ("bc_rt", "rt_bc", "mode_rt_data", "rt_rt sender", "rt_rt receiver")
             for name, reply in FAULTS]
    cases += [(kind, name, reply) for kind in ("rt_bc", "rt_rt sender") for name, reply in DATA_FAULTS]
    for case, (kind, name, reply) in enumerate(cases):
        bus = case & 1
        rt = rt % 30 + 1
        if kind.startswith("rt_rt"):
            other = rt % 30 + 1
            receiver, sender = (rt, other) if kind == "rt_rt receiver" else (other, rt)
            rt = other
            replies.add(sender, reply if kind == "rt_rt sender" else good)
            replies.add(receiver, reply if kind == "rt_rt receiver" else good)
            descriptor = make_descriptor(scenario, rng, "rt_rt", receiver, bus, words=rng.randrange(2, 9),
                                         sender=sender)
        else:
            replies.add(rt, reply)
            words = rng.randrange(3, 9)
            descriptor = make_descriptor(scenario, rng, kind, rt, bus, words=words)
        scenario.add(index, descriptor)
        dut._log.info(f"descriptor {index}: {kind} on bus {'AB'[bus]}, {name}")
        order.append(index)
        index += 1
    replies.apply(scenario, Behaviour, good)
    await run(scenario, order)


@cocotb.test()
async def rt_rt_silent_sender_receiver_answers(dut):
    """RT-RT whose transmitting RT is silent while the receiving RT answers in its window."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "rt_rt_silent_sender_receiver_answers")
    scenario.behave(7, Behaviour(Reply(kind="mute")))
    scenario.behave(9, Behaviour(Reply(response_time=400, unsolicited=True)))
    scenario.behave(11, Behaviour(Reply(kind="mute")))
    scenario.behave(12, Behaviour(Reply(response_time=500, unsolicited=True)))
    scenario.add(1, make_descriptor(scenario, rng, "rt_rt", 9, 0, words=4, sender=7))
    scenario.add(2, make_descriptor(scenario, rng, "rt_rt", 12, 1, words=16, sender=11))
    await run(scenario, [1, 2])


@cocotb.test()
async def descriptor_errors_end_without_bus_activity(dut):
    """Invalid descriptors end as DESC_ERROR with no transmission."""
    bench, scenario = await setup(dut, "descriptor_errors_end_without_bus_activity")
    good_row = 0x300
    bad = [
        Descriptor(command(3, 1, 1, 4), command(4, 1, 1, 4), buffer0=good_row, rt_rt=True),
        Descriptor(command(3, 0, 1, 4), command(4, 0, 1, 4), buffer0=good_row, rt_rt=True),
        Descriptor(command(3, 0, 1, 4), command(4, 1, 1, 5), buffer0=good_row, rt_rt=True),
        Descriptor(command(3, 0, 1, 4), command(31, 1, 1, 4), buffer0=good_row, rt_rt=True),
        Descriptor(command(3, 0, 1, 4), command(3, 1, 1, 4), buffer0=good_row, rt_rt=True),
        Descriptor(command(3, 0, 1, 4), mode_command(4, 1, 16), buffer0=good_row, rt_rt=True),
        Descriptor(command(31, 1, 1, 4), buffer0=good_row),
        Descriptor(mode_command(31, 1, 16), buffer0=good_row),
        Descriptor(command(5, 0, 1, 4), buffer0=0x29F, preferred_bus=1),
        Descriptor(command(5, 1, 1, 0), buffer0=0x7F9),
        Descriptor(command(5, 1, 1, 8), buffer0=0x7FD, tag_words=True),
        Descriptor(command(5, 1, 1, 8), buffer0=good_row, buffer1=0x100, ping_pong=True, preferred_bus=1),
    ]
    for index, descriptor in enumerate(bad, start=1):
        scenario.add(index, descriptor)
        scenario.checker.expect(descriptor.error(), f"descriptor {index} is meant to be invalid")
    await run(scenario, range(1, len(bad) + 1), buffers=False, health=False, spare=1000)


@cocotb.test()
async def ping_pong_and_tagged_buffers(dut):
    """Receive ping-pong twice per frame, a transmit swap, and tagged RT-BC and RT-RT data."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "ping_pong_and_tagged_buffers")
    for rt in range(31):
        scenario.behave(rt, Behaviour(Reply(response_time=rng.randrange(300, 700))))
    scenario.add(1, make_descriptor(scenario, rng, "rt_bc", 4, 0, words=6, ping_pong=True))
    scenario.add(2, make_descriptor(scenario, rng, "bc_rt", 5, 1, words=5, ping_pong=True, swap_toggle=True))
    scenario.add(3, make_descriptor(scenario, rng, "rt_bc", 6, 0, words=9, tag_words=True))
    scenario.add(4, make_descriptor(scenario, rng, "rt_rt", 7, 1, words=7, sender=8, tag_words=True,
                                    ping_pong=True))
    scenario.add(5, make_descriptor(scenario, rng, "mode_rt_data", 9, 0, tag_words=True))
    await run(scenario, [1, 2, 3, 4, 1, 2, 5, 4, 1])


@cocotb.test()
async def jittered_replies_and_short_glitches(dut):
    """RT replies with +-120 ns zero-crossing jitter, and 1 to 3 clock glitches on both buses
    in the response windows and between messages."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "jittered_replies_and_short_glitches")
    for rt in range(1, 31):
        scenario.behave(rt, Behaviour(Reply(response_time=rng.randrange(300, 700), jitter_ps=120_000)))
    order = []
    for index in range(1, 13):
        kind = ("rt_bc", "bc_rt", "rt_rt", "mode_rt_data")[index % 4]
        scenario.add(index, make_descriptor(scenario, rng, kind, index, index & 1, words=rng.randrange(1, 33),
                                            sender=index + 12))
        order.append(index)

    async def glitches(scenario):
        for index in order:
            descriptor = scenario.descriptors[index]
            p = scenario.target(index) + 1280 * (descriptor.sent() - 1) + 1248
            bench.glitch(descriptor.preferred_bus, p + 120, rng.randrange(1, 4))
            bench.glitch(1 - descriptor.preferred_bus, p + 150, rng.randrange(1, 4), level=-1)
            bench.glitch(descriptor.preferred_bus, scenario.target(index) - 1500, rng.randrange(1, 4))

    await run(scenario, order, during=glitches)
