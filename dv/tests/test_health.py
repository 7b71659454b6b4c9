import random

import cocotb

from model import Policy
from monitors import LOG_WINDOW
from regs import REGS
from rt import Behaviour, Reply
from transfers import make_descriptor, run, setup

MUTE = Reply(kind="mute")
GOOD = Reply(response_time=380)


def add(scenario, rng, index, rt, bus, kind="bc_rt", forced=False, policy=0, sender=None):
    descriptor = make_descriptor(scenario, rng, kind, rt, bus, words=3, sender=sender)
    descriptor.forced_bus = forced
    descriptor.policy = policy
    scenario.add(index, descriptor)
    return index


@cocotb.test()
async def demotion_and_restoration_with_hysteresis(dut):
    """Three faults demote bus A, later messages move to bus B, two forced good transfers restore A,
    RT-RT avoids a bus demoted for either RT, and a host restore clears an entry."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "demotion_and_restoration_with_hysteresis", demote_n=3, restore_m=2)
    scenario.behave(5, Behaviour(GOOD, sequence=[MUTE] * 3))
    scenario.behave(6, Behaviour(GOOD, per_bus={1: MUTE}))
    scenario.behave(8, Behaviour(GOOD))
    scenario.behave(9, Behaviour(MUTE))
    order = [
        add(scenario, rng, 1, 5, 0),
        add(scenario, rng, 2, 5, 0, kind="rt_bc"),
        add(scenario, rng, 3, 5, 0),
        add(scenario, rng, 4, 5, 0),
        add(scenario, rng, 5, 5, 0, forced=True),
        add(scenario, rng, 6, 5, 0, kind="rt_bc", forced=True),
        add(scenario, rng, 7, 5, 0),
        add(scenario, rng, 8, 6, 1),
        add(scenario, rng, 9, 6, 1),
        add(scenario, rng, 10, 6, 1),
        add(scenario, rng, 11, 8, 1, kind="rt_rt", sender=6),
        add(scenario, rng, 12, 9, 0),
        add(scenario, rng, 13, 9, 1),
        add(scenario, rng, 14, 9, 0),
        add(scenario, rng, 15, 9, 1),
        add(scenario, rng, 16, 9, 0),
        add(scenario, rng, 17, 9, 1),
        add(scenario, rng, 18, 9, 0),
    ]
    order += [add(scenario, rng, 19, 9, 0)]
    scenario = await run(scenario, order, check=False)
    await scenario.host.reg_write(REGS.HEALTH_RESTORE, 9 | 0 << REGS.HEALTH_BUS_SHIFT)
    restored = scenario.bench.axi.last_write_time
    await bench.sleep(500)
    await scenario.log.drain()
    scenario.model.host_restore(9, 0, restored)
    scenario.checker.errors.clear()
    await scenario.verify()
    scenario.checker.check()


@cocotb.test()
async def demote_n_crossing_back_to_back(dut):
    """Messages to one RT packed back to back: the one after the third fault already avoids the bus."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "demote_n_crossing_back_to_back", demote_n=3, restore_m=4)
    scenario.behave(12, Behaviour(GOOD, per_bus={0: MUTE}))
    order = [add(scenario, rng, index, 12, 0, kind=("bc_rt", "rt_bc")[index & 1]) for index in range(1, 8)]
    await run(scenario, order, spare=0)


@cocotb.test()
async def threshold_lowered_below_live_count(dut):
    """DEMOTE_N lowered below a live consecutive count demotes at the next fault."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "threshold_lowered_below_live_count", demote_n=6, restore_m=1)
    scenario.settings.minor_period = 60_000
    scenario.behave(14, Behaviour(MUTE, per_bus={1: GOOD}))
    order = [add(scenario, rng, index, 14, 0, forced=index < 4 or index == 6) for index in range(1, 8)]

    async def lower(scenario):
        await bench.wait_until(scenario.ticks[1] - 3000)
        await scenario.host.reg_write(REGS.HEALTH_CFG, 2 << REGS.DEMOTE_N_SHIFT | 1 << REGS.RESTORE_M_SHIFT)
        scenario.health_changes.append((scenario.bench.axi.last_write_time, 2, 1))

    scenario = await run(scenario, order, during=lower, check=False)
    scenario.checker.expect(scenario.frames >= 2, "the schedule must reach a second frame")
    scenario.checker.check()


@cocotb.test()
async def snapshots_racing_updates(dut):
    """Host snapshots of entries under update return the entry before or after an update, never a mix."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "snapshots_racing_updates", demote_n=2, restore_m=1)
    pattern = [MUTE, GOOD, MUTE, MUTE, GOOD, GOOD, MUTE, MUTE, MUTE, GOOD] * 2
    scenario.behave(3, Behaviour(GOOD, sequence=pattern))
    scenario.behave(4, Behaviour(GOOD, sequence=pattern[::-1]))
    scenario.settings.policies[2] = Policy(1, False, no_response=True)
    order = []
    for index in range(1, 17):
        rt = 3 + (index & 1)
        order.append(add(scenario, rng, index, rt, 0, forced=True, policy=2))
    snapshots = []

    async def poll(scenario):
        stop = scenario.ticks[-1] + scenario.settings.minor_period
        while bench.now() < stop:
            rt = rng.choice((3, 4))
            row0, row1 = await scenario.host.health_entry(rt, 0)
            snapshots.append((rt, row0, row1))
            await bench.sleep(rng.randrange(50, 900))

    scenario = await run(scenario, order, check=False, during=poll)
    history = scenario.model.history
    for rt, row0, row1 in snapshots:
        states = history.get((rt, 0), [])
        matching = [s for s in states if s.row0() == row0]
        consistent = [s for s in matching if (s.last_good_cause is None and row1 == 0) or
                      (s.last_good_cause is not None and s.last_good_cause - 4 <= row1 <= s.last_good_cause + LOG_WINDOW)]
        scenario.checker.expect(consistent, f"snapshot of RT {rt} bus A (0x{row0:x}, {row1}) matches no state"
                                            f" of the entry")
    scenario.checker.expect(len(snapshots) > 20, f"only {len(snapshots)} snapshots taken")
    dut._log.info(f"{len(snapshots)} snapshots checked")
    scenario.checker.check()
